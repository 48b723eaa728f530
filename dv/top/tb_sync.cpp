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
  deferred_ = false;
  late_deadline_ = false;
  snap_delayed_ = false;
  deadline_after_snap_ = false;
  snap_fired_ = false;
  snap_late_ = false;
  deadline_fired_ = false;
  frame_ = 0;
  map_frame_ = 0;
  renumber_ = false;
  next_number_ = 0;
  lock_cycle_ = 0;
  last_boundary_ = 0;
  epoch_ = 0;
  frames_left_ = 0;
  missing_ = 0;
  relocks_ = 0;
  deferred_starts_ = 0;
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
  const uint64_t in_frame = frame_start_cycle_ + offset;
  return snap_fired_ ? frame_start_cycle_ + period_ + offset : in_frame;
}

uint64_t FrameTimer::next_deadline_estimate() const {
  const uint64_t in_frame = frame_start_cycle_ + deadline_count();
  return deadline_fired_ ? in_frame + period_ : in_frame;
}

void FrameTimer::start_frame(FrameEvent& event, uint64_t cycle, bool by_edge) {
  event.frame_start = true;

  // Fire a deadline still open in the frame that ends here
  late_deadline_ = !event.lock && !deadline_fired_;
  if (!event.lock) frame_ = renumber_ ? next_number_ : static_cast<uint16_t>(frame_ + 1);
  renumber_ = false;
  count_ = 0;
  event.on_edge = by_edge;
  started_by_edge_ = by_edge;
  if (by_edge) last_edge_ = cycle;
  snap_fired_ = false;
  deadline_fired_ = false;
  frame_start_cycle_ = cycle;
  ++frames_;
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
    start_frame(event, cycle, true);
  } else {
    const uint32_t c = count_ + 1;
    if (own_wait_ && c > tolerance_) {
      own_wait_ = false;
      event.missing = true;
      ++missing_;
    }
    if (edge_now && deferred_ && c < min_spacing()) {
      // Count an edge before the deferred start as a re-lock, and change nothing else
      event.relock = true;
      ++relocks_;
      count_ = c;
    } else if (edge_now) {
      deferred_ = false;
      if (own_wait_) {
        if (previous_by_edge_) period_ = static_cast<uint32_t>(std::min<uint64_t>(cycle - last_edge_, kMaxPeriod));
        count_ = 0;
        own_wait_ = false;
        started_by_edge_ = true;
        last_edge_ = cycle;
        frame_start_cycle_ = cycle;
        event.restart = true;
      } else if (c + tolerance_ >= period_) {
        if (started_by_edge_) period_ = c;
        start_frame(event, cycle, true);
      } else {
        event.relock = true;
        ++relocks_;
        if (c >= min_spacing()) {
          start_frame(event, cycle, true);
        } else {
          deferred_ = true;
          count_ = c;
        }
      }
    } else if (deferred_ && c >= min_spacing()) {
      // Start the frame of an early re-lock edge once the frame spacing allows it
      deferred_ = false;
      own_wait_ = false;
      ++deferred_starts_;
      event.deferred = true;
      start_frame(event, cycle, false);
    } else if (c >= period_) {
      previous_by_edge_ = started_by_edge_;
      start_frame(event, cycle, false);
      own_wait_ = true;
    } else {
      count_ = c;
    }
  }
  event.period = period_;

  // Fire the frame events of this count
  uint32_t offset = 0;
  int cycle_frames = 1;
  if (cfg_query_) cfg_query_(port_, offset, cycle_frames);
  // A snapshot due at count 0 comes one cycle after a deadline fired at the frame start
  const bool snap_now = snap_delayed_ ? count_ == 1 : count_ == offset;
  snap_delayed_ = false;
  if (event.frame_start && late_deadline_ && offset == 0) {
    snap_delayed_ = true;
  } else if (!snap_fired_ && snap_now) {
    snap_fired_ = true;
    snap_late_ = offset >= deadline_count();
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
    last_snapshot_ = cycle;
  }
  if (event.frame_start && late_deadline_) {
    late_deadline_ = false;
    event.deadline = true;
    event.deadline_frame = frame_;
  }
  // A snapshot offset at or above the deadline count moves the deadline to the cycle after the snapshot.
  // Judge the offset that the frame's snapshot used, as a commit at that boundary can change it.
  const bool late_offset = snap_fired_ ? snap_late_ : offset >= deadline_count();
  const bool deadline_now = late_offset ? deadline_after_snap_ : count_ == deadline_count();
  deadline_after_snap_ = late_offset && event.snapshot;
  if (!deadline_fired_ && deadline_now && !event.deadline) {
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
