// Frame sync driver and reference frame timing

#include "tb_sync.h"

#include <algorithm>

#include "tb_report.h"

namespace tb {

namespace {

// Largest measured period, the top of PERIOD [16:0]
constexpr uint64_t kMaxPeriod = (uint64_t{1} << 17) - 1;

}  // namespace

void SyncDriver::drive(Vgd_top& dut, uint64_t cycle) {
  if (running_ && cycle >= next_drive()) {
    if (skip_ > 0) {
      --skip_;
    } else {
      level_ = !level_;
      ++toggles_;
      if (listener_) listener_(port_, cycle + kSyncEdgeDelay);
    }
    ideal_ += period_;
    jitter_ = 0;
  }
  const uint8_t mask = static_cast<uint8_t>(1u << port_);
  dut.frame_sync_i = static_cast<uint8_t>((dut.frame_sync_i & ~mask) | (level_ ? mask : 0));
}

void FrameTimer::reset() {
  edges_.clear();
  locked_ = false;
  loaded_ = false;
  nominal_ = kNominalPeriod;
  tolerance_ = kResetTolerance;
  period_ = kNominalPeriod;
  count_ = 0;
  started_by_edge_ = false;
  previous_by_edge_ = false;
  own_wait_ = false;
  held_ = false;
  late_deadline_ = false;
  snap_due_ = false;
  snap_fired_ = false;
  snap_late_ = false;
  deadline_fired_ = false;
  any_snapshot_ = false;
  frame_ = 0;
  map_frame_ = 0;
  renumber_ = false;
  next_number_ = 0;
  lock_cycle_ = 0;
  last_boundary_ = 0;
  epoch_ = 0;
  frames_left_ = 0;
  frame_start_cycle_ = 0;
  count_origin_ = 0;
  last_snapshot_ = 0;
  missing_ = 0;
  relocks_ = 0;
  held_starts_ = 0;
  frames_ = 0;
}

uint32_t FrameTimer::snapshot_offset() const {
  uint32_t offset = 0;
  int cycle_frames = 1;
  if (cfg_query_) cfg_query_(port_, offset, cycle_frames);
  return offset;
}

uint64_t FrameTimer::next_snapshot_estimate() const {
  const uint64_t offset = snapshot_offset();
  uint64_t due = snap_fired_ ? count_origin_ + period_ + offset : count_origin_ + offset;
  if (any_snapshot_) due = std::max<uint64_t>(due, last_snapshot_ + kSnapshotSpacing);
  return due;
}

uint64_t FrameTimer::next_deadline_estimate() const {
  const uint64_t in_frame = count_origin_ + deadline_count();
  return deadline_fired_ ? in_frame + period_ : in_frame;
}

void FrameTimer::restart_count(uint64_t cycle, bool by_edge) {
  count_ = 0;
  count_origin_ = cycle;
  started_by_edge_ = by_edge;
  if (by_edge) last_edge_ = cycle;
}

void FrameTimer::start_frame(FrameEvent& event, uint64_t cycle, bool by_edge, bool keep_count) {
  event.frame_start = true;

  // Fire a deadline still open in the frame that ends here
  late_deadline_ = !event.lock && !deadline_fired_;
  if (!event.lock) frame_ = renumber_ ? next_number_ : static_cast<uint16_t>(frame_ + 1);
  renumber_ = false;
  if (!keep_count) restart_count(cycle, by_edge);
  event.on_edge = by_edge;
  snap_due_ = false;
  snap_fired_ = false;
  deadline_fired_ = false;
  frame_start_cycle_ = cycle;
  ++frames_;
}

// A start is due. It waits, with the count restarted, until the snapshot of the current frame
// has fired, and an edge while it waits only restarts the count again.
void FrameTimer::due_start(FrameEvent& event, uint64_t cycle, bool by_edge) {
  if (!held_ && snap_fired_) {
    start_frame(event, cycle, by_edge, false);
    return;
  }
  held_ = true;
  restart_count(cycle, by_edge);
}

void FrameTimer::fire_snapshot(FrameEvent& event, uint64_t cycle) {
  snap_due_ = false;
  snap_fired_ = true;
  snap_late_ = count_ >= deadline_count();
  event.snapshot = true;
  event.boundary = frames_left_ == 0;
  map_frame_ = static_cast<uint16_t>(frame_ + 1);

  // Number the frame after a boundary that takes a FRAME_NUM write
  uint16_t value = 0;
  if (event.boundary) {
    last_boundary_ = cycle;
    if (load_query_ && load_query_(port_, cycle, lock_cycle_, value)) {
      map_frame_ = value;
      next_number_ = value;
      renumber_ = true;
    }
  }
  ++epoch_;
  any_snapshot_ = true;
  last_snapshot_ = cycle;
}

void FrameTimer::tick(uint64_t cycle) {
  bool edge_now = false;
  while (!edges_.empty() && edges_.front() <= cycle) {
    if (edges_.front() < cycle) rep().error("frame timer %d: edge time passed unseen", port_);
    edge_now = edges_.front() == cycle;
    edges_.pop_front();
  }
  if (!locked_ && !edge_now) return;

  FrameEvent event;
  event.port = port_;
  event.cycle = cycle;

  // Apply the edge and count rules
  if (!locked_) {
    locked_ = true;
    lock_cycle_ = cycle;
    event.lock = true;
    period_ = nominal_;
    own_wait_ = false;
    held_ = false;
    start_frame(event, cycle, true, false);
  } else {
    const uint32_t c = count_ + 1;
    count_ = c;

    // Start a held frame in the cycle after its snapshot, the count running on
    if (held_ && snap_fired_) {
      held_ = false;
      ++held_starts_;
      event.held = true;
      start_frame(event, cycle, false, true);
    }

    // An edge exactly T + 1 after an own-timed start is missing and re-locks as well
    if (own_wait_ && c > tolerance_) {
      own_wait_ = false;
      event.missing = true;
      ++missing_;
    }
    if (edge_now) {
      if (own_wait_) {
        if (previous_by_edge_) period_ = static_cast<uint32_t>(std::min<uint64_t>(cycle - last_edge_, kMaxPeriod));
        own_wait_ = false;
        restart_count(cycle, true);
        if (!held_) frame_start_cycle_ = cycle;
        event.restart = true;
      } else if (c + tolerance_ >= period_) {
        if (started_by_edge_) period_ = c;
        due_start(event, cycle, true);
      } else {
        event.relock = true;
        ++relocks_;
        due_start(event, cycle, true);
      }
    } else if (c >= period_) {
      previous_by_edge_ = started_by_edge_;
      due_start(event, cycle, false);
      own_wait_ = true;
    }
  }
  event.period = period_;

  // Fire a deadline left open by the frame that ended here
  uint32_t offset = 0;
  int cycle_frames = 1;
  if (cfg_query_) cfg_query_(port_, offset, cycle_frames);
  const bool late_deadline = event.frame_start && late_deadline_;
  if (late_deadline) {
    late_deadline_ = false;
    event.deadline = true;
    event.deadline_frame = frame_;
  }

  // Fire a due snapshot once the spacing allows it, at once while a start waits for it. A snapshot
  // due in the cycle of a deadline fired at a frame start comes one cycle later.
  if (!snap_fired_ && (held_ || count_ == offset)) snap_due_ = true;
  const bool spaced = !any_snapshot_ || cycle - last_snapshot_ >= kSnapshotSpacing;
  if (snap_due_ && spaced && !late_deadline) fire_snapshot(event, cycle);

  // Fire the deadline at its count, or in the cycle after a snapshot at or past that count
  if (!deadline_fired_ && snap_fired_ && !event.snapshot && !late_deadline &&
      (snap_late_ || count_ == deadline_count())) {
    deadline_fired_ = true;
    event.deadline = true;
    event.deadline_frame = renumber_ ? next_number_ : static_cast<uint16_t>(frame_ + 1);
  }
  event.frame = frame_;
  event.map_frame = map_frame_;
  event.epoch = epoch_;
  if (event.any() && listener_) listener_(event);

  // Reload or count down the frames left
  if (event.boundary) {
    if (cfg_query_) cfg_query_(port_, offset, cycle_frames);
    frames_left_ = cycle_frames - 1;
  } else if (event.snapshot) {
    --frames_left_;
  }
}

}  // namespace tb
