// Distributed unit model and calendar checkers
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <vector>

#include "tb_env.h"
#include "tb_plan.h"

namespace tb {

// A low-latency alloc that the distributed unit sends hints for
struct LowLatencyAlloc {
  int port = 0;
  int index = 0;
  uint16_t alloc_id = 0;
  uint16_t default_size = 0;
  uint16_t max_size = 0;
};

// Hint traffic of the distributed unit
struct HintTraffic {
  double per_frame = 0;
  int min_ahead = 1;
  int max_ahead = 20;
  double oversize_prob = 0.02;
  double zero_prob = 0.02;
};

struct CalFigures {
  uint64_t sent = 0;
  uint64_t accepted = 0;
  std::array<uint64_t, 24> accepted_by_ahead{};
  uint64_t early = 0;
  uint64_t early_seen = 0;
  uint64_t replaced = 0;
  uint64_t stale = 0;
  uint64_t low_latency_checked = 0;
  uint64_t hinted_checked = 0;
  uint64_t maps = 0;
  uint32_t max_jitter = 0;
  uint64_t jitter_samples = 0;
};

class CalAgent {
 public:
  explicit CalAgent(Env& env);
  ~CalAgent();

  void add_low_latency(const LowLatencyAlloc& alloc) { low_latency_.push_back(alloc); }
  void clear_low_latency(int port, int index);
  void add_fixed(int port, int index) { fixed_[port][index] = -1; }
  void set_traffic(const HintTraffic& traffic) { traffic_ = traffic; }

  // Send one hint now, ahead frames after the frame in progress of its port
  void send(int port, uint16_t alloc_id, uint16_t target, uint16_t size);
  uint16_t frame_now(int port) const { return env_.timer(port).frame(); }

  const CalFigures& figures() const { return figures_; }
  void report() const;

 private:
  struct Pending {
    uint64_t beat;
    uint64_t cycle;
    uint16_t ahead;
  };
  struct Expect {
    uint16_t size;
    uint64_t cycle;
    bool early;
    bool checked;
  };

  void on_step(uint64_t cycle);
  void on_hint(uint64_t beat, uint64_t cycle);
  void classify(const Pending& hint);
  void on_snapshot(int port, const FrameEvent& event, const gd::SnapInfo& info);
  void on_map(int port, const std::vector<uint64_t>& beats);
  uint16_t map_frame_at(int port, uint64_t cycle, uint64_t& count, bool& known) const;
  bool count_of_map(int port, uint16_t frame, uint64_t& count) const;
  void generate(int port);

  Env& env_;
  HintTraffic traffic_;
  std::vector<LowLatencyAlloc> low_latency_;
  std::array<std::map<int, int64_t>, kPorts> fixed_;
  std::deque<Pending> pending_;
  // Snapshots by cycle, map frame and count, the count naming a frame across a renumbering
  struct Snap {
    uint64_t cycle;
    uint16_t frame;
    uint64_t count;
  };
  std::array<std::deque<Snap>, kPorts> snapshots_;
  std::array<uint64_t, kPorts> snap_count_{};
  std::array<uint64_t, kPorts> last_commit_{};
  std::array<double, kPorts> credit_{};
  std::array<uint16_t, kPorts> last_frame_{};
  // Expected hinted sizes by port, alloc-ID and snapshot count of the target frame
  std::array<std::map<std::pair<uint16_t, uint64_t>, Expect>, kPorts> expect_;
  CalFigures figures_;
};

constexpr uint16_t kAllocIdBase = 12000;

// Calendar ONUs with their allocs and entries on one port
struct CalPlan {
  std::vector<OnuSpec> onus;
  std::vector<AllocSpec> allocs;
  std::vector<std::pair<int, gd::CalEntry>> entries;
  std::vector<LowLatencyAlloc> low_latency;
  std::vector<int> fixed;
};

struct CalShape {
  int onus = 4;
  int entries_per_onu = 4;
  int first_entry = 0;
  uint16_t max_low_latency = 400;
  bool periodic_only = false;
};

// Free indices below a population, lowest first
std::vector<int> free_indices(int population, const std::set<int>& taken);

// ONU and alloc indices that a dynamic plan leaves free, lowest first
void free_plan_indices(const PortPlan& dynamic, std::vector<int>& onus, std::vector<int>& allocs);

// Calendar ONUs, allocs and entries on indices that a dynamic plan leaves free
CalPlan make_cal_plan(Rng& rng, int port, const PortPlan& dynamic, const CalShape& shape);

// Calendar ONUs of periodic entries with intervals 8, 4 and 2 in ascending slot order, then a
// low-latency ONU, so that a window that runs s words into the next frame is held back exactly
// when one of the first two slots is due there
CalPlan spill_calendar(Env& env, const PortPlan& dynamic);

// Slot anchors of a calendar plan of one entry per ONU, every ONU on one profile, and its region
std::vector<uint32_t> spill_anchors(const CalPlan& plan, const gd::Profile& profile, uint32_t& region);

// Write the calendar part of a port into the shadow tables and tell the agent of its allocs
void apply_cal_plan(Env& env, CalAgent& agent, int port, const CalPlan& plan);

// Wait until the commit of a port has left the pending state, and return its COMMIT value
uint32_t settle_commit(Env& env, int port);

}  // namespace tb
