// Port provisioning plans for the traffic tests
#pragma once

#include <cstdint>
#include <functional>
#include <vector>

#include "tb_env.h"

namespace tb {

struct PortPlan {
  PortSetup setup;
  std::vector<OnuSpec> onus;
  std::vector<AllocSpec> allocs;
  double sync_period = kNominalPeriod;
  uint64_t sync_delay = 0;
  uint32_t sync_tolerance = 4;
};

struct PlanShape {
  int onus = 4;
  int allocs_per_onu = 2;
  uint8_t rate = 2;
  uint8_t cycle_code = 0;
  uint16_t snapshot_offset = 20000;
  double load = 1.5;
  bool fec = false;
  bool mixed_fec = true;
  uint8_t poll_log2 = 3;
  double idle_share = 0.1;
  bool guaranteed_light = true;
};

uint32_t frame_words_of(uint8_t rate);
int cycle_frames_of(uint8_t code);

// Random ONUs and allocs that follow every provisioning rule
PortPlan make_plan(Rng& rng, const PlanShape& shape);

// Write the plan into the shadow tables and registers, then request a commit
void apply_plan(Env& env, int port, const PortPlan& plan);

// Fast register timing for bulk provisioning
void fast_axil(Env& env);
void normal_axil(Env& env);

// Run frames of port 0 and print progress, every port keeps its own checks
void run_frames(Env& env, uint64_t frames, const char* what);

// Read back the status registers that the harness can predict
void final_checks(Env& env, const std::vector<int>& ports);

// Measure enable activity and table reads over frames, per active alloc of every port
void measure_activity(Env& env, uint64_t frames, double active_allocs);

// The same, with the active allocs of each frame counted by a hook called after every frame
void measure_activity(Env& env, uint64_t frames, const std::function<double()>& frame_allocs);

}  // namespace tb
