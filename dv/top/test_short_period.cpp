// Short nominal periods

#include <algorithm>
#include <vector>

#include "tb_maps.h"
#include "tb_plan.h"
#include "tb_report.h"
#include "tb_test.h"

namespace tb {

namespace {

constexpr int kPort = 0;
constexpr uint32_t kTolerance = 8;
constexpr int kSnapshotBit = 50;
constexpr uint64_t kRecordGap = 64;

void set_sync(Env& env, int port, uint32_t period, uint32_t tolerance) {
  env.write(port_reg(port, kPortSync), period | (tolerance << 24));
}

// Cycles of a frame at a short nominal period, which the snapshot spacing stretches to about 4,096
uint64_t frame_cycles(uint32_t period) { return std::max<uint64_t>(period, kSnapshotSpacing) + 2 * kTolerance; }

// Wait until the commit of the port has left the pending state, and return its COMMIT value
uint32_t wait_commit(Env& env, uint64_t limit) {
  const uint64_t end = env.cycle() + limit;
  uint32_t value = env.read(port_reg(kPort, kPortCommit));
  while (value & 1) {
    if (env.cycle() >= end) rep().fatal("port %d: commit still pending after %llu cycles", kPort,
                                        static_cast<unsigned long long>(limit));
    env.run(500);
    value = env.read(port_reg(kPort, kPortCommit));
  }
  return value;
}

// One port at 10G, SNAPSHOT 0, locked at a short period, a TBL_CMD write and a COMMIT, and reports sent on the
// record stream every 64 cycles. The port locks at the short period, or first at the nominal one with traffic
// and then takes a SYNC write and edges at the short period.
void run_short_period(Env& env, const TestArgs& args, uint32_t period, uint8_t cycle_code, bool switched) {
  const int frames_per_cycle = cycle_frames_of(cycle_code);
  const uint64_t short_frames = scaled(24, args) + 4 * static_cast<uint64_t>(frames_per_cycle);
  const uint64_t frame = frame_cycles(period);
  env.set_watchdog(12 * kNominalPeriod + (short_frames + 16 * frames_per_cycle + 16) * 2 * frame);
  env.reset();
  MapCounter counter(env);
  env.framer(kPort).set_allow_truncation(true);
  env.framer(kPort).set_allow_skips(true);
  env.gnt(kPort).set_ready_prob(1.0);

  // Design snapshots from the frame events, and reports of the plan's allocs at a fixed rate
  std::string reason;
  if (!env.probes().resolve(env.context(), reason)) rep().fatal("probes cannot be read: %s", reason.c_str());
  std::vector<uint64_t> snapshots;
  bool reports = false;
  std::vector<int> indices;
  env.set_step_hook([&](uint64_t cycle) {
    if (bits(env.probes().now("frame_event", kPort), kSnapshotBit, kSnapshotBit)) snapshots.push_back(cycle);
    if (!reports || indices.empty() || cycle % kRecordGap != 0) return;
    const int index = indices[env.rng().below(static_cast<uint32_t>(indices.size()))];
    RecordDesc record;
    record.report_valid = true;
    record.tag = (static_cast<uint32_t>(env.model().est(kPort, index).gen) << 10) | static_cast<uint32_t>(index);
    record.frame = env.timer(kPort).frame() & 0xFF;
    record.occupancy = env.rng().below(4000);
    record.used = 0;
    env.rpt(kPort).push(encode_record(record));
  });

  // Lock at the nominal period with traffic, or at the short period
  PlanShape shape;
  shape.onus = 8;
  shape.allocs_per_onu = 2;
  shape.cycle_code = cycle_code;
  shape.snapshot_offset = 0;
  shape.load = 1.2;
  shape.idle_share = 0;
  PortPlan plan = make_plan(env.rng(), shape);
  plan.sync_tolerance = kTolerance;
  apply_plan(env, kPort, plan);
  for (const AllocSpec& alloc : plan.allocs) indices.push_back(alloc.index);
  uint64_t snapshots_at_switch = 0;
  MapCount settled;
  if (switched) {
    env.start_sync(kPort, 500, kNominalPeriod);
    env.run(3 * kNominalPeriod);
    wait_commit(env, 4 * kNominalPeriod);
    reports = true;
    env.run(3 * kNominalPeriod);
    rep().info("port %d: 10G, N %d, SNAPSHOT 0, %zu dynamic allocs, %llu maps whole and %llu markers at the nominal "
               "period", kPort, frames_per_cycle, plan.allocs.size(),
               static_cast<unsigned long long>(counter[kPort].whole),
               static_cast<unsigned long long>(counter[kPort].markers));
    snapshots_at_switch = snapshots.size();

    // Switch the nominal period and the source together
    set_sync(env, kPort, period, kTolerance);
    env.sync(kPort).set_period(period);
    rep().info("port %d: SYNC period %u and T %u from cycle %llu, frames of about %llu cycles expected", kPort, period,
               kTolerance, static_cast<unsigned long long>(env.cycle()), static_cast<unsigned long long>(frame));
    env.run(4 * frame);
    settled = counter[kPort];
    env.run(4 * frame);
  } else {
    set_sync(env, kPort, period, kTolerance);
    env.start_sync(kPort, 500, period);
    rep().info("port %d: 10G, N %d, SNAPSHOT 0, %zu dynamic allocs, SYNC period %u and T %u before the lock, frames "
               "of about %llu cycles expected", kPort, frames_per_cycle, plan.allocs.size(), period, kTolerance,
               static_cast<unsigned long long>(frame));
    env.run(4 * frame);
    wait_commit(env, 4 * frames_per_cycle * frame + kNominalPeriod);
    reports = true;
    env.run(4 * frame);
  }

  // Change one SLA entry through TBL_CMD, then commit and wait for the boundary that applies it
  const uint32_t applied_before = env.read(port_reg(kPort, kPortCommit)) >> 16;
  AllocSpec changed = plan.allocs.front();
  changed.assured = changed.assured / 2;
  changed.maximum = changed.maximum + 100;
  env.provision_alloc(kPort, changed);
  env.commit(kPort);
  const uint64_t requested = env.cycle();
  const uint32_t commit = wait_commit(env, 4 * frames_per_cycle * frame + 4 * kNominalPeriod);
  const uint32_t applied = (commit >> 16) - applied_before;
  rep().info("port %d: TBL_CMD write and COMMIT in cycle %llu, COMMIT 0x%08x in cycle %llu, %u applied", kPort,
             static_cast<unsigned long long>(requested), commit, static_cast<unsigned long long>(env.cycle()), applied);
  if (commit & 2) rep().error("port %d: commit refused with reason %u", kPort, (commit >> 4) & 0xF);
  if (applied != 1) rep().error("port %d: %u commits applied, expected 1", kPort, applied);

  // Short frames with the new entry
  const uint64_t end = env.cycle() + short_frames * frame;
  while (env.cycle() < end) {
    env.run(std::min<uint64_t>(8 * frame, end - env.cycle()));
    const FramerStats& s = env.framer(kPort).stats();
    rep().info("port %d: cycle %llu, %llu snapshots, %llu maps whole, %llu markers covering %llu maps, %llu records "
               "taken", kPort, static_cast<unsigned long long>(env.cycle()),
               static_cast<unsigned long long>(snapshots.size()), static_cast<unsigned long long>(counter[kPort].whole),
               static_cast<unsigned long long>(counter[kPort].markers), static_cast<unsigned long long>(s.missed_maps),
               static_cast<unsigned long long>(env.rpt(kPort).accepted()));
  }
  reports = false;
  Framer& framer = env.framer(kPort);
  env.wait_until([&] { return framer.expected_pending() == 0 && !framer.in_map(); }, 8 * frame + kNominalPeriod,
                 "every expected map resolved");
  env.set_step_hook(nullptr);

  // One map or one covered frame per snapshot, as the reference timer counts them
  const FramerStats& s = framer.stats();
  const uint64_t expected = env.timer(kPort).epoch();
  const uint64_t resolved = (s.maps - s.markers) + s.missed_maps;
  rep().info("port %d: %llu snapshots by the reference timer, %llu seen at frame_evt_o, %llu maps whole, %llu "
             "covered by markers", kPort, static_cast<unsigned long long>(expected),
             static_cast<unsigned long long>(snapshots.size()), static_cast<unsigned long long>(s.maps - s.markers),
             static_cast<unsigned long long>(s.missed_maps));
  if (resolved != expected) {
    rep().error("port %d: %llu maps and covered frames for %llu snapshots, one of either is due per frame", kPort,
                static_cast<unsigned long long>(resolved), static_cast<unsigned long long>(expected));
  }
  if (snapshots.size() != expected) {
    rep().error("port %d: %llu snapshots at frame_evt_o, the reference timer fired %llu", kPort,
                static_cast<unsigned long long>(snapshots.size()), static_cast<unsigned long long>(expected));
  }

  // Snapshots in the cycles of the reference timer
  const std::vector<uint64_t>& reference = env.snapshot_cycles(kPort);
  uint64_t moved = 0;
  const size_t compared = std::min(reference.size(), snapshots.size());
  for (size_t i = 0; i < compared; ++i) {
    const uint64_t seen = snapshots[snapshots.size() - compared + i];
    const uint64_t fired = reference[reference.size() - compared + i];
    if (seen == fired || ++moved > 4) continue;
    rep().error("port %d: snapshot in cycle %llu at frame_evt_o, the reference timer fired it in cycle %llu", kPort,
                static_cast<unsigned long long>(seen), static_cast<unsigned long long>(fired));
  }
  if (moved > 4) {
    rep().error("port %d: %llu of %zu snapshots off the cycles of the reference timer", kPort,
                static_cast<unsigned long long>(moved), compared);
  }

  // Snapshots at least SnapshotSpacing apart
  uint64_t closest = ~0ULL;
  uint64_t widest = 0;
  for (size_t i = snapshots_at_switch + 1; i < snapshots.size(); ++i) {
    const uint64_t gap = snapshots[i] - snapshots[i - 1];
    closest = std::min(closest, gap);
    if (i > snapshots_at_switch + 1) widest = std::max(widest, gap);
    if (gap < kSnapshotSpacing) {
      rep().error("port %d: snapshots in cycles %llu and %llu, %llu apart, below %u", kPort,
                  static_cast<unsigned long long>(snapshots[i - 1]), static_cast<unsigned long long>(snapshots[i]),
                  static_cast<unsigned long long>(gap), kSnapshotSpacing);
    }
  }
  rep().info("port %d: snapshots at the short period from %llu to %llu cycles apart, CNT_RELOCK %u, %llu re-locks "
             "by the reference timer", kPort, static_cast<unsigned long long>(closest),
             static_cast<unsigned long long>(widest), env.read(port_reg(kPort, kPortCntRelock)),
             static_cast<unsigned long long>(env.sync_relocks(kPort)));

  // Every map missed and marked at a deadline count of 0
  if (counter[kPort].whole != settled.whole) {
    rep().error("port %d: %llu maps sent whole at a nominal period of %u, whose deadline count is 0", kPort,
                static_cast<unsigned long long>(counter[kPort].whole - settled.whole), period);
  }
  if (counter[kPort].markers == settled.markers) rep().error("port %d: no marker at the short period", kPort);
  final_checks(env, {kPort});
}

}  // namespace

TB_TEST(test_short_period_2000_n1, "short_period_2000_n1", 961) { run_short_period(env, args, 2000, 0, true); }

TB_TEST(test_short_period_2000_n4, "short_period_2000_n4", 962) { run_short_period(env, args, 2000, 2, true); }

TB_TEST(test_short_period_200_n1, "short_period_200_n1", 963) { run_short_period(env, args, 200, 0, true); }

TB_TEST(test_short_period_200_n4, "short_period_200_n4", 964) { run_short_period(env, args, 200, 2, true); }

TB_TEST(test_short_lock_2000_n1, "short_lock_2000_n1", 965) { run_short_period(env, args, 2000, 0, false); }

TB_TEST(test_short_lock_2000_n4, "short_lock_2000_n4", 966) { run_short_period(env, args, 2000, 2, false); }

TB_TEST(test_short_lock_200_n1, "short_lock_200_n1", 967) { run_short_period(env, args, 200, 0, false); }

TB_TEST(test_short_lock_200_n4, "short_lock_200_n4", 968) { run_short_period(env, args, 200, 2, false); }

}  // namespace tb
