// Burst builder bench

#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "gd_model.h"

namespace burst_tb {

// Parameters of the elaborated unit
#ifndef TB_NUM_ONUS
#define TB_NUM_ONUS 256
#endif
#ifndef TB_NUM_ALLOCS
#define TB_NUM_ALLOCS 1024
#endif
#ifndef TB_PORT
#define TB_PORT 0
#endif
#ifndef TB_CREDIT_W
#define TB_CREDIT_W 8
#endif

constexpr int kOnus = TB_NUM_ONUS;
constexpr int kAllocs = TB_NUM_ALLOCS;
constexpr int kPort = TB_PORT;

// Small deterministic generator
class Rng {
 public:
  explicit Rng(uint64_t seed) : state_(seed * 0x9E3779B97F4A7C15ull + 1) {}
  uint64_t next() {
    uint64_t z = (state_ += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  uint32_t below(uint32_t n) { return n ? uint32_t(next() % n) : 0; }
  uint32_t range(uint32_t lo, uint32_t hi) { return lo + below(hi - lo + 1); }
  bool chance(double p) { return double(next() >> 11) * (1.0 / 9007199254740992.0) < p; }

 private:
  uint64_t state_;
};

// Fill words and class of a grant record
struct RecFill {
  uint32_t fill = 0;
  uint8_t elig = 0;
};

// Calendar grant on the calendar list of a map
struct CalBeat {
  uint8_t profile = 0;
  bool burst_first = true;
  uint16_t tag = 0;
  uint8_t onu = 0;
  uint16_t start = 0;
  uint16_t size = 0;
};

// Report list entry of a map, tag as gen << 10 | index
struct RepEntry {
  uint8_t onu = 0;
  uint8_t profile = 0;
  uint16_t tag = 0;
  bool planned = false;
  uint16_t start = 0;
};

// Power view of one frame: due calendar grants, sleeping ONUs and the report list
struct FramePower {
  std::vector<CalBeat> cal;
  std::vector<uint8_t> asleep;
  std::vector<RepEntry> reports;
};

// Window grant of one frame as the window unit gives it, with the window's length Lw from the
// grant's burst start
struct WindowPlan {
  bool present = false;
  bool discovery = false;
  uint8_t onu = 0;
  uint16_t start = 0;
  uint16_t size = 0;
  uint32_t length = 0;
};

// One DBA cycle as a test plans it
struct CyclePlan {
  gd::PortCfg cfg;
  std::array<uint16_t, gd::kMaxCycleFrames> dyn_start{};
  // Records in any order, unless lane and step are given
  std::vector<gd::GrantRec> records;
  std::vector<int> lane;
  std::vector<int> step;
  gd::JobSummary summary;
  // The grants fit the capacity formula, so nothing may be shortened
  bool fits = false;
  // Renumber the frame closed at this frame index of the cycle, -1 for none
  int frame_load_at = -1;
  uint16_t frame_load_value = 0;
  // Report words, fill words of each record by alloc index, and each frame's power view
  uint8_t report_words = 0;
  std::map<uint16_t, RecFill> fills;
  std::array<FramePower, gd::kMaxCycleFrames> power;
  // Window grant of each frame, and the words of frame 0 that a window of the last cycle takes
  std::array<WindowPlan, gd::kMaxCycleFrames> window;
  uint32_t window_in = 0;
};

// Bench timing and handshake pressure
struct Timing {
  uint32_t period = 53125;
  uint32_t snapshot_offset = 1000;
  uint32_t deadline_lead = 8520;
  uint32_t record_delay_min = 20;
  uint32_t record_delay_max = 2000;
  double record_gap = 0.3;
  double map_ready = 0.7;
  double wb_ready = 0.7;
  double stall = 0.002;
  uint16_t first_frame = 0;
  uint16_t first_count = 0;
  uint16_t first_epoch = 0;
  uint64_t seed = 1;
  // Hold the map stream for whole frames, counted from the first frame start
  uint32_t hold_from_frame = 0;
  uint32_t hold_frames = 0;
  // Offer no grant record while the map stream is held, as when the allocator waits on a port
  // whose burst builder is blocked, so that records come after the next boundary
  bool records_wait_hold = false;
  // Cycles from the cycle after a boundary to the end of its window placement. When it is not 0,
  // the regions and window grants on the inputs are junk before that end and after it.
  uint32_t place_delay = 0;
  // Power side: settle delay after a snapshot, report list and trim handshakes, and the
  // reference cases that the test must reach (Cover bits)
  uint32_t require = 0;
  uint32_t pwr_delay_max = 40;
  double rep_valid = 0.7;
  double trim_ready = 0.7;
  // Frame tag faults by map, counted from 0 in map order: awake bits tagged with the next frame, a
  // calendar list of an earlier frame put ahead of the map's own, and a calendar list that is lost
  std::vector<uint64_t> awake_skew;
  std::vector<uint64_t> list_stale;
  std::vector<uint64_t> list_lost;
  // Jobs, by id, whose records never come, so that the next boundary finds them late
  std::vector<int> late_jobs;
};

// Reference cases of the report region that a test can require
enum Cover : uint32_t {
  kCoverPlanned = 1u << 0,
  kCoverExtra = 1u << 1,
  kCoverExtraDropped = 1u << 2,
  kCoverMasked = 1u << 3,
  kCoverTrimBestEffort = 1u << 4,
  kCoverTrimNonAssured = 1u << 5,
  kCoverTrimPart = 1u << 6,
  kCoverTrimFec = 1u << 7,
  kCoverEveryFill = 1u << 8,
  kCoverNoTrim = 1u << 9,
  kCoverWindow = 1u << 10,
  kCoverWindowFull = 1u << 11,
  kCoverWindowSpill = 1u << 12,
  kCoverExtraAfterWindow = 1u << 13,
  kCoverFullExtraDropped = 1u << 14,
  kCoverWindowIn = 1u << 15,
  kCoverRanged = 1u << 16,
};

// Returns false when the test has no more cycles
using PlanSource = std::function<bool(uint32_t job, uint32_t k, uint16_t first_frame, CyclePlan& plan)>;

class Bench {
 public:
  Bench();
  ~Bench();
  // Run one test from reset, and return its error count
  int run(const std::string& name, const Timing& timing, const PlanSource& source);

 private:
  struct Impl;
  std::unique_ptr<Impl> impl_;
};

}  // namespace burst_tb
