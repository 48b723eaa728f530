// Snapshot offsets near, at and above the deadline count

#include <vector>

#include "tb_maps.h"
#include "tb_plan.h"
#include "tb_report.h"
#include "tb_test.h"

namespace tb {

namespace {

constexpr int kLatePort = 0;
constexpr uint32_t kLatePeriod = 20000;
constexpr uint32_t kLateDeadline = kLatePeriod - kDeadlineLead;
constexpr uint16_t kNormalOffset = 1000;
constexpr uint32_t kBurstRecords = 16;
constexpr uint32_t kBurstLead = 4;

// Run port 0 at 10G, N 1 and a SYNC period of 20,000 with dynamic allocs under load, and commit
// each late offset in turn with the normal offset between them. A late offset of every_late
// leaves no job in time, so no map of its frames may be sent whole. After each return to the
// normal offset no job may be late, and the port must run as before with no reset.
void run_late_offsets(Env& env, const TestArgs& args, const std::vector<uint16_t>& offsets, bool every_late) {
  constexpr uint32_t kTolerance = 8;
  const uint64_t frames = scaled(6, args);
  env.set_watchdog(offsets.size() * (2 * frames + 8) * kLatePeriod + 8 * kNominalPeriod);
  env.reset();
  env.framer(kLatePort).set_allow_truncation(true);
  env.framer(kLatePort).set_allow_skips(true);
  env.gnt(kLatePort).set_ready_prob(1.0);

  // Count the maps and markers of the port
  MapCounter counter(env);
  const MapCount& count = counter[kLatePort];

  // Provision the port and lock it at the normal offset
  PlanShape shape;
  shape.onus = 8;
  shape.allocs_per_onu = 2;
  shape.snapshot_offset = kNormalOffset;
  shape.load = 1.2;
  shape.idle_share = 0;
  PortPlan plan = make_plan(env.rng(), shape);
  plan.sync_tolerance = kTolerance;
  apply_plan(env, kLatePort, plan);
  env.write(port_reg(kLatePort, kPortSync), kLatePeriod | (kTolerance << 24));
  env.start_sync(kLatePort, 500, kLatePeriod);
  env.run(frames * kLatePeriod);
  rep().info("port %d: 10G, N 1, SYNC period %u, deadline count %u, %zu dynamic allocs, %llu maps whole", kLatePort,
             kLatePeriod, kLateDeadline, plan.allocs.size(), static_cast<unsigned long long>(count.whole));
  if (count.whole == 0) rep().fatal("port %d: no map was sent whole at SNAPSHOT %u", kLatePort, kNormalOffset);
  const uint32_t burst_alloc = plan.allocs.front().index;
  uint64_t bursts = 0;

  for (uint16_t offset : offsets) {
    // Commit the late offset and let the commit apply
    env.write(port_reg(kLatePort, kPortSnapshot), offset);
    env.commit(kLatePort);
    env.run(2 * kLatePeriod);
    const MapCount late_before = count;

    // Commit every third frame, so that some late jobs also come with a commit copy, and send
    // a burst of records for one alloc just before each snapshot. The records wait for each
    // other in gd_est, so the snapshot event behind them still waits when the job is late.
    for (uint64_t frame = 0; frame < frames; ++frame) {
      if (frame % 3 == 0) env.commit(kLatePort);
      const uint64_t snapshot = env.timer(kLatePort).next_snapshot_estimate();
      if (snapshot > env.cycle() + kBurstRecords + kBurstLead) {
        RecordDesc record;
        record.tag = static_cast<uint32_t>(env.model().est(kLatePort, burst_alloc).gen) << 10 | burst_alloc;
        record.frame = static_cast<uint16_t>(env.timer(kLatePort).frame() - 20) & 0xFF;
        for (uint32_t i = 0; i < kBurstRecords; ++i) {
          env.onus(kLatePort).schedule(snapshot - kBurstLead - kBurstRecords + i, encode_record(record));
        }
        ++bursts;
      }
      env.run(kLatePeriod);
    }
    const uint64_t whole = count.whole - late_before.whole;
    const uint64_t no_job = count.no_job - late_before.no_job;
    rep().info("SNAPSHOT %u (deadline count %+d): %llu maps whole, %llu markers, %llu with no_job in %llu frames",
               offset, static_cast<int>(offset) - static_cast<int>(kLateDeadline), static_cast<unsigned long long>(whole),
               static_cast<unsigned long long>(count.markers - late_before.markers),
               static_cast<unsigned long long>(no_job), static_cast<unsigned long long>(frames));
    if (every_late && whole != 0) {
      rep().error("SNAPSHOT %u: %llu maps sent whole, where every job is late", offset,
                  static_cast<unsigned long long>(whole));
    }
    if (every_late && no_job == 0) rep().error("SNAPSHOT %u: no marker with no_job, where every job is late", offset);

    // Commit the normal offset again, after which no job may be late
    env.write(port_reg(kLatePort, kPortSnapshot), kNormalOffset);
    env.commit(kLatePort);
    env.run(3 * kLatePeriod);
    const MapCount normal_before = count;
    env.run(frames * kLatePeriod);
    const uint64_t markers = count.markers - normal_before.markers;
    rep().info("SNAPSHOT %u again: %llu maps whole, %llu markers in %llu frames", kNormalOffset,
               static_cast<unsigned long long>(count.whole - normal_before.whole),
               static_cast<unsigned long long>(markers), static_cast<unsigned long long>(frames));
    if (markers != 0) {
      rep().error("SNAPSHOT %u again: %llu markers after the recovery", kNormalOffset,
                  static_cast<unsigned long long>(markers));
    }
    if (count.whole == normal_before.whole) rep().error("SNAPSHOT %u again: no map sent whole", kNormalOffset);
  }

  // Every skip followed by the model
  const FramerStats& s = env.framer(kLatePort).stats();
  rep().info("port %d: %llu record bursts for alloc %u, %llu skipped jobs shown by markers, %llu followed by the "
             "model, %llu mismatched maps", kLatePort, static_cast<unsigned long long>(bursts), burst_alloc,
             static_cast<unsigned long long>(s.skipped_cycles),
             static_cast<unsigned long long>(env.model().skipped_jobs(kLatePort)),
             static_cast<unsigned long long>(s.mismatched_maps));
  if (s.skipped_cycles != env.model().skipped_jobs(kLatePort)) {
    rep().error("port %d: %llu skipped jobs shown by markers, the model followed %llu", kLatePort,
                static_cast<unsigned long long>(s.skipped_cycles),
                static_cast<unsigned long long>(env.model().skipped_jobs(kLatePort)));
  }
  if (s.skipped_cycles == 0) rep().error("port %d: no job was skipped, so the test did not reach its case", kLatePort);
  final_checks(env, {kLatePort});
}

}  // namespace

// A snapshot offset at or above the deadline count moves the deadline to the cycle after the
// snapshot, which is before the cycle in which the job of a boundary can start its gather
TB_TEST(test_snapshot_at_deadline, "snapshot_at_deadline", 907) {
  run_late_offsets(env, args, {static_cast<uint16_t>(kLateDeadline), static_cast<uint16_t>(kLateDeadline + 2000)},
                   true);
}

// Snapshot offsets 2, 5 and 9 cycles below the deadline count, where a job is late unless its
// gather starts within that many cycles of its post
TB_TEST(test_snapshot_near_deadline, "snapshot_near_deadline", 908) {
  run_late_offsets(env, args,
                   {static_cast<uint16_t>(kLateDeadline - 2), static_cast<uint16_t>(kLateDeadline - 5),
                    static_cast<uint16_t>(kLateDeadline - 9)},
                   false);
}

}  // namespace tb
