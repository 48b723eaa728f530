// Re-locks on early and late edges

#include <algorithm>
#include <array>
#include <map>
#include <vector>

#include "tb_plan.h"
#include "tb_report.h"
#include "tb_test.h"

namespace tb {

namespace {

constexpr uint32_t kRelockPeriod = 20000;

void set_sync(Env& env, int port, uint32_t period, uint32_t tolerance) {
  env.write(port_reg(port, kPortSync), period | (tolerance << 24));
}

// Toggles at frame_sync_i, frame starts and map ends of every port, taken from the sync drivers, the
// reference timer and the map stream
class LeadTracker {
 public:
  struct Start {
    uint64_t cycle = 0;
    bool relock = false;
    bool held = false;
  };
  struct End {
    uint64_t cycle = 0;
    bool whole = false;
  };

  explicit LeadTracker(Env& env) : env_(env) {
    env.set_step_hook([this](uint64_t cycle) {
      for (int p = 0; p < kPorts; ++p) {
        const uint64_t toggles = env_.sync(p).toggles();
        if (toggles == toggles_seen_[p]) continue;
        toggles_seen_[p] = toggles;
        toggles_[p].push_back(cycle - 1);
      }
    });
    env.set_frame_hook([this](const FrameEvent& event) {
      if (!event.frame_start) return;
      Start& start = starts_[event.port][event.frame];
      start.cycle = event.cycle;
      start.relock = event.relock;
      start.held = event.held;
    });
    env.set_map_hook([this](int port, const std::vector<uint64_t>& beats) {
      const uint64_t tail = beats.back();
      if (bits(tail, 63, 60) != kDescTrunc) {
        ends_[port][static_cast<uint16_t>(bits(beats[0], 55, 40))] = {env_.cycle(), true};
        ++whole_[port];
        return;
      }
      ++markers_[port];
      const uint16_t newest = static_cast<uint16_t>(bits(tail, 55, 40));
      const uint32_t missed = static_cast<uint32_t>(bits(tail, 15, 0));
      for (uint32_t i = 0; i < missed; ++i) ends_[port][static_cast<uint16_t>(newest - i)] = {env_.cycle(), false};
    });
  }
  ~LeadTracker() {
    env_.set_step_hook(nullptr);
    env_.set_frame_hook(nullptr);
    env_.set_map_hook(nullptr);
  }

  uint64_t whole(int port) const { return whole_[port]; }
  uint64_t markers(int port) const { return markers_[port]; }
  const std::vector<uint64_t>& toggles(int port) const { return toggles_[port]; }

