// Framer model: map format, release margin and grant checkers of one port
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <vector>

#include "gd_model.h"
#include "tb_common.h"
#include "tb_versions.h"

namespace tb {

// A map that the model expects after a snapshot
struct ExpectedMap {
  uint16_t frame = 0;
  uint64_t snapshot_cycle = 0;
  uint64_t cycle_id = 0;
  int frame_index = 0;
  int cycle_frames = 1;
  std::vector<uint64_t> beats;
  gd::PortCfg cfg;
  VersionPtr version;
  gd::MapInfo info;
  gd::Calendar calendar;
};

// One allocation job as the checkers see it
struct CycleCheck {
  uint64_t cycle_id = 0;
  int frames = 1;
  int maps_seen = 0;
  int skipped_maps = 0;
  bool job_seen = false;
  bool overcommit = false;
  bool shortened = false;
  bool truncated = false;
  uint8_t poll_size = 0;
  uint16_t first_frame = 0;
  gd::PortCfg cfg;
  std::vector<gd::GatherItem> items;
  std::map<uint32_t, uint64_t> seen;
  std::map<uint32_t, uint64_t> spec_payload;
};

struct FramerStats {
  uint64_t maps = 0;
  uint64_t beats = 0;
  uint64_t grants = 0;
  uint64_t mismatched_maps = 0;
  uint64_t truncated_maps = 0;
  uint64_t markers = 0;
  uint64_t missed_maps = 0;
  uint64_t largest_merge = 0;
  uint64_t late_maps = 0;
  uint64_t checked_cycles = 0;
  uint64_t skipped_cycles = 0;
  uint64_t late_cycles = 0;
  uint64_t no_job_maps = 0;
  uint64_t min_margin = ~0ULL;
  uint64_t min_slack = ~0ULL;
  uint64_t last_map_end = 0;
  uint64_t max_map_end = 0;
  uint64_t margins = 0;
  uint64_t version_maps = 0;
  uint64_t report_grants = 0;
  uint64_t sleep_violations = 0;
  uint64_t windows = 0;
  uint64_t discovery_windows = 0;
  uint64_t ranging_windows = 0;
  uint64_t ranging_onu_ff = 0;
  uint64_t spilled_windows = 0;
  uint64_t window_violations = 0;
  uint64_t low_latency_expected = 0;
  uint64_t low_latency_missing = 0;
};

class Framer {
 public:
  using MapListener = std::function<void(int port, const std::vector<uint64_t>& beats)>;
  using CycleListener = std::function<void(int port, const CycleCheck& check)>;
  using SkipListener = std::function<void(int port, uint64_t cycle_id)>;

  Framer(int port, const gd::Model& model) : port_(port), model_(model) {}

  void clear();
  void set_map_listener(MapListener listener) { listener_ = std::move(listener); }
  void set_cycle_listener(CycleListener listener) { cycle_listener_ = std::move(listener); }
  void set_allow_truncation(bool allow) { allow_truncation_ = allow; }
  void set_skip_listener(SkipListener listener) { skip_listener_ = std::move(listener); }
  void set_allow_skips(bool allow) { allow_skips_ = allow; }
  void set_compare(bool compare) { compare_ = compare; }

  void expect(const ExpectedMap& map);
  void start_cycle(const CycleCheck& check);
  void deadline(uint16_t frame, uint64_t cycle);
  void real_edge(uint64_t cycle, bool measure = true);
  void beat(uint64_t data, bool last, uint64_t cycle);

  // Check the layout of a map that did not come from the design
  void check_layout(const std::vector<uint64_t>& beats, const ExpectedMap& expected) {
    check_geometry(beats, expected);
    check_windows(beats, expected);
  }

  // Smallest slack since the last MIN_MARGIN write
  void reset_slack_window() { window_slack_ = ~0ULL; }
  uint64_t window_slack() const { return window_slack_; }

  const FramerStats& stats() const { return stats_; }
  size_t expected_pending() const { return expected_.size(); }
  bool in_map() const { return !current_.empty(); }

 private:
  struct Done {
    uint16_t frame;
    uint64_t last_cycle;
    uint64_t snapshot_cycle;
  };

  void finish_map(uint64_t cycle);
  void take_marker(uint64_t marker, int header_frame, size_t grants);
  void note_frame(uint16_t frame, bool whole);
  void check_format(const std::vector<uint64_t>& beats, const ExpectedMap& expected, bool& truncated);
  void check_geometry(const std::vector<uint64_t>& beats, const ExpectedMap& expected);
  void check_version(const std::vector<uint64_t>& beats, const ExpectedMap& expected);
  void check_report(const GrantDesc& grant, const ExpectedMap& expected);
  void check_windows(const std::vector<uint64_t>& beats, const ExpectedMap& expected);
  void account_cycle(const std::vector<uint64_t>& beats, const ExpectedMap& expected, bool truncated,
                     bool skipped = false, bool alone = true);
  void evaluate_cycle(CycleCheck& check);

  int port_;
  const gd::Model& model_;
  MapListener listener_;
  CycleListener cycle_listener_;
  SkipListener skip_listener_;
  bool allow_truncation_ = false;
  bool allow_skips_ = false;
  bool compare_ = true;
  std::deque<ExpectedMap> expected_;
  std::vector<uint64_t> current_;
  uint64_t current_first_ = 0;
  std::deque<Done> done_;
  std::deque<uint64_t> pending_margin_;
  std::deque<CycleCheck> cycles_;
  std::map<uint16_t, bool> resolved_;
  std::deque<uint16_t> resolved_order_;
  FramerStats stats_;
  uint64_t window_slack_ = ~0ULL;
  std::pair<uint16_t, int64_t> spill_{0, 0};
};

}  // namespace tb
