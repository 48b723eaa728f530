// Truncation markers under a stalled framer

#include "tb_plan.h"
#include "tb_report.h"
#include "tb_test.h"

namespace tb {

namespace {

// Stall the grant stream of one port for two and a half frames. The framer misses at least two maps,
// the markers cover each of them once, and a job that ran gives markers with no_job = 0 only.
void run_truncation(Env& env, int cycle_code) {
  constexpr int kPort = 0;
  env.set_watchdog(30 * kNominalPeriod);
  env.reset();

  PlanShape shape;
  shape.onus = 4;
  shape.allocs_per_onu = 2;
  shape.load = 1.0;
  shape.cycle_code = cycle_code;
  PortPlan plan = make_plan(env.rng(), shape);
  apply_plan(env, kPort, plan);
  env.start_sync(kPort, 500, kNominalPeriod);
  run_frames(env, 4, "warm-up");

  // Stall the grant stream for two and a half frames
  const uint64_t missed_before = env.framer(kPort).stats().missed_maps;
  env.framer(kPort).set_allow_truncation(true);
  env.gnt(kPort).set_ready_prob(0.0);
  rep().info("gnt[%d]: tready held low for two and a half frames, N %d", kPort, 1 << cycle_code);
  env.run(5 * kNominalPeriod / 2);
  env.gnt(kPort).set_ready_prob(1.0);
  run_frames(env, 3, "after the stall");

  const uint64_t missed = env.framer(kPort).stats().missed_maps - missed_before;
  rep().info("port %d: %llu maps covered by truncation markers", kPort, static_cast<unsigned long long>(missed));
  if (missed < 2) {
    rep().error("port %d: %llu maps covered by markers after a stall across two deadlines, expected 2 or more",
                kPort, static_cast<unsigned long long>(missed));
  }
}

}  // namespace

TB_TEST(test_truncation_markers, "truncation_markers", 611) {
  (void)args;
  run_truncation(env, 0);
}

// The same at N = 4, where the stall covers frames after the second snapshot of a cycle whose job ran
TB_TEST(test_truncation_markers_n4, "truncation_markers_n4", 612) {
  (void)args;
  run_truncation(env, 2);
}

}  // namespace tb