  // Hold every frame that starts in [from, to) to its map or marker. A frame started at the edge of a
  // toggle that came one period, within the tolerance, after the toggle before it must have its map
  // whole, with its last beat at least kReleaseMargin cycles before that toggle. Returns the frames
  // whose toggle came off that period.
  uint64_t check(int port, uint64_t from, uint64_t to, uint32_t period, uint32_t tolerance) {
    uint64_t checked = 0;
    uint64_t off_period = 0;
    uint64_t smallest = ~0ULL;
    const std::vector<uint64_t>& toggles = toggles_[port];
    for (const auto& [frame, start] : starts_[port]) {
      if (start.cycle < from || start.cycle >= to) continue;
      const auto end = ends_[port].find(frame);
      if (end == ends_[port].end()) {
        rep().error("port %d: frame %u, started in cycle %llu, got neither its map nor a marker", port, frame,
                    static_cast<unsigned long long>(start.cycle));
        continue;
      }

      // Find the toggle whose edge started the frame, and the toggle before it
      const auto next = std::upper_bound(toggles.begin(), toggles.end(), start.cycle - kSyncEdgeDelay);
      const bool own = next == toggles.begin() || *(next - 1) + kSyncEdgeDelay != start.cycle;
      const bool first = next == toggles.begin() || next - 1 == toggles.begin();
      const uint64_t toggle = own ? 0 : *(next - 1);
      const uint64_t spacing = own || first ? 0 : toggle - *(next - 2);
      const bool on_period = !own && !first && spacing + tolerance >= period && spacing <= period + tolerance;
      if (!on_period) {
        ++off_period;
        rep().info("port %d: frame %u from cycle %llu%s%s, toggle %s, map %s", port, frame,
                   static_cast<unsigned long long>(start.cycle), start.relock ? " on a re-lock edge" : "",
                   start.held ? " held for its snapshot" : "",
                   own ? "none at its start" : strf("%llu after the one before", static_cast<unsigned long long>(spacing)).c_str(),
                   end->second.whole ? "sent whole" : "covered by a marker");
        continue;
      }
      ++checked;
      if (!end->second.whole) {
        rep().error("port %d: map of frame %u, whose toggle came %llu cycles after the one before, was missed", port,
                    frame, static_cast<unsigned long long>(spacing));
        continue;
      }
      const int64_t lead = static_cast<int64_t>(toggle) - static_cast<int64_t>(end->second.cycle);
      smallest = std::min<uint64_t>(smallest, lead < 0 ? 0 : static_cast<uint64_t>(lead));
      if (lead < static_cast<int64_t>(kReleaseMargin)) {
        rep().error("port %d: map of frame %u has its last beat %lld cycles before the toggle in cycle %llu that "
                    "starts its frame, below %u", port, frame, static_cast<long long>(lead),
                    static_cast<unsigned long long>(toggle), kReleaseMargin);
      }
    }
    rep().info("port %d: %llu frames on the period checked, smallest lead %lld at the pin, %llu frames off it", port,
               static_cast<unsigned long long>(checked), smallest == ~0ULL ? -1LL : static_cast<long long>(smallest),
               static_cast<unsigned long long>(off_period));
    if (checked == 0) rep().error("port %d: no frame on the period to check", port);
    return off_period;
  }

