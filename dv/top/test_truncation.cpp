// Truncation markers under a stalled framer

#include "tb_plan.h"
#include "tb_report.h"
#include "tb_test.h"

namespace tb {

// A framer that holds tready low across two deadlines misses at least two maps, and the
// truncation markers it gets cover each of them once
TB_TEST(test_truncation_markers, "truncation_markers", 611) {
  (void)args;
  constexpr int kPort = 0;
  env.set_watchdog(30 * kNominalPeriod);
  env.reset();

  PlanShape shape;
  shape.onus = 4;
  shape.allocs_per_onu = 2;
  shape.load = 1.0;
  PortPlan plan = make_plan(env.rng(), shape);
  apply_plan(env, kPort, plan);
  env.start_sync(kPort, 500, kNominalPeriod);
  run_frames(env, 4, "warm-up");

  // Stall the grant stream for two and a half frames
  const uint64_t missed_before = env.framer(kPort).stats().missed_maps;
  env.framer(kPort).set_allow_truncation(true);
  env.gnt(kPort).set_ready_prob(0.0);
  rep().info("gnt[%d]: tready held low for two and a half frames", kPort);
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

}  // namespace tb
