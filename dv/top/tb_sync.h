// Frame sync driver and reference frame timing
#pragma once

#include <cmath>
#include <cstdint>
#include <deque>
#include <functional>

#include "Vgd_top.h"
#include "tb_common.h"

namespace tb {

// Toggles frame_sync_i of one port once per frame
class SyncDriver {
 public:
  using EdgeListener = std::function<void(int port, uint64_t edge_cycle)>;

  explicit SyncDriver(int port) : port_(port) {}

  void set_listener(EdgeListener listener) { listener_ = std::move(listener); }

  // Starts toggling with the first toggle driven in cycle first
  void start(uint64_t first, double period) {
    running_ = true;
    ideal_ = static_cast<double>(first);
    period_ = period;
  }
  void stop() { running_ = false; }
  bool running() const { return running_; }

  // Period in cycles, nominal times (1 + ppm / 1e6)
  void set_period(double period) { period_ = period; }
  double period() const { return period_; }
  static double ppm_period(double nominal, double ppm) { return nominal / (1.0 + ppm * 1e-6); }

  void skip_next(int count = 1) { skip_ += count; }
  void jump(double delta) { ideal_ += delta; }
  void jitter_next(int delta) { jitter_ = delta; }

  // Cycle of the next toggle and its edge time
  uint64_t next_drive() const { return static_cast<uint64_t>(std::llround(ideal_)) + jitter_; }
  uint64_t next_edge() const { return next_drive() + kSyncEdgeDelay; }
  bool level() const { return level_; }
  void reset_level() { level_ = false; }
  uint64_t toggles() const { return toggles_; }

  void drive(Vgd_top& dut, uint64_t cycle);

 private:
  int port_;
  EdgeListener listener_;
  bool running_ = false;
  bool level_ = false;
  double ideal_ = 0;
  double period_ = kNominalPeriod;
  int skip_ = 0;
  int jitter_ = 0;
  uint64_t toggles_ = 0;
};

// One cycle of frame events of a port
struct FrameEvent {
  int port = 0;
  uint64_t cycle = 0;
  bool frame_start = false;
  bool lock = false;
  bool relock = false;
  bool missing = false;
  bool snapshot = false;
  bool boundary = false;
  bool deadline = false;
  bool restart = false;
  bool held = false;
  bool on_edge = false;
  uint16_t frame = 0;
  uint16_t map_frame = 0;
  uint16_t deadline_frame = 0;
  uint32_t epoch = 0;
  uint32_t period = 0;
  bool any() const { return frame_start || snapshot || deadline || missing || relock || restart; }
};

// Reference frame timing of one port, from the edge times it is given
class FrameTimer {
 public:
  using Listener = std::function<void(const FrameEvent&)>;
  using CfgQuery = std::function<void(int port, uint32_t& snapshot_offset, int& cycle_frames)>;
  using LoadQuery = std::function<bool(int port, uint64_t cycle, uint64_t lock_cycle, uint16_t& value)>;

  explicit FrameTimer(int port) : port_(port) {}

  void set_listener(Listener listener) { listener_ = std::move(listener); }
  void set_cfg_query(CfgQuery query) { cfg_query_ = std::move(query); }
  void set_load_query(LoadQuery query) { load_query_ = std::move(query); }

  void reset();
  void edge(uint64_t edge_cycle) { edges_.push_back(edge_cycle); }
  // A write takes effect at once, and the new nominal period replaces the measured one
  void set_sync(uint32_t nominal, uint32_t tolerance) {
    nominal_ = nominal;
    tolerance_ = tolerance;
    period_ = nominal;
  }
  void load_frame(uint16_t value) {
    frame_ = value;
    loaded_ = true;
  }

  // Whether the port is locked in a cycle, counting a lock on an edge of the cycle in progress
  bool locked_by(uint64_t cycle) const {
    return locked_ ? lock_cycle_ <= cycle : !edges_.empty() && edges_.front() <= cycle;
  }
  uint64_t lock_cycle() const { return lock_cycle_; }
  uint64_t last_boundary() const { return last_boundary_; }
  bool renumber_pending() const { return renumber_; }

  void tick(uint64_t cycle);

  bool locked() const { return locked_; }
  uint32_t period() const { return period_; }
  uint32_t count() const { return count_; }
  uint16_t frame() const { return frame_; }
  uint32_t epoch() const { return epoch_; }
  uint64_t frame_start_cycle() const { return frame_start_cycle_; }
  bool count_from_edge() const { return started_by_edge_; }
  uint64_t missing() const { return missing_; }
  uint64_t relocks() const { return relocks_; }
  uint64_t held_starts() const { return held_starts_; }
  bool start_held() const { return held_; }
  uint64_t frames() const { return frames_; }
  uint64_t last_snapshot() const { return last_snapshot_; }
  uint64_t next_deadline_estimate() const;
  uint64_t next_snapshot_estimate() const;
  uint32_t snapshot_offset() const;

 private:
  void start_frame(FrameEvent& event, uint64_t cycle, bool by_edge, bool keep_count);
  void due_start(FrameEvent& event, uint64_t cycle, bool by_edge);
  void restart_count(uint64_t cycle, bool by_edge);
  void fire_snapshot(FrameEvent& event, uint64_t cycle);
  uint32_t deadline_count() const { return period_ > kDeadlineLead ? period_ - kDeadlineLead : 0; }

  int port_;
  Listener listener_;
  CfgQuery cfg_query_;
  LoadQuery load_query_;
  std::deque<uint64_t> edges_;

  bool locked_ = false;
  bool loaded_ = false;
  uint32_t nominal_ = kNominalPeriod;
  uint32_t tolerance_ = kResetTolerance;
  uint32_t period_ = kNominalPeriod;
  uint32_t count_ = 0;
  bool started_by_edge_ = false;
  bool previous_by_edge_ = false;
  uint64_t last_edge_ = 0;
  bool own_wait_ = false;
  bool held_ = false;
  bool late_deadline_ = false;
  bool snap_due_ = false;
  bool snap_fired_ = false;
  bool snap_late_ = false;
  bool deadline_fired_ = false;
  bool any_snapshot_ = false;
  uint16_t frame_ = 0;
  uint16_t map_frame_ = 0;
  bool renumber_ = false;
  uint16_t next_number_ = 0;
  uint64_t lock_cycle_ = 0;
  uint64_t last_boundary_ = 0;
  uint32_t epoch_ = 0;
  int frames_left_ = 0;
  uint64_t frame_start_cycle_ = 0;
  uint64_t count_origin_ = 0;
  uint64_t last_snapshot_ = 0;
  uint64_t missing_ = 0;
  uint64_t relocks_ = 0;
  uint64_t held_starts_ = 0;
  uint64_t frames_ = 0;
};

}  // namespace tb
