// Burst builder bench

#pragma once

#include <array>
#include <cstdint>
#include <functional>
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
};

// Bench timing and handshake pressure
struct Timing {
  uint32_t period = 53125;
  uint32_t snapshot_offset = 1000;
  uint32_t deadline_lead = 8516;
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