 private:
  Env& env_;
  std::array<uint64_t, kPorts> toggles_seen_{};
  std::array<std::vector<uint64_t>, kPorts> toggles_;
  std::array<std::map<uint16_t, Start>, kPorts> starts_;
  std::array<std::map<uint16_t, End>, kPorts> ends_;
  std::array<uint64_t, kPorts> whole_{};
  std::array<uint64_t, kPorts> markers_{};
};

// Allow the marker of a map that a re-lock edge cuts off. When that edge comes right after the
// boundary, the job has not started and the marker has no_job = 1, which the harness takes as a skip.
void allow_relock_markers(Env& env, int port) {
  env.framer(port).set_allow_truncation(true);
  env.framer(port).set_allow_skips(true);
}

// Wait until every map that the model expects of a port is resolved
void wait_resolved(Env& env, int port) {
  Framer& framer = env.framer(port);
  env.wait_until([&] { return framer.expected_pending() == 0 && !framer.in_map(); }, 4 * kRelockPeriod,
                 "every expected map resolved");
}

// Wait for a frame start of a port on an edge in time, and return the cycle of its own-timed successor
uint64_t next_own_start(Env& env, int port) {
  const FrameTimer& timer = env.timer(port);
  for (;;) {
    const uint64_t frames = timer.frames();
    const uint64_t relocks = timer.relocks();
    const uint64_t held = timer.held_starts();
    env.wait_until([&] { return timer.frames() != frames; }, 3 * kRelockPeriod, "a frame start");
    if (timer.count() == 0 && timer.count_from_edge() && timer.relocks() == relocks && timer.held_starts() == held) {
      return timer.frame_start_cycle() + timer.period();
    }
  }
}

// Post a write whose response is first valid in cycle target, the AXI4-Lite agent having no delays
void aimed_write(Env& env, uint64_t target, uint64_t latency, uint16_t addr, uint32_t data) {
  env.wait_until([&] { return env.cycle() + latency >= target; }, 2 * kRelockPeriod, "the aimed cycle");
  AxilOpPtr op = env.axil().post_write(addr, data);
  env.wait_until([&] { return op->done; }, kRelockPeriod, "the aimed write");
  if (op->resp_cycle != target) {
    rep().error("write 0x%04x aimed at cycle %llu got its response in cycle %llu", addr,
                static_cast<unsigned long long>(target), static_cast<unsigned long long>(op->resp_cycle));
  }
}

// Cycles from posting a write to its response, with the agent's delays off
uint64_t write_latency(Env& env, uint16_t addr, uint32_t data) {
  const uint64_t posted = env.cycle();
  AxilOpPtr op = env.axil().post_write(addr, data);
  env.wait_until([&] { return op->done; }, kRelockPeriod, "a timed write");
  return op->resp_cycle - posted;
}

// One port at 10G, N 1, SNAPSHOT 9,980, SYNC period 20,000 and T 8, with one toggle early cycles
// after the one before and the source on its period again after it
void run_early_lead(Env& env, const TestArgs& args, uint32_t early) {
  constexpr uint32_t kTolerance = 8;
  constexpr uint16_t kOffset = 9980;
  constexpr int kPort = 0;
  const uint64_t before = scaled(4, args) + 2;
  const uint64_t after = scaled(5, args) + 1;
  env.set_watchdog((before + after + 12) * 2 * kRelockPeriod + 8 * kNominalPeriod);
  env.reset();
  allow_relock_markers(env, kPort);
  env.gnt(kPort).set_ready_prob(1.0);
  PlanShape shape;
  shape.onus = 3;
  shape.allocs_per_onu = 2;
  shape.snapshot_offset = kOffset;
  shape.load = 1.0;
  shape.idle_share = 0;
  PortPlan plan = make_plan(env.rng(), shape);
  plan.sync_tolerance = kTolerance;
  apply_plan(env, kPort, plan);
  set_sync(env, kPort, kRelockPeriod, kTolerance);
  LeadTracker tracker(env);
  env.start_sync(kPort, 500, kRelockPeriod);
  rep().info("port %d: 10G, N 1, SNAPSHOT %u, SYNC period %u and T %u, %zu dynamic allocs, framer always ready",
             kPort, kOffset, kRelockPeriod, kTolerance, plan.allocs.size());
  env.run(before * kRelockPeriod);
  const uint64_t map_end = env.framer(kPort).stats().last_map_end;
  rep().info("port %d: %llu maps whole, %llu markers, the last map ends %llu cycles after its snapshot", kPort,
             static_cast<unsigned long long>(tracker.whole(kPort)),
             static_cast<unsigned long long>(tracker.markers(kPort)), static_cast<unsigned long long>(map_end));
  if (tracker.whole(kPort) == 0 || map_end + kOffset >= kRelockPeriod - kDeadlineLead) {
    rep().fatal("port %d: maps do not end before the deadline count on the period, nothing to measure", kPort);
  }
  const uint64_t from = env.cycle();

  // Take one toggle early cycles after the one before
  const uint64_t drive = env.sync(kPort).next_drive();
  env.wait_until([&] { return env.cycle() > drive; }, 2 * kRelockPeriod, "the next toggle");
  env.sync(kPort).jump(static_cast<double>(early) - kRelockPeriod);
  rep().info("port %d: toggle in cycle %llu, the next one early in cycle %llu, %u cycles after it", kPort,
             static_cast<unsigned long long>(drive), static_cast<unsigned long long>(env.sync(kPort).next_drive()),
             early);
  env.run(after * kRelockPeriod);
  wait_resolved(env, kPort);

  // Maps of the frames on the period ahead of their toggles, one re-lock and no missing edge
  const uint64_t off_period = tracker.check(kPort, from, env.cycle(), kRelockPeriod, kTolerance);
  if (off_period != 1) {
    rep().error("port %d: %llu frames started off the period, the early toggle makes one", kPort,
                static_cast<unsigned long long>(off_period));
  }
  const uint32_t relocks = env.read(port_reg(kPort, kPortCntRelock));
  const uint32_t missing = env.read(port_reg(kPort, kPortCntSyncMiss));
  rep().info("port %d: CNT_RELOCK %u, CNT_SYNC_MISS %u, %llu maps whole, %llu markers, %llu held frame starts",
             kPort, relocks, missing, static_cast<unsigned long long>(tracker.whole(kPort)),
             static_cast<unsigned long long>(tracker.markers(kPort)),
             static_cast<unsigned long long>(env.timer(kPort).held_starts()));
  if (relocks != 1 || missing != 0) {
    rep().error("port %d: CNT_RELOCK %u and CNT_SYNC_MISS %u, the early toggle makes 1 and 0", kPort, relocks,
                missing);
  }
  if (env.sync_relocks(kPort) != 1 || env.sync_missing(kPort) != 0) {
    rep().error("port %d: the reference timer counted %llu re-locks and %llu missing edges", kPort,
                static_cast<unsigned long long>(env.sync_relocks(kPort)),
                static_cast<unsigned long long>(env.sync_missing(kPort)));
  }
  final_checks(env, {kPort});
}

// Place the next toggle of a port so that its edge comes exactly T + 1 cycles after the own-timed
// start that it misses, then check STATUS [1:0] and both counters
void run_t_plus_1(Env& env, int port, uint32_t tolerance) {
  const uint32_t status_before = env.read(port_reg(port, kPortStatus)) & 3;
  const uint64_t own_start = next_own_start(env, port);
  const uint64_t edge = own_start + tolerance + 1;
  env.sync(port).jump(static_cast<double>(edge - kSyncEdgeDelay) - static_cast<double>(env.sync(port).next_drive()));
  rep().info("port %d: T %u, own-timed start expected in cycle %llu, toggle in cycle %llu, edge in cycle %llu", port,
             tolerance, static_cast<unsigned long long>(own_start),
             static_cast<unsigned long long>(env.sync(port).next_drive()),
             static_cast<unsigned long long>(env.sync(port).next_edge()));
  if (env.sync(port).next_edge() != edge) rep().fatal("port %d: the toggle could not be placed", port);

  // Follow the reference timer through the own-timed start and the edge
  uint64_t own_seen = 0;
  uint64_t missing_seen = 0;
  uint64_t relock_seen = 0;
  uint64_t next_start = 0;
  env.set_frame_hook([&](const FrameEvent& event) {
    if (event.port != port) return;
    if (event.frame_start && own_seen != 0 && next_start == 0) next_start = event.cycle;
    if (event.frame_start && !event.on_edge && !event.held && own_seen == 0) own_seen = event.cycle;
    if (event.missing) missing_seen = event.cycle;
    if (event.relock) relock_seen = event.cycle;
  });
  env.wait_until([&] { return env.cycle() > edge + 2; }, 2 * kRelockPeriod, "the edge after the own-timed start");
  env.set_frame_hook(nullptr);
  rep().info("port %d: reference own-timed start in cycle %llu, missing edge in cycle %llu, re-lock in cycle %llu, "
             "next frame start in cycle %llu", port, static_cast<unsigned long long>(own_seen),
             static_cast<unsigned long long>(missing_seen), static_cast<unsigned long long>(relock_seen),
             static_cast<unsigned long long>(next_start));
  if (own_seen != own_start || missing_seen != edge || relock_seen != edge) {
    rep().error("port %d: the reference timer did not reach the case of an edge T + 1 after an own-timed start", port);
  }

  // Both bits and both counters from the one edge
  const uint32_t status = env.read(port_reg(port, kPortStatus));
  const uint32_t missing = env.read(port_reg(port, kPortCntSyncMiss));
  const uint32_t relocks = env.read(port_reg(port, kPortCntRelock));
  rep().info("port %d: STATUS [1:0] %u before and %u after, CNT_SYNC_MISS %u, CNT_RELOCK %u", port, status_before,
             status & 3, missing, relocks);
  if (status_before != 0) rep().error("port %d: STATUS [1:0] %u before the own-timed start", port, status_before);
  if (((status >> kStSyncMissing) & 1) != 1 || ((status >> kStSyncRelock) & 1) != 1) {
    rep().error("port %d: STATUS sync_missing %u and sync_relock %u after an edge T + 1 after an own-timed start, "
                "both must be 1", port, (status >> kStSyncMissing) & 1, (status >> kStSyncRelock) & 1);
  }
  if (missing != 1 || relocks != 1) {
    rep().error("port %d: CNT_SYNC_MISS %u and CNT_RELOCK %u after an edge T + 1 after an own-timed start, both "
                "must be 1", port, missing, relocks);
  }
}

}  // namespace

// A toggle 7,448 cycles after the one before, ahead of the snapshot offset of 9,980, then the source on its
// period again
TB_TEST(test_relock_early_lead, "relock_early_lead", 921) {
  run_early_lead(env, args, 7448);
}

// A toggle 10,500 cycles after the one before, between the snapshot offset and the deadline count
TB_TEST(test_relock_after_snapshot, "relock_after_snapshot", 922) {
  run_early_lead(env, args, 10500);
}

// Late edges T + 2 to T + 5 cycles after an own-timed start of port 0, each after a TBL_CMD write of an
// SLA entry and a COMMIT whose response comes just before that start, so that the commit applies at the
// boundary of the own-timed frame and the late edge re-locks right after it
TB_TEST(test_relock_late_commit, "relock_late_commit", 923) {
  constexpr uint32_t kTolerance = 8;
  constexpr int kPort = 0;
  constexpr uint32_t kFirstLate = kTolerance + 2;
  constexpr uint32_t kLastLate = kTolerance + 5;
  const uint64_t between = scaled(3, args) + 1;
  const uint64_t after = scaled(4, args) + 1;
  env.set_watchdog(((kLastLate - kFirstLate + 1) * (between + 4) + after + 20) * 2 * kRelockPeriod +
                   8 * kNominalPeriod);
  env.reset();
  allow_relock_markers(env, kPort);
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
    set_sync(env, p, kRelockPeriod, kTolerance);
    env.gnt(p).set_ready_prob(1.0);
  }
  LeadTracker tracker(env);
  for (int p = 0; p < 2; ++p) env.start_sync(p, 300 + 7001 * p, kRelockPeriod);
  rep().info("ports 0 and 1: 10G, N 1, SNAPSHOT 0, SYNC period %u and T %u, %zu and %zu dynamic allocs", kRelockPeriod,
             kTolerance, plans[0].allocs.size(), plans[1].allocs.size());
  env.run(6 * kRelockPeriod);
  const uint64_t from = env.cycle();
  std::array<uint64_t, 2> whole_before{};

