// Re-locks, late jobs and the deadline guard

#include <algorithm>
#include <map>

#include "tb_maps.h"
#include "tb_plan.h"
#include "tb_report.h"
#include "tb_test.h"

namespace tb {

namespace {

// Run cycles and print the frames, maps and markers of the given ports every ten nominal frames
void run_cycles(Env& env, uint64_t cycles, const char* what, const std::vector<int>& ports) {
  const uint64_t end = env.cycle() + cycles;
  uint64_t next = env.cycle() + 10 * kNominalPeriod;
  while (env.cycle() < end) {
    env.run(std::min(end, next) - env.cycle());
    if (env.cycle() < next && env.cycle() < end) continue;
    std::string line;
    for (int p : ports) {
      const FramerStats& s = env.framer(p).stats();
      line += strf(" p%d %llu frames %llu maps %llu missed", p,
                   static_cast<unsigned long long>(env.timer(p).frames()),
                   static_cast<unsigned long long>(s.maps), static_cast<unsigned long long>(s.missed_maps));
    }
    rep().info("%s: cycle %llu,%s", what, static_cast<unsigned long long>(env.cycle()), line.c_str());
    next += 10 * kNominalPeriod;
  }
}

// Wait until every map that the model expects of a port is resolved, then hold the snapshots to the
// maps and markers seen: one map or one covered frame per snapshot
void check_one_per_frame(Env& env, int port, uint64_t snapshots_before, uint64_t resolved_before) {
  Framer& framer = env.framer(port);
  env.wait_until([&] { return framer.expected_pending() == 0 && !framer.in_map(); }, 4 * kNominalPeriod,
                 "every expected map resolved");
  const uint64_t snapshots = env.timer(port).epoch() - snapshots_before;
  const FramerStats& s = framer.stats();
  const uint64_t whole = s.maps - s.markers;
  const uint64_t resolved = whole + s.missed_maps - resolved_before;
  rep().info("port %d: %llu snapshots with a map, %llu maps sent whole or in part and %llu covered by markers",
             port, static_cast<unsigned long long>(snapshots), static_cast<unsigned long long>(whole),
             static_cast<unsigned long long>(s.missed_maps));
  if (resolved != snapshots) {
    rep().error("port %d: %llu maps and covered frames for %llu snapshots, one of either is due per frame", port,
                static_cast<unsigned long long>(resolved), static_cast<unsigned long long>(snapshots));
  }
}

// Post a write whose response is first valid in cycle target, the AXI4-Lite agent having no delays
AxilOpPtr aimed_write(Env& env, uint64_t target, uint64_t latency, uint16_t addr, uint32_t data) {
  env.wait_until([&] { return env.cycle() + latency >= target; }, 2 * kNominalPeriod, "the aimed cycle");
  AxilOpPtr op = env.axil().post_write(addr, data);
  env.wait_until([&] { return op->done; }, kNominalPeriod, "the aimed write");
  if (op->resp_cycle != target) {
    rep().error("write 0x%04x aimed at cycle %llu got its response in cycle %llu", addr,
                static_cast<unsigned long long>(target), static_cast<unsigned long long>(op->resp_cycle));
  }
  return op;
}

// Cycles from posting a write to its response, with the agent's delays off
uint64_t write_latency(Env& env, uint16_t addr, uint32_t data) {
  const uint64_t posted = env.cycle();
  AxilOpPtr op = env.axil().post_write(addr, data);
  env.wait_until([&] { return op->done; }, kNominalPeriod, "a timed write");
  return op->resp_cycle - posted;
}

void set_sync(Env& env, int port, uint32_t period, uint32_t tolerance) {
  env.write(port_reg(port, kPortSync), period | (tolerance << 24));
}

}  // namespace

// A sync edge P + 10 after the one before, while a commit's response comes two cycles after the
// own-timed frame start. The late edge re-locks and starts its frame at once, and the commit applies at
// the boundary of that frame, whose snapshot the spacing holds to 4,096 cycles after the one before.
TB_TEST(test_relock_commit, "relock_commit", 901) {
  constexpr uint32_t kPeriod = 20000;
  constexpr uint32_t kTolerance = 8;
  constexpr int kPort = 0;
  const uint64_t after = scaled(24, args);
  env.set_watchdog((after + 60) * 2 * kPeriod + 8 * kNominalPeriod);
  env.reset();
  MapCounter counter(env);

  // Allow the marker of the map that the late edge cuts off, whose job has not started then
  env.framer(kPort).set_allow_truncation(true);
  env.framer(kPort).set_allow_skips(true);
  std::array<PortPlan, 2> plans;
  for (int p = 0; p < 2; ++p) {
    PlanShape shape;
    shape.onus = 6;
    shape.allocs_per_onu = 2;
    shape.snapshot_offset = 0;
    shape.load = 1.2;
    shape.idle_share = 0;
    plans[p] = make_plan(env.rng(), shape);
    plans[p].sync_tolerance = kTolerance;
    apply_plan(env, p, plans[p]);
    set_sync(env, p, kPeriod, kTolerance);
    env.start_sync(p, 300 + 7001 * p, kPeriod);
  }
  rep().info("ports 0 and 1: 10G, N 1, SNAPSHOT 0, SYNC period %u and T %u, %zu and %zu dynamic allocs", kPeriod,
             kTolerance, plans[0].allocs.size(), plans[1].allocs.size());
  run_cycles(env, 12 * kPeriod, "lock", {0, 1});
  const uint64_t relocks_before = env.sync_relocks(kPort);

  // Take a frame start on an edge, then delay the next edge and every later one by 10 cycles
  const uint64_t frames = env.timer(kPort).frames();
  env.wait_until([&] { return env.timer(kPort).frames() > frames; }, 2 * kPeriod, "a frame start");
  const uint64_t own_start = env.timer(kPort).frame_start_cycle() + env.timer(kPort).period();
  env.sync(kPort).jump(10);
  rep().info("port %d: next edge 10 cycles late, own-timed start expected in cycle %llu", kPort,
             static_cast<unsigned long long>(own_start));

  // Change one SLA entry, then aim the commit's response at two cycles after the own-timed start
  fast_axil(env);
  AllocSpec changed = plans[kPort].allocs.front();
  changed.assured = changed.assured / 2;
  changed.maximum = changed.maximum + 100;
  env.provision_alloc(kPort, changed);
  const uint64_t latency = write_latency(env, port_reg(kPort, kPortSnapshot), 0);
  aimed_write(env, own_start + 2, latency, port_reg(kPort, kPortCommit), 1);
  normal_axil(env);
  env.wait_until([&] { return env.timer(kPort).frames() > frames + 1; }, 2 * kPeriod, "the own-timed start");
  if (env.timer(kPort).frame_start_cycle() != own_start) {
    rep().error("port %d: the reference timer started the frame in cycle %llu, not in the own-timed cycle %llu",
                kPort, static_cast<unsigned long long>(env.timer(kPort).frame_start_cycle()),
                static_cast<unsigned long long>(own_start));
  }

  // Expect the frame of the late edge at the edge, and its snapshot at the spacing
  const uint64_t own_snapshot = env.timer(kPort).last_snapshot();
  env.wait_until([&] { return env.timer(kPort).frames() > frames + 2; }, 2 * kPeriod, "the frame of the late edge");
  const uint64_t relock_start = env.timer(kPort).frame_start_cycle();
  env.wait_until([&] { return env.timer(kPort).last_snapshot() != own_snapshot; }, 2 * kPeriod,
                 "the snapshot after the late edge");
  rep().info("port %d: own-timed snapshot in cycle %llu, frame of the late edge from cycle %llu, its snapshot in "
             "cycle %llu", kPort, static_cast<unsigned long long>(own_snapshot),
             static_cast<unsigned long long>(relock_start),
             static_cast<unsigned long long>(env.timer(kPort).last_snapshot()));
  if (own_snapshot != own_start || relock_start != own_start + 10 ||
      env.timer(kPort).last_snapshot() != own_start + kSnapshotSpacing) {
    rep().error("port %d: the reference timer did not start the frame at the late edge %llu with its snapshot held to "
                "cycle %llu, so the test did not reach its case", kPort,
                static_cast<unsigned long long>(own_start + 10),
                static_cast<unsigned long long>(own_start + kSnapshotSpacing));
  }

  // Run on after the late edge, one missing edge and one re-lock
  run_cycles(env, after * kPeriod, "after the late edge", {0, 1});
  rep().info("port %d: %llu re-locks, %llu held frame starts, %llu missing edges, P %u", kPort,
             static_cast<unsigned long long>(env.sync_relocks(kPort) - relocks_before),
             static_cast<unsigned long long>(env.timer(kPort).held_starts()),
             static_cast<unsigned long long>(env.sync_missing(kPort)), env.timer(kPort).period());
  if (env.sync_relocks(kPort) - relocks_before != 1 || env.sync_missing(kPort) != 1) {
    rep().error("port %d: the late edge T + 2 after the own-timed start is one missing edge and one re-lock", kPort);
  }
  if (env.timer(kPort).start_held()) rep().error("port %d: a frame start still waits for its snapshot at the end", kPort);
  check_one_per_frame(env, kPort, 0, 0);
  check_one_per_frame(env, 1, 0, 0);
  for (int p = 0; p < 2; ++p) {
    rep().info("port %d: %llu maps whole, %llu markers, %llu mismatched", p,
               static_cast<unsigned long long>(counter[p].whole), static_cast<unsigned long long>(counter[p].markers),
               static_cast<unsigned long long>(env.framer(p).stats().mismatched_maps));
  }
  if (env.framer(kPort).stats().missed_maps > 1) {
    rep().error("port %d: %llu maps missed, only the map of the frame that the late edge starts may be", kPort,
                static_cast<unsigned long long>(env.framer(kPort).stats().missed_maps));
  }
  final_checks(env, {0, 1});
}

// Port 0's edges every 200, 3,000 and 4,000 cycles with a FRAME_NUM write among them, then back to
// the nominal period, while ports 1 to 3 run full tables under overload
TB_TEST(test_early_edges, "early_edges", 902) {
  static const uint32_t kSpacing[] = {200, 3000, 4000};
  const uint64_t phase_edges = scaled(50, args);
  const uint64_t after = scaled(8, args);
  env.set_watchdog((phase_edges * 8000 / kNominalPeriod + after + 40) * 2 * kNominalPeriod);
  env.reset();
  MapCounter counter(env);
  for (int p = 0; p < kPorts; ++p) {
    PlanShape shape;
    shape.onus = p == 0 ? 16 : 256;
    shape.allocs_per_onu = p == 0 ? 2 : 4;
    shape.snapshot_offset = static_cast<uint16_t>(p == 0 ? 6000 : 22000 - 5000 * p);
    shape.load = p == 0 ? 1.3 : 2.5;
    shape.fec = p == 3;
    apply_plan(env, p, make_plan(env.rng(), shape));
  }
  for (int p = 0; p < kPorts; ++p) env.start_sync(p, 100 + 13001 * p, kNominalPeriod);
  std::vector<int> ports;
  for (int p = 0; p < kPorts; ++p) ports.push_back(p);
  run_frames(env, 5, "warm-up");

  // Early edges on port 0, markers allowed there only. A start held for its snapshot fires the
  // deadline of the map that the snapshot closes one cycle later, so that map's job is skipped.
  env.framer(0).set_allow_truncation(true);
  env.framer(0).set_allow_skips(true);
  const uint64_t relocks_before = env.sync_relocks(0);
  for (size_t phase = 0; phase < 3; ++phase) {
    const uint64_t drive = env.sync(0).next_drive();
    env.wait_until([&] { return env.cycle() > drive; }, 2 * kNominalPeriod, "the next edge");
    const uint64_t start = env.sync(0).toggles();
    const double old_period = env.sync(0).period();
    env.sync(0).set_period(kSpacing[phase]);
    env.sync(0).jump(static_cast<double>(kSpacing[phase]) - old_period);
    rep().info("port 0: %llu edges every %u cycles from cycle %llu", static_cast<unsigned long long>(phase_edges),
               kSpacing[phase], static_cast<unsigned long long>(env.cycle()));
    if (phase == 1) {
      env.wait_until([&] { return env.sync(0).toggles() >= start + phase_edges / 2; }, 2 * kNominalPeriod,
                     "half the edges");
      rep().info("port 0: FRAME_NUM write of 0x4000 in frame %u", env.timer(0).frame());
      env.write(port_reg(0, kPortFrameNum), 0x4000);
    }
    env.wait_until([&] { return env.sync(0).toggles() >= start + phase_edges; },
                   (phase_edges * kSpacing[phase] / kNominalPeriod + 3) * kNominalPeriod, "the edges of the phase");
    rep().info("port 0: phase of %u cycles done, %llu re-locks so far, frame %u", kSpacing[phase],
               static_cast<unsigned long long>(env.sync_relocks(0) - relocks_before), env.timer(0).frame());
  }

  // Back to the nominal period, the first edge of which starts its frame in time
  env.sync(0).set_period(kNominalPeriod);
  env.sync(0).jump(static_cast<double>(kNominalPeriod) - 4000.0);
  const uint64_t first_edge = env.sync(0).next_edge();
  rep().info("port 0: edges every %u cycles again from cycle %llu, the first in cycle %llu", kNominalPeriod,
             static_cast<unsigned long long>(env.cycle()), static_cast<unsigned long long>(first_edge));
  bool on_edges = false;
  uint64_t back = 0;
  env.set_frame_hook([&](const FrameEvent& event) {
    if (event.port == 0 && event.frame_start && event.on_edge && !event.relock && !on_edges) {
      on_edges = true;
      back = event.cycle;
    }
  });
  env.wait_until([&] { return on_edges; }, 16 * kNominalPeriod, "a frame start on an edge in time");
  env.set_frame_hook(nullptr);
  const uint64_t mismatched = env.framer(0).stats().mismatched_maps;
  const uint64_t markers = counter[0].markers;
  rep().info("port 0: back on its edges in cycle %llu, %llu re-locks, %llu frame starts held for their snapshot",
             static_cast<unsigned long long>(back),
             static_cast<unsigned long long>(env.sync_relocks(0) - relocks_before),
             static_cast<unsigned long long>(env.timer(0).held_starts()));
  if (back != first_edge) {
    rep().error("port 0: the reference timer was back on the edges in cycle %llu, not at the first edge of the nominal "
                "period in cycle %llu", static_cast<unsigned long long>(back),
                static_cast<unsigned long long>(first_edge));
  }
  if (env.timer(0).held_starts() == 0) {
    rep().error("port 0: no frame start waited for its snapshot, so the test did not reach its case");
  }
  run_frames(env, after, "after the early edges");

  // Every frame of port 0 resolved, and no marker or mismatch once back on the edges
  for (int p = 0; p < kPorts; ++p) check_one_per_frame(env, p, 0, 0);
  rep().info("port 0: %llu maps whole, %llu markers (%llu after the early edges), %llu mismatched (%llu after them)",
             static_cast<unsigned long long>(counter[0].whole), static_cast<unsigned long long>(counter[0].markers),
             static_cast<unsigned long long>(counter[0].markers - markers),
             static_cast<unsigned long long>(env.framer(0).stats().mismatched_maps),
             static_cast<unsigned long long>(env.framer(0).stats().mismatched_maps - mismatched));
  if (counter[0].markers != markers) rep().error("port 0: markers after its edges were back");
  final_checks(env, ports);
}

// A short nominal period on port 0 that divides the nominal one, behind full tables on ports 1 to 3
// whose boundaries come together with one of port 0's. Commits of every SLA entry of ports 1 to 3
// make the jobs after those boundaries long, so that jobs of port 0 are late and skipped. Then the
// nominal period again.
TB_TEST(test_short_period_skip, "short_period_skip", 903) {
  constexpr uint32_t kShortPeriod = kNominalPeriod / 5;
  constexpr uint32_t kTolerance = 8;
  constexpr int kSmallOnus = 4;
  constexpr double kHeavyLoad = 2.5;
  const uint64_t short_frames = scaled(8, args);
  const uint64_t recommits = 3;
  const uint64_t after = scaled(6, args);
  env.set_watchdog((short_frames + after + 40) * 2 * kNominalPeriod);
  env.reset();
  MapCounter counter(env);
  std::vector<int> ports;
  std::array<PortPlan, kPorts> plans;
  for (int p = 0; p < kPorts; ++p) {
    PlanShape shape;
    shape.onus = p == 0 ? kSmallOnus : 256;
    shape.allocs_per_onu = p == 0 ? 2 : 4;
    shape.snapshot_offset = 0;
    shape.load = kHeavyLoad;
    shape.fec = p == 3;
    PortPlan& plan = plans[p];
    plan = make_plan(env.rng(), shape);
    plan.sync_tolerance = kTolerance;
    apply_plan(env, p, plan);
    set_sync(env, p, p == 0 ? kShortPeriod : kNominalPeriod, kTolerance);
    env.gnt(p).set_ready_prob(1.0);
    ports.push_back(p);
  }
  env.framer(0).set_allow_truncation(true);
  env.framer(0).set_allow_skips(true);
  // Start port 0 50 cycles after the others, so that its jobs queue behind theirs
  env.start_sync(0, 150, kShortPeriod);
  for (int p = 1; p < kPorts; ++p) env.start_sync(p, 100, kNominalPeriod);
  rep().info("port 0: 10G, N 1, SYNC period %u, %d ONUs; ports 1 to 3: full tables at %.1f times the frame, "
             "boundaries together", kShortPeriod, kSmallOnus, kHeavyLoad);
  run_cycles(env, 2 * kNominalPeriod, "short frames", ports);

  // Commit every SLA entry of ports 1 to 3 again at their common boundary, so that their long
  // commit copies come with their jobs
  for (uint64_t round = 0; round < recommits; ++round) {
    fast_axil(env);
    for (int p = 1; p < kPorts; ++p) {
      for (const AllocSpec& alloc : plans[p].allocs) env.provision_alloc(p, alloc);
    }
    for (int p = 1; p < kPorts; ++p) env.commit(p);
    normal_axil(env);
    rep().info("ports 1 to 3: every SLA entry written and committed again, %llu jobs of port 0 skipped so far",
               static_cast<unsigned long long>(env.framer(0).stats().skipped_cycles));
    run_cycles(env, short_frames * kNominalPeriod / recommits, "short frames", ports);
  }

  // Back to the nominal period
  set_sync(env, 0, kNominalPeriod, kTolerance);
  env.sync(0).set_period(kNominalPeriod);
  const uint64_t skipped = env.framer(0).stats().skipped_cycles;
  rep().info("port 0: nominal period again from cycle %llu, %llu skipped jobs so far",
             static_cast<unsigned long long>(env.cycle()), static_cast<unsigned long long>(skipped));
  run_frames(env, 3, "recovery");
  const MapCount before = counter[0];
  run_frames(env, after, "after the recovery");

  // Skips seen and followed by the model, none once the period is back
  for (int p = 0; p < kPorts; ++p) {
    check_one_per_frame(env, p, 0, 0);
    const FramerStats& s = env.framer(p).stats();
    rep().info("port %d: %llu maps whole, %llu markers, %llu with no_job, %llu skipped jobs, %llu followed by the "
               "model, %llu mismatched, P %u", p, static_cast<unsigned long long>(counter[p].whole),
               static_cast<unsigned long long>(counter[p].markers), static_cast<unsigned long long>(counter[p].no_job),
               static_cast<unsigned long long>(s.skipped_cycles),
               static_cast<unsigned long long>(env.model().skipped_jobs(p)),
               static_cast<unsigned long long>(s.mismatched_maps), env.timer(p).period());
  }
  if (counter[0].markers != before.markers) {
    rep().error("port 0: %llu markers after the recovery",
                static_cast<unsigned long long>(counter[0].markers - before.markers));
  }
  if (env.framer(0).stats().skipped_cycles == 0) rep().error("no job was skipped, so the test did not reach its case");
  final_checks(env, ports);
}

// At T = 15 a map that the design counts on time has its last beat at least 8,500 cycles before the
// toggle at frame_sync_i that starts its frame, also when that toggle comes 15 cycles early. A job
// whose gather starts after the deadline that the early toggle moves is skipped and marked.
TB_TEST(test_deadline_guard_t15, "deadline_guard_t15", 904) {
  (void)args;
  constexpr uint32_t kPeriod = 20000;
  constexpr uint32_t kTolerance = 15;
  constexpr int kPort = 0;
  constexpr int kEarly = 15;
  constexpr int kEndsBefore = 4;
  constexpr int kEndsAfter = 6;
  env.set_watchdog((kEndsBefore + kEndsAfter + 4) * 6 * kPeriod + 8 * kNominalPeriod);
  env.reset();
  env.framer(kPort).set_allow_truncation(true);
  env.framer(kPort).set_allow_skips(true);
  env.gnt(kPort).set_ready_prob(1.0);

  // Last beats of the maps sent whole
  std::vector<std::pair<uint16_t, uint64_t>> ends;
  env.set_map_hook([&](int port, const std::vector<uint64_t>& beats) {
    if (port != kPort || bits(beats.back(), 63, 60) == kDescTrunc) return;
    ends.push_back({static_cast<uint16_t>(bits(beats[0], 55, 40)), env.cycle()});
  });

  // One port at 10G without allocs, N 1, SYNC period 20,000 and T 15
  PortSetup setup;
  setup.snapshot_offset = 1000;
  env.setup_port(kPort, setup);
  set_sync(env, kPort, kPeriod, kTolerance);
  env.commit(kPort);
  env.start_sync(kPort, 500, kPeriod);
  env.run(6 * kPeriod);
  const uint64_t map_end = env.framer(kPort).stats().last_map_end;
  const uint32_t deadline = kPeriod - kDeadlineLead;
  rep().info("port %d: maps end %llu cycles after their snapshot, deadline count %u", kPort,
             static_cast<unsigned long long>(map_end), deadline);
  if (map_end == 0 || map_end > deadline) rep().fatal("port %d: no map end to aim at", kPort);

  // Aim the map end from kEndsBefore cycles before the deadline count to kEndsAfter after it
  uint64_t measured = 0;
  uint64_t missed = 0;
  int64_t smallest = -1;
  for (int end = -kEndsBefore; end <= kEndsAfter; ++end) {
    const uint32_t offset = static_cast<uint32_t>(static_cast<int64_t>(deadline) - map_end + end);
    env.write(port_reg(kPort, kPortSnapshot), offset);
    env.commit(kPort);
    env.run(3 * kPeriod);

    // Take the next toggle 15 cycles early, once
    const uint64_t drive = env.sync(kPort).next_drive();
    env.wait_until([&] { return env.cycle() > drive; }, 2 * kPeriod, "the next toggle");
    env.sync(kPort).jump(-kEarly);
    const uint64_t early = env.sync(kPort).next_drive();
    const size_t ends_before = ends.size();
    const uint64_t missed_before = env.framer(kPort).stats().missed_maps;
    env.run(3 * kPeriod);

    // Margin of the map that ends before the early toggle, from its last beat to the toggle at the pin
    bool found = false;
    for (size_t i = ends_before; i < ends.size(); ++i) {
      if (ends[i].second >= early || ends[i].second + kPeriod < early) continue;
      found = true;
      const uint64_t margin = early - ends[i].second;
      ++measured;
      if (smallest < 0 || static_cast<int64_t>(margin) < smallest) smallest = static_cast<int64_t>(margin);
      rep().info("SNAPSHOT %u (map end at count %+d from the deadline): map of frame %u ends in cycle %llu, %llu "
                 "cycles before the early toggle at the pin in cycle %llu", offset, end, ends[i].first,
                 static_cast<unsigned long long>(ends[i].second), static_cast<unsigned long long>(margin),
                 static_cast<unsigned long long>(early));
      if (margin < kReleaseMargin) {
        rep().error("map of frame %u counted on time ends %llu cycles before the toggle that starts its frame, "
                    "below %u", ends[i].first, static_cast<unsigned long long>(margin), kReleaseMargin);
      }
    }
    if (!found) {
      const uint64_t covered = env.framer(kPort).stats().missed_maps - missed_before;
      missed += covered != 0;
      rep().info("SNAPSHOT %u (map end at count %+d from the deadline): no map ended before the early toggle, %llu "
                 "maps missed and marked", offset, end, static_cast<unsigned long long>(covered));
      if (covered == 0) rep().error("SNAPSHOT %u: the map before the early toggle was neither sent nor marked", offset);
    }
  }

  // Every frame resolved, every skip followed by the model, and the aim reached the deadline cycle
  check_one_per_frame(env, kPort, 0, 0);
  const FramerStats& s = env.framer(kPort).stats();
  rep().info("port %d: %llu maps measured, smallest margin %lld at the pin, %llu aims missed and marked, smallest "
             "slack %lld at the deadline, %llu markers with no_job, %llu skipped jobs, %llu followed by the model", kPort,
             static_cast<unsigned long long>(measured), static_cast<long long>(smallest),
             static_cast<unsigned long long>(missed),
             s.min_slack == ~0ULL ? -1LL : static_cast<long long>(s.min_slack),
             static_cast<unsigned long long>(s.no_job_maps),
             static_cast<unsigned long long>(s.skipped_cycles),
             static_cast<unsigned long long>(env.model().skipped_jobs(kPort)));
  if (s.skipped_cycles != env.model().skipped_jobs(kPort)) {
    rep().error("port %d: %llu skipped jobs shown by markers, the model followed %llu", kPort,
                static_cast<unsigned long long>(s.skipped_cycles),
                static_cast<unsigned long long>(env.model().skipped_jobs(kPort)));
  }
  if (s.min_slack > 1) {
    rep().error("port %d: no map counted on time had its last beat in or right before its deadline cycle, so the "
                "test did not reach its case", kPort);
  }
  env.set_map_hook(nullptr);
  final_checks(env, {kPort});
}

// A SNAPSHOT offset at the deadline count puts the first deadline of every cycle in the cycle after
// its boundary, before the job's gather can start, so every job is late at that deadline and
// skipped, and every map is missed with no_job = 1
TB_TEST(test_snapshot_at_deadline_idle, "snapshot_at_deadline_idle", 916) {
  constexpr uint32_t kPeriod = 20000;
  constexpr uint32_t kTolerance = 8;
  constexpr int kPort = 0;
  const uint64_t frames = scaled(6, args);
  env.set_watchdog((frames + 12) * 2 * kPeriod + 8 * kNominalPeriod);
  env.reset();
  MapCounter counter(env);
  env.framer(kPort).set_allow_truncation(true);
  env.framer(kPort).set_allow_skips(true);
  env.gnt(kPort).set_ready_prob(1.0);

  // One port at 10G without allocs, N 1, maps sent whole at a low offset first
  PortSetup setup;
  setup.snapshot_offset = 1000;
  env.setup_port(kPort, setup);
  set_sync(env, kPort, kPeriod, kTolerance);
  env.commit(kPort);
  env.start_sync(kPort, 500, kPeriod);
  env.run(4 * kPeriod);
  rep().info("port %d: %llu maps whole at SNAPSHOT 1000, MIN_MARGIN %u, harness slack %llu", kPort,
             static_cast<unsigned long long>(counter[kPort].whole),
             env.read(port_reg(kPort, kPortMinMargin)) & 0x1FFFF,
             static_cast<unsigned long long>(env.framer(kPort).window_slack()));

  // Move the snapshot to the deadline count
  const uint32_t deadline = kPeriod - kDeadlineLead;
  env.write(port_reg(kPort, kPortSnapshot), deadline);
  env.commit(kPort);
  env.run(2 * kPeriod);
  const MapCount before = counter[kPort];
  const uint64_t skipped_before = env.framer(kPort).stats().skipped_cycles;
  rep().info("port %d: SNAPSHOT %u, the deadline count, from cycle %llu", kPort, deadline,
             static_cast<unsigned long long>(env.cycle()));
  run_cycles(env, frames * kPeriod, "snapshot at the deadline count", {kPort});

  // Every frame missed and marked as one without a job
  const MapCount& after = counter[kPort];
  const uint64_t markers = after.markers - before.markers;
  const uint64_t no_job = after.no_job - before.no_job;
  const uint64_t skipped = env.framer(kPort).stats().skipped_cycles - skipped_before;
  rep().info("port %d: %llu maps whole, %llu markers, %llu with no_job, %llu skipped jobs", kPort,
             static_cast<unsigned long long>(after.whole - before.whole), static_cast<unsigned long long>(markers),
             static_cast<unsigned long long>(no_job), static_cast<unsigned long long>(skipped));
  if (after.whole != before.whole) rep().error("port %d: a map sent whole with its deadline after its snapshot", kPort);
  if (markers + 1 < frames) rep().error("port %d: %llu markers in %llu frames", kPort,
                                        static_cast<unsigned long long>(markers),
                                        static_cast<unsigned long long>(frames));
  if (no_job != markers) {
    rep().error("port %d: %llu of %llu markers with no_job = 1, every job is late at its first deadline", kPort,
                static_cast<unsigned long long>(no_job), static_cast<unsigned long long>(markers));
  }
  final_checks(env, {kPort});
}

namespace {

// One DBA cycle of the late port as the reference timer and the gather probe see it
struct LateCycle {
  uint64_t boundary = 0;
  uint64_t second_snapshot = 0;
  uint64_t gather = 0;
};

// Port 0 at N = 2 or 4 with small tables and frames of a quarter of the period of ports 1 to 3, so that
// each of its boundaries at N = 4, and every second one at N = 2, comes 50 cycles after the common
// boundary of ports 1 to 3, which run full tables under overload. Commits of every SLA entry of ports 1
// to 3 make their jobs long, so that jobs of port 0 start after the first deadline of their cycle and
// run for its later frames, or are skipped at its second snapshot.
void run_late_start(Env& env, const TestArgs& args, uint8_t cycle_code, const char* name) {
  constexpr uint32_t kCommonPeriod = 42500;
  constexpr uint32_t kShortPeriod = kCommonPeriod / 4;
  constexpr uint32_t kTolerance = 8;
  constexpr int kLatePort = 0;
  constexpr int kSmallOnus = 4;
  constexpr double kHeavyLoad = 2.5;
  constexpr uint64_t kRecordGap = 128;
  constexpr uint32_t kLargestReport = 20000;
  constexpr uint64_t kNearDeadline = 3;
  const int frames = cycle_frames_of(cycle_code);
  const uint64_t rounds = scaled(6, args);
  const uint64_t after = scaled(4, args);
  env.set_watchdog((3 * rounds + after + 40) * 2 * kNominalPeriod);
  env.reset();
  MapCounter counter(env);
  std::vector<int> ports;
  std::array<PortPlan, kPorts> plans;
  for (int p = 0; p < kPorts; ++p) {
    PlanShape shape;
    shape.onus = p == kLatePort ? kSmallOnus : 256;
    shape.allocs_per_onu = p == kLatePort ? 2 : 4;
    shape.cycle_code = p == kLatePort ? cycle_code : 0;
    shape.snapshot_offset = 0;
    shape.load = kHeavyLoad;
    shape.fec = p == 3;
    PortPlan& plan = plans[p];
    plan = make_plan(env.rng(), shape);
    plan.sync_tolerance = kTolerance;
    apply_plan(env, p, plan);
    set_sync(env, p, p == kLatePort ? kShortPeriod : kCommonPeriod, kTolerance);
    env.gnt(p).set_ready_prob(1.0);
    ports.push_back(p);
  }
  env.framer(kLatePort).set_allow_truncation(true);
  env.framer(kLatePort).set_allow_skips(true);

  // Record the boundaries, second snapshots and deadlines of port 0 from the reference timer
  std::map<uint16_t, LateCycle> cycles;
  std::map<uint16_t, uint64_t> deadlines;
  uint16_t current = 0;
  bool have_cycle = false;
  env.set_frame_hook([&](const FrameEvent& event) {
    if (event.port != kLatePort) return;
    if (event.snapshot && event.boundary) {
      current = event.map_frame;
      have_cycle = true;
      cycles[current] = LateCycle();
      cycles[current].boundary = event.cycle;
    } else if (event.snapshot && have_cycle && cycles[current].second_snapshot == 0) {
      cycles[current].second_snapshot = event.cycle;
    }
    if (event.deadline) deadlines[event.deadline_frame] = event.cycle;
  });

  // Take each gather start of port 0 from the fall of gather_ready_o of its est unit, and send reports of
  // its allocs at a fixed rate so that its maps carry grants
  std::string reason;
  if (!env.probes().resolve(env.context(), reason)) rep().fatal("probes cannot be read: %s", reason.c_str());
  bool ready = false;
  bool reports = false;
  env.set_step_hook([&](uint64_t cycle) {
    const bool now = env.probes().now("gather_ready", kLatePort) != 0;
    if (ready && !now && have_cycle && cycles[current].gather == 0) cycles[current].gather = cycle;
    ready = now;
    if (!reports || cycle % kRecordGap != 0) return;
    const std::vector<AllocSpec>& allocs = plans[kLatePort].allocs;
    const int index = allocs[env.rng().below(static_cast<uint32_t>(allocs.size()))].index;
    RecordDesc record;
    record.report_valid = true;
    record.tag = (static_cast<uint32_t>(env.model().est(kLatePort, index).gen) << 10) | static_cast<uint32_t>(index);
    record.frame = env.timer(kLatePort).frame() & 0xFF;
    record.occupancy = env.rng().below(kLargestReport);
    env.rpt(kLatePort).push(encode_record(record));
  });

  // Sort every finished cycle of port 0 by its no_job markers, and hold them to its gather start
  std::vector<uint64_t> by_no_job(frames + 1, 0);
  uint64_t after_second = 0;
  uint64_t earliest_late = ~0ULL;
  uint64_t latest_late = 0;
  uint64_t judged = 0;
  uint64_t near = 0;
  env.framer(kLatePort).set_cycle_listener([&](int port, const CycleCheck& check) {
    by_no_job[std::min(check.skipped_maps, frames)] += 1;
    const auto found = cycles.find(check.first_frame);
    if (found == cycles.end() || found->second.boundary == 0) return;
    const LateCycle& cycle = found->second;
    if (check.skipped_maps == frames) return;
    if (check.skipped_maps != 0 && cycle.gather != 0) {
      const uint64_t delay = cycle.gather - cycle.boundary;
      earliest_late = std::min(earliest_late, delay);
      latest_late = std::max(latest_late, delay);
      after_second += cycle.second_snapshot != 0 && cycle.gather > cycle.second_snapshot + kNearDeadline;
      rep().info("port %d cycle of frame %u: gather started %llu cycles after the boundary, %d frames with "
                 "no_job = 1", port, check.first_frame, static_cast<unsigned long long>(delay), check.skipped_maps);
    }

    // A frame whose deadline came before the gather start, or in its cycle, has a no_job marker
    int passed = 0;
    bool close = cycle.gather == 0;
    for (int f = 0; f < frames; ++f) {
      const auto deadline = deadlines.find(static_cast<uint16_t>(check.first_frame + f));
      if (deadline == deadlines.end()) continue;
      passed += deadline->second <= cycle.gather;
      const uint64_t gap = deadline->second > cycle.gather ? deadline->second - cycle.gather
                                                            : cycle.gather - deadline->second;
      close |= gap <= kNearDeadline;
    }
    if (close) {
      ++near;
      return;
    }
    ++judged;
    if (passed != check.skipped_maps) {
      rep().error("port %d cycle of frame %u: gather started %llu cycles after the boundary, after %d of its "
                  "deadlines, but %d of its frames have a marker with no_job = 1", port, check.first_frame,
                  static_cast<unsigned long long>(cycle.gather - cycle.boundary), passed, check.skipped_maps);
    }
  });

  // Start port 0 50 cycles after the others, so that its jobs queue behind theirs
  env.start_sync(kLatePort, 150, kShortPeriod);
  for (int p = 1; p < kPorts; ++p) env.start_sync(p, 100, kCommonPeriod);
  rep().info("port 0: 10G, N %d, SNAPSHOT 0, SYNC period %u, %d ONUs, a report every %llu cycles; ports 1 to 3: N 1, "
             "SYNC period %u, full tables at %.1f times the frame, boundaries together", frames, kShortPeriod,
             kSmallOnus, static_cast<unsigned long long>(kRecordGap), kCommonPeriod, kHeavyLoad);
  run_cycles(env, 2 * kCommonPeriod, "warm-up", ports);
  reports = true;
  run_cycles(env, 2 * kCommonPeriod, "warm-up with reports", ports);

  // Commit every SLA entry of ports 1 to 3 again at their common boundary, so that their long
  // commit copies come with their jobs
  for (uint64_t round = 0; round < rounds; ++round) {
    fast_axil(env);
    for (int p = 1; p < kPorts; ++p) {
      for (const AllocSpec& alloc : plans[p].allocs) env.provision_alloc(p, alloc);
    }
    for (int p = 1; p < kPorts; ++p) env.commit(p);
    normal_axil(env);
    const FramerStats& s = env.framer(kLatePort).stats();
    rep().info("ports 1 to 3: every SLA entry written and committed again, port 0 so far %llu cycles started late "
               "and %llu skipped", static_cast<unsigned long long>(s.late_cycles),
               static_cast<unsigned long long>(s.skipped_cycles));
    run_cycles(env, 2 * kCommonPeriod, "recommits", ports);
  }
  run_cycles(env, after * kCommonPeriod, "after the recommits", ports);
  reports = false;

  // Every frame resolved, every map matched, and the late starts seen
  for (int p = 0; p < kPorts; ++p) check_one_per_frame(env, p, 0, 0);
  env.set_step_hook(nullptr);
  env.set_frame_hook(nullptr);
  for (int p = 0; p < kPorts; ++p) {
    const FramerStats& s = env.framer(p).stats();
    rep().info("port %d: %llu maps whole, %llu markers, %llu with no_job, %llu cycles started late, %llu skipped "
               "jobs, %llu followed by the model, %llu mismatched, P %u", p,
               static_cast<unsigned long long>(counter[p].whole), static_cast<unsigned long long>(counter[p].markers),
               static_cast<unsigned long long>(counter[p].no_job), static_cast<unsigned long long>(s.late_cycles),
               static_cast<unsigned long long>(s.skipped_cycles),
               static_cast<unsigned long long>(env.model().skipped_jobs(p)),
               static_cast<unsigned long long>(s.mismatched_maps), env.timer(p).period());
  }
  std::string spread;
  for (int k = 0; k <= frames; ++k) {
    spread += strf("%s%llu with %d", k ? ", " : "", static_cast<unsigned long long>(by_no_job[k]), k);
  }
  const FramerStats& late = env.framer(kLatePort).stats();
  uint64_t ran_late = 0;
  for (int k = 1; k < frames; ++k) ran_late += by_no_job[k];
  rep().info("%s: port 0 cycles by frames with no_job = 1: %s", name, spread.c_str());
  rep().info("%s: port 0 %llu cycles started late and ran, %llu of them after the second snapshot of the cycle, "
             "their gathers %llu to %llu cycles after the boundary, %llu skipped, %llu gather starts held to the "
             "markers, %llu within %llu cycles of a deadline", name,
             static_cast<unsigned long long>(ran_late), static_cast<unsigned long long>(after_second),
             static_cast<unsigned long long>(ran_late ? earliest_late : 0), static_cast<unsigned long long>(latest_late),
             static_cast<unsigned long long>(by_no_job[frames]), static_cast<unsigned long long>(judged),
             static_cast<unsigned long long>(near), static_cast<unsigned long long>(kNearDeadline));
  if (ran_late != late.late_cycles || by_no_job[frames] != late.skipped_cycles) {
    rep().error("port 0: the cycle listener counted %llu late and %llu skipped cycles, the framer %llu and %llu",
                static_cast<unsigned long long>(ran_late), static_cast<unsigned long long>(by_no_job[frames]),
                static_cast<unsigned long long>(late.late_cycles), static_cast<unsigned long long>(late.skipped_cycles));
  }
  if (late.skipped_cycles != env.model().skipped_jobs(kLatePort)) {
    rep().error("port 0: %llu skipped jobs shown by markers, the model followed %llu",
                static_cast<unsigned long long>(late.skipped_cycles),
                static_cast<unsigned long long>(env.model().skipped_jobs(kLatePort)));
  }
  if (ran_late == 0) rep().error("no cycle of port 0 started late and ran, so the test did not reach its case");
  if (after_second != 0) {
    rep().error("port 0: %llu jobs started their gather after the second snapshot of their cycle, where they are late",
                static_cast<unsigned long long>(after_second));
  }
  env.framer(kLatePort).set_cycle_listener(nullptr);
  final_checks(env, ports);
}

}  // namespace

TB_TEST(test_late_start_n4, "late_start_n4", 917) { run_late_start(env, args, 2, "late_start_n4"); }

TB_TEST(test_late_start_n2, "late_start_n2", 918) { run_late_start(env, args, 1, "late_start_n2"); }

}  // namespace tb
