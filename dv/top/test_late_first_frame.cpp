// First deadline of a cycle before its job starts

#include <vector>

#include "tb_maps.h"
#include "tb_plan.h"
#include "tb_report.h"
#include "tb_test.h"

namespace tb {

namespace {

constexpr int kPort = 0;
constexpr uint32_t kPeriod = 20000;
constexpr uint32_t kDeadlineCount = kPeriod - kDeadlineLead;
constexpr uint16_t kNormalOffset = 1000;

// Run port 0 at 10G, N 2 and a SYNC period of 20,000 under load, and commit snapshot offsets
// that fire the first deadline of each cycle 2, 1 and 0 cycles after the cycle of the job's
// post. The job of every cycle starts its gather after that deadline and before the last one,
// so the map of the first frame of every cycle is missed with no_job = 1.
void run_first_frame(Env& env, const TestArgs& args) {
  constexpr uint32_t kTolerance = 8;
  const uint64_t frames = 2 * scaled(4, args);
  const std::vector<uint16_t> offsets = {static_cast<uint16_t>(kDeadlineCount - 2),
                                         static_cast<uint16_t>(kDeadlineCount - 1),
                                         static_cast<uint16_t>(kDeadlineCount)};
  env.set_watchdog(offsets.size() * (frames + 8) * kPeriod + 8 * kNominalPeriod);
  env.reset();
  env.framer(kPort).set_allow_truncation(true);
  env.framer(kPort).set_allow_skips(true);
  env.gnt(kPort).set_ready_prob(1.0);

  // Count the maps and markers of the port
  MapCounter counter(env);
  const MapCount& count = counter[kPort];

  // Provision the port and lock it at the normal offset
  PlanShape shape;
  shape.onus = 8;
  shape.allocs_per_onu = 2;
  shape.cycle_code = 1;
  shape.snapshot_offset = kNormalOffset;
  shape.load = 1.2;
  shape.idle_share = 0;
  PortPlan plan = make_plan(env.rng(), shape);
  plan.sync_tolerance = kTolerance;
  apply_plan(env, kPort, plan);
  env.write(port_reg(kPort, kPortSync), kPeriod | (kTolerance << 24));
  env.start_sync(kPort, 500, kPeriod);
  env.run(frames * kPeriod);
  if (count.whole == 0) rep().fatal("port %d: no map was sent whole at SNAPSHOT %u", kPort, kNormalOffset);

  for (uint16_t offset : offsets) {
    // Commit the offset and let the commit apply
    env.write(port_reg(kPort, kPortSnapshot), offset);
    env.commit(kPort);
    env.run(4 * kPeriod);
    const MapCount before = count;
    env.run(frames * kPeriod);
    const uint64_t markers = count.markers - before.markers;
    const uint64_t no_job = count.no_job - before.no_job;
    rep().info("SNAPSHOT %u (deadline count %+d): %llu maps whole, %llu markers, %llu with no_job in %llu frames",
               offset, static_cast<int>(offset) - static_cast<int>(kDeadlineCount),
               static_cast<unsigned long long>(count.whole - before.whole),
               static_cast<unsigned long long>(markers), static_cast<unsigned long long>(no_job),
               static_cast<unsigned long long>(frames));
    if (no_job + 1 < frames / 2) {
      rep().error("SNAPSHOT %u: %llu markers with no_job in %llu cycles, where the first deadline of every "
                  "cycle comes before its job starts", offset, static_cast<unsigned long long>(no_job),
                  static_cast<unsigned long long>(frames / 2));
    }
  }

  // Return to the normal offset
  env.write(port_reg(kPort, kPortSnapshot), kNormalOffset);
  env.commit(kPort);
  env.run(4 * kPeriod);
  const FramerStats& s = env.framer(kPort).stats();
  rep().info("port %d: %llu late cycles, %llu skipped jobs shown by markers, %llu followed by the model, %llu "
             "mismatched maps", kPort, static_cast<unsigned long long>(s.late_cycles),
             static_cast<unsigned long long>(s.skipped_cycles),
             static_cast<unsigned long long>(env.model().skipped_jobs(kPort)),
             static_cast<unsigned long long>(s.mismatched_maps));
  final_checks(env, {kPort});
}

}  // namespace

// At N = 2 the first deadline of a cycle can fire before the job of the cycle starts, in the
// cycle of its post as well
TB_TEST(test_late_first_frame_n2, "late_first_frame_n2", 917) { run_first_frame(env, args); }

}  // namespace tb