  for (uint32_t late = kFirstLate; late <= kLastLate; ++late) {
    // Take a frame start on an edge, then delay the next toggle and every later one
    const uint64_t own_start = next_own_start(env, kPort);
    env.sync(kPort).jump(late);
    rep().info("port %d: next toggle %u cycles late, own-timed start expected in cycle %llu, late edge in cycle %llu",
               kPort, late, static_cast<unsigned long long>(own_start),
               static_cast<unsigned long long>(env.sync(kPort).next_edge()));

    // Change one SLA entry, then aim the commit's response just before the own-timed start
    fast_axil(env);
    AllocSpec changed = plans[kPort].allocs[late % plans[kPort].allocs.size()];
    changed.assured = changed.assured / 2;
    changed.maximum = changed.maximum + 100 * late;
    env.provision_alloc(kPort, changed);
    plans[kPort].allocs[late % plans[kPort].allocs.size()] = changed;
    const uint64_t latency = write_latency(env, port_reg(kPort, kPortSnapshot), 0);
    const uint64_t target = own_start - (late - kFirstLate + 1);
    aimed_write(env, target, latency, port_reg(kPort, kPortCommit), 1);
    normal_axil(env);
    rep().info("port %d: COMMIT response in cycle %llu, %llu cycles before the own-timed start", kPort,
               static_cast<unsigned long long>(target), static_cast<unsigned long long>(own_start - target));

    // Follow the own-timed start, the re-lock and the snapshot that the spacing holds
    env.wait_until([&] { return env.cycle() > own_start + late + kSnapshotSpacing; }, 2 * kRelockPeriod,
                   "the snapshot after the late edge");
    rep().info("port %d: %llu re-locks, %llu missing edges, last snapshot in cycle %llu, %llu cycles after the "
               "own-timed start", kPort, static_cast<unsigned long long>(env.sync_relocks(kPort)),
               static_cast<unsigned long long>(env.sync_missing(kPort)),
               static_cast<unsigned long long>(env.timer(kPort).last_snapshot()),
               static_cast<unsigned long long>(env.timer(kPort).last_snapshot() - own_start));
    for (int p = 0; p < 2; ++p) whole_before[p] = tracker.whole(p);
    env.run(between * kRelockPeriod);
    for (int p = 0; p < 2; ++p) {
      rep().info("port %d: %llu maps whole, %llu markers so far", p, static_cast<unsigned long long>(tracker.whole(p)),
                 static_cast<unsigned long long>(tracker.markers(p)));
      if (tracker.whole(p) == whole_before[p]) rep().error("port %d: no map sent whole after the late edge", p);
    }
  }
  env.run(after * kRelockPeriod);
  for (int p = 0; p < 2; ++p) wait_resolved(env, p);

  // Every frame resolved, the frames on the period with their maps ahead of their toggles
  const uint64_t rounds = kLastLate - kFirstLate + 1;
  const uint64_t off_period = tracker.check(kPort, from, env.cycle(), kRelockPeriod, kTolerance);
  if (off_period != 2 * rounds) {
    rep().error("port %d: %llu frames started off the period, the late toggles make %llu (own-timed and re-locked)",
                kPort, static_cast<unsigned long long>(off_period), static_cast<unsigned long long>(2 * rounds));
  }
  if (tracker.check(1, from, env.cycle(), kRelockPeriod, kTolerance) != 0) {
    rep().error("port 1: frames started off the period of its source");
  }
  if (env.sync_relocks(kPort) != rounds || env.sync_missing(kPort) != rounds) {
    rep().error("port %d: the reference timer counted %llu re-locks and %llu missing edges, the late toggles make %llu "
                "of each", kPort, static_cast<unsigned long long>(env.sync_relocks(kPort)),
                static_cast<unsigned long long>(env.sync_missing(kPort)), static_cast<unsigned long long>(rounds));
  }
  for (int p = 0; p < 2; ++p) {
    rep().info("port %d: %llu maps whole, %llu markers, %llu mismatched, %llu commits applied", p,
               static_cast<unsigned long long>(tracker.whole(p)), static_cast<unsigned long long>(tracker.markers(p)),
               static_cast<unsigned long long>(env.framer(p).stats().mismatched_maps),
               static_cast<unsigned long long>(env.model().counters(p).commits));
  }
  final_checks(env, {0, 1});
}

// An edge exactly T + 1 cycles after an own-timed start is a missing edge and a re-lock at once, at
// T = 2 on port 0 and T = 5 on port 1
TB_TEST(test_sync_missing_t_plus_1, "sync_missing_t_plus_1", 924) {
  (void)args;
  constexpr std::array<uint32_t, 2> kTolerances = {2, 5};
  env.set_watchdog(24 * kRelockPeriod + 8 * kNominalPeriod);
  env.reset();
  for (int p = 0; p < 2; ++p) {
    allow_relock_markers(env, p);
    PortSetup setup;
    setup.snapshot_offset = 1000;
    env.setup_port(p, setup);
    set_sync(env, p, kRelockPeriod, kTolerances[p]);
    env.commit(p);
    env.start_sync(p, 500 + 7001 * p, kRelockPeriod);
  }
  rep().info("ports 0 and 1: 10G without allocs, N 1, SNAPSHOT 1000, SYNC period %u, T %u and %u", kRelockPeriod,
             kTolerances[0], kTolerances[1]);
  env.run(3 * kRelockPeriod);
  for (int p = 0; p < 2; ++p) run_t_plus_1(env, p, kTolerances[p]);
  env.run(2 * kRelockPeriod);
  final_checks(env, {0, 1});
}

}  // namespace tb
