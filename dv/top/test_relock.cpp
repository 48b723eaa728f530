// Re-locks on early and late edges

#include <algorithm>
#include <array>
#include <map>
#include <memory>
#include <string>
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
    bool no_job = false;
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
        ends_[port][static_cast<uint16_t>(bits(beats[0], 55, 40))] = {env_.cycle(), true, false};
        ++whole_[port];
        return;
      }
      ++markers_[port];
      const uint16_t newest = static_cast<uint16_t>(bits(tail, 55, 40));
      const uint32_t missed = static_cast<uint32_t>(bits(tail, 15, 0));
      const bool no_job = bits(tail, 16, 16) != 0;
      for (uint32_t i = 0; i < missed; ++i) {
        ends_[port][static_cast<uint16_t>(newest - i)] = {env_.cycle(), false, no_job};
      }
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

  // How the map of a frame ended, nullptr while it has neither its map nor a marker
  const End* end(int port, uint16_t frame) const {
    const auto found = ends_[port].find(frame);
    return found == ends_[port].end() ? nullptr : &found->second;
  }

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
// boundary, the job has not started and the marker has no_job = 1. At N = 1 the job is then skipped,
// and at N = 2 or 4 it runs for the later frames of its cycle.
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

// Where a re-lock edge of a round falls against the boundary snapshot of its cycle
enum class RelockAt {
  kAfterEdgeStart,  // an edge delay cycles after a boundary frame started on its edge
  kAfterOwnStart,   // an edge T + 1 cycles after a boundary frame started on the port's own timing
  kBeforeSnapshot,  // an edge delay cycles into the boundary frame, before its snapshot offset
};

struct RelockRound {
  RelockAt at = RelockAt::kAfterEdgeStart;
  uint32_t delay = 0;
  uint32_t tolerance = 8;
};

// Re-locks at the boundaries of one port of N = 2 or 4, each round at the next boundary that it can
// reach. The rounds of the ports of a test run side by side, polled in every cycle.
class CycleRelocker {
 public:
  CycleRelocker(Env& env, int port, int frames, std::vector<RelockRound> rounds)
      : env_(env), port_(port), frames_(frames), rounds_(std::move(rounds)) {}

  bool done() const { return next_ >= rounds_.size(); }
  uint64_t rounds() const { return rounds_.size(); }
  uint64_t own_rounds() const {
    return static_cast<uint64_t>(std::count_if(rounds_.begin(), rounds_.end(), [](const RelockRound& round) {
      return round.at == RelockAt::kAfterOwnStart;
    }));
  }
  const std::vector<uint16_t>& relock_frames() const { return relock_frames_; }
  const RelockRound& round(size_t index) const { return rounds_[index]; }
  uint32_t smallest_tolerance() const {
    uint32_t smallest = 15;
    for (const RelockRound& round : rounds_) smallest = std::min(smallest, round.tolerance);
    return smallest;
  }

  void start() {
    seen_boundary_ = env_.timer(port_).last_boundary();
    tolerance_ = rounds_.front().tolerance;
    state_ = State::kBoundary;
  }

  void poll() {
    if (done()) return;
    const FrameTimer& timer = env_.timer(port_);
    SyncDriver& sync = env_.sync(port_);
    const RelockRound& round = rounds_[next_];
    switch (state_) {
      case State::kBoundary:
        // Count the toggles from the boundary frame once a SYNC write of the round has its response
        if (tolerance_op_ && !tolerance_op_->done) return;
        if (timer.last_boundary() == seen_boundary_) return;
        seen_boundary_ = timer.last_boundary();
        boundary_toggles_ = sync.toggles();
        state_ = State::kToggle;
        return;

      case State::kToggle: {
        // Move the toggles after the one that starts the next boundary frame, or the one before it
        const uint64_t after = boundary_toggles_ + static_cast<uint64_t>(frames_) -
                               (round.at == RelockAt::kAfterOwnStart ? 1 : 0);
        if (sync.toggles() != after) return;
        relocks_before_ = timer.relocks();
        missing_before_ = timer.missing();
        if (round.at == RelockAt::kAfterOwnStart) {
          own_start_ = sync.next_edge();
          sync.jump(round.tolerance + 1);
        } else {
          sync.jump(static_cast<double>(round.delay) - static_cast<double>(timer.period()));
        }
        edge_ = sync.next_edge();
        rep().info("port %d round %zu: N %d, T %u, boundary frame %s, re-lock edge in cycle %llu, %s", port_,
                   next_ + 1, frames_, round.tolerance,
                   round.at == RelockAt::kAfterOwnStart ? "on the port's own timing" : "on its edge",
                   static_cast<unsigned long long>(edge_), describe(round).c_str());
        state_ = State::kEdge;
        return;
      }

      case State::kEdge:
        if (env_.cycle() <= edge_ + 2) return;
        check_round(round);
        seen_boundary_ = timer.last_boundary();
        ++next_;
        if (!done()) set_tolerance();
        state_ = State::kBoundary;
        return;
    }
  }

 private:
  enum class State { kIdle, kBoundary, kToggle, kEdge };

  static std::string describe(const RelockRound& round) {
    switch (round.at) {
      case RelockAt::kAfterEdgeStart:
        return strf("%u cycles after the boundary snapshot", round.delay);
      case RelockAt::kAfterOwnStart:
        return strf("T + 1 = %u cycles after the own-timed start and its boundary snapshot", round.tolerance + 1);
      case RelockAt::kBeforeSnapshot:
        return strf("%u cycles into the boundary frame, ahead of its snapshot", round.delay);
    }
    return "";
  }

  // Write the tolerance of the next round when it changes
  void set_tolerance() {
    const uint32_t tolerance = rounds_[next_].tolerance;
    tolerance_op_.reset();
    if (tolerance == tolerance_) return;
    tolerance_ = tolerance;
    tolerance_op_ = env_.axil().post_write(port_reg(port_, kPortSync), kRelockPeriod | (tolerance << 24));
  }

  // The reference timer must have placed the boundary, the re-lock and the frame start as the round aims
  void check_round(const RelockRound& round) {
    const FrameTimer& timer = env_.timer(port_);
    uint64_t boundary = edge_ - round.delay;
    uint64_t start = edge_;
    if (round.at == RelockAt::kAfterOwnStart) boundary = own_start_;
    if (round.at == RelockAt::kBeforeSnapshot) {
      boundary = edge_;
      start = edge_ + 1;
    }
    const uint64_t missing = round.at == RelockAt::kAfterOwnStart ? 1 : 0;
    relock_frames_.push_back(timer.frame());
    rep().info("port %d round %zu: boundary snapshot in cycle %llu, re-lock edge %lld cycles after it, frame start "
               "in cycle %llu%s", port_, next_ + 1, static_cast<unsigned long long>(timer.last_boundary()),
               static_cast<long long>(edge_) - static_cast<long long>(timer.last_boundary()),
               static_cast<unsigned long long>(timer.frame_start_cycle()),
               timer.missing() != missing_before_ ? ", edge missing as well" : "");
    if (timer.last_boundary() != boundary || timer.frame_start_cycle() != start ||
        timer.relocks() != relocks_before_ + 1 || timer.missing() != missing_before_ + missing) {
      rep().error("port %d round %zu: the reference timer did not reach the case, boundary expected in cycle %llu and "
                  "frame start in cycle %llu with one re-lock and %llu missing edges", port_, next_ + 1,
                  static_cast<unsigned long long>(boundary), static_cast<unsigned long long>(start),
                  static_cast<unsigned long long>(missing));
    }
  }

  Env& env_;
  int port_;
  int frames_;
  std::vector<RelockRound> rounds_;
  size_t next_ = 0;
  State state_ = State::kIdle;
  uint64_t seen_boundary_ = 0;
  uint64_t boundary_toggles_ = 0;
  uint64_t relocks_before_ = 0;
  uint64_t missing_before_ = 0;
  uint64_t own_start_ = 0;
  uint64_t edge_ = 0;
  uint32_t tolerance_ = 0;
  AxilOpPtr tolerance_op_;
  std::vector<uint16_t> relock_frames_;
};

struct RelockPort {
  int port = 0;
  int frames = 4;
  uint16_t snapshot_offset = 0;
  std::vector<RelockRound> rounds;
};

// Ports at 10G with a few dynamic allocs under light traffic, SYNC period 20,000 and a framer that takes
// every beat at once. Each port takes its rounds of re-lock edges near its boundaries. Only the map of the
// frame that a re-lock edge starts may be missed: every frame whose toggle comes one period after the one
// before must have its map whole, ahead of that toggle, and no job may be skipped.
void run_cycle_relocks(Env& env, const TestArgs& args, const std::vector<RelockPort>& ports) {
  uint64_t frames = 0;
  for (const RelockPort& setup : ports) frames = std::max<uint64_t>(frames, setup.rounds.size() * 2 * setup.frames);
  const uint64_t before = scaled(4, args) + 2;
  const uint64_t after = scaled(3, args) + 5;
  env.set_watchdog((before + frames + after + 12) * 2 * kRelockPeriod + 8 * kNominalPeriod);
  env.reset();

  std::vector<int> port_list;
  std::vector<std::unique_ptr<CycleRelocker>> relockers;
  for (const RelockPort& setup : ports) {
    const int port = setup.port;
    const uint32_t tolerance = setup.rounds.front().tolerance;
    port_list.push_back(port);
    allow_relock_markers(env, port);
    env.gnt(port).set_ready_prob(1.0);
    PlanShape shape;
    shape.onus = 3;
    shape.allocs_per_onu = 2;
    shape.cycle_code = setup.frames == 4 ? 2 : 1;
    shape.snapshot_offset = setup.snapshot_offset;
    shape.load = 0.3;
    shape.idle_share = 0;
    PortPlan plan = make_plan(env.rng(), shape);
    plan.sync_tolerance = tolerance;
    apply_plan(env, port, plan);
    set_sync(env, port, kRelockPeriod, tolerance);
    relockers.push_back(std::make_unique<CycleRelocker>(env, port, setup.frames, setup.rounds));
    rep().info("port %d: 10G, N %d, SNAPSHOT %u, SYNC period %u and T %u, %zu dynamic allocs, %zu rounds", port,
               setup.frames, setup.snapshot_offset, kRelockPeriod, tolerance, plan.allocs.size(),
               setup.rounds.size());
  }
  LeadTracker tracker(env);
  for (size_t i = 0; i < ports.size(); ++i) env.start_sync(ports[i].port, 500 + 7001 * i, kRelockPeriod);
  env.run(before * kRelockPeriod);
  for (int port : port_list) {
    rep().info("port %d: %llu maps whole and %llu markers before the rounds", port,
               static_cast<unsigned long long>(tracker.whole(port)),
               static_cast<unsigned long long>(tracker.markers(port)));
    if (tracker.whole(port) == 0) rep().fatal("port %d: no map sent whole before the rounds", port);
  }
  const uint64_t from = env.cycle();
  std::vector<FramerStats> stats_before;
  for (int port : port_list) stats_before.push_back(env.framer(port).stats());

  // Take every round, polling each port in every cycle
  for (auto& relocker : relockers) relocker->start();
  const uint64_t limit = env.cycle() + (frames + 2 * 4) * 2 * kRelockPeriod;
  for (;;) {
    bool all_done = true;
    for (auto& relocker : relockers) {
      relocker->poll();
      all_done = all_done && relocker->done();
    }
    if (all_done) break;
    if (env.cycle() >= limit) rep().fatal("the rounds of re-lock edges did not end by cycle %llu",
                                          static_cast<unsigned long long>(limit));
    env.step();
  }
  env.run(after * kRelockPeriod);
  for (int port : port_list) wait_resolved(env, port);

  // Maps whole on the period, at most the map of each re-lock frame missed, no job skipped
  for (size_t i = 0; i < ports.size(); ++i) {
    const int port = ports[i].port;
    const CycleRelocker& relocker = *relockers[i];
    const uint64_t rounds = relocker.rounds();
    const uint64_t expected_off = rounds + relocker.own_rounds();
    const uint64_t off_period = tracker.check(port, from, env.cycle(), kRelockPeriod, relocker.smallest_tolerance());
    if (off_period != expected_off) {
      rep().error("port %d: %llu frames started off the period, the rounds make %llu", port,
                  static_cast<unsigned long long>(off_period), static_cast<unsigned long long>(expected_off));
    }
    const FramerStats& s = env.framer(port).stats();
    const FramerStats& b = stats_before[i];
    const uint64_t missed = s.missed_maps - b.missed_maps;
    const uint64_t no_job = s.no_job_maps - b.no_job_maps;
    const uint64_t late = s.late_cycles - b.late_cycles;
    const uint64_t skipped = s.skipped_cycles - b.skipped_cycles;
    rep().info("port %d: %llu rounds, %llu maps missed, %llu of them with no_job, %llu jobs started late and ran, "
               "%llu skipped, %llu mismatched maps", port, static_cast<unsigned long long>(rounds),
               static_cast<unsigned long long>(missed), static_cast<unsigned long long>(no_job),
               static_cast<unsigned long long>(late), static_cast<unsigned long long>(skipped),
               static_cast<unsigned long long>(s.mismatched_maps));
    if (missed > rounds) {
      rep().error("port %d: %llu maps missed in %llu rounds, only the map of each re-lock frame may be", port,
                  static_cast<unsigned long long>(missed), static_cast<unsigned long long>(rounds));
    }
    if (skipped != 0) {
      rep().error("port %d: %llu jobs skipped, where a job that starts after the re-lock deadline must still run for "
                  "the later frames of its cycle", port, static_cast<unsigned long long>(skipped));
    }

    // The map of each re-lock frame. A deadline one cycle after the post comes before any gather can start.
    bool before_snapshot = false;
    uint64_t late_rounds = 0;
    for (size_t r = 0; r < relocker.relock_frames().size(); ++r) {
      const uint16_t frame = relocker.relock_frames()[r];
      const LeadTracker::End* end = tracker.end(port, frame);
      const bool no_job = end != nullptr && !end->whole && end->no_job;
      late_rounds += no_job;
      rep().info("port %d round %zu: map of re-lock frame %u %s", port, r + 1, frame,
                 end == nullptr ? "unresolved"
                 : end->whole  ? "sent whole"
                               : strf("missed, marker with no_job = %d", end->no_job ? 1 : 0).c_str());
      if (relocker.round(r).at != RelockAt::kBeforeSnapshot) continue;
      before_snapshot = true;
      if (!no_job) {
        rep().error("port %d round %zu: the map of re-lock frame %u, whose deadline came one cycle after its job was "
                    "posted, must be missed with no_job = 1, because that job cannot have started its gather", port,
                    r + 1, frame);
      }
    }
    if (!before_snapshot && late_rounds == 0) {
      rep().error("port %d: no re-lock frame's map was missed with no_job = 1, so no job started after the deadline "
                  "of its first frame and the test did not reach its case", port);
    }
    const uint32_t relocks = env.read(port_reg(port, kPortCntRelock));
    const uint32_t missing = env.read(port_reg(port, kPortCntSyncMiss));
    rep().info("port %d: CNT_RELOCK %u, CNT_SYNC_MISS %u", port, relocks, missing);
    if (relocks != rounds || missing != relocker.own_rounds() || env.sync_relocks(port) != rounds ||
        env.sync_missing(port) != relocker.own_rounds()) {
      rep().error("port %d: CNT_RELOCK %u and CNT_SYNC_MISS %u, reference timer %llu and %llu, the rounds make %llu "
                  "and %llu", port, relocks, missing, static_cast<unsigned long long>(env.sync_relocks(port)),
                  static_cast<unsigned long long>(env.sync_missing(port)), static_cast<unsigned long long>(rounds),
                  static_cast<unsigned long long>(relocker.own_rounds()));
    }
  }
  final_checks(env, port_list);
}

std::vector<RelockRound> edge_rounds(const std::vector<uint32_t>& delays) {
  std::vector<RelockRound> rounds;
  for (uint32_t delay : delays) rounds.push_back({RelockAt::kAfterEdgeStart, delay, 8});
  return rounds;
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

// N = 4: a toggle 13 cycles after the one that starts a boundary frame, so that the re-lock edge fires the
// deadline of the first frame of the cycle before its job has started its gather
TB_TEST(test_relock_boundary_n4, "relock_boundary_n4", 925) {
  run_cycle_relocks(env, args, {{0, 4, 0, edge_rounds({13, 13})}});
}

// The same at N = 2 with the edge 11 cycles after the boundary snapshot
TB_TEST(test_relock_boundary_n2, "relock_boundary_n2", 926) {
  run_cycle_relocks(env, args, {{0, 2, 0, edge_rounds({11, 11})}});
}

// Edges 3 to 60 cycles after the boundary snapshot, at N = 2 on port 0 and N = 4 on port 1
TB_TEST(test_relock_boundary_sweep, "relock_boundary_sweep", 927) {
  const std::vector<uint32_t> delays = {3, 4, 5, 6, 7, 9, 12, 16, 20, 25, 32, 40, 50, 60};
  run_cycle_relocks(env, args, {{0, 2, 0, edge_rounds(delays)}, {1, 4, 0, edge_rounds(delays)}});
}

// Boundary frames started on the port's own timing, each followed by an edge T + 1 cycles later that is
// missing and re-locks, at T = 2 and 5, at N = 2 on port 0 and N = 4 on port 1
TB_TEST(test_relock_t_plus_1_cycle, "relock_t_plus_1_cycle", 928) {
  const std::vector<RelockRound> rounds = {{RelockAt::kAfterOwnStart, 0, 2}, {RelockAt::kAfterOwnStart, 0, 5}};
  run_cycle_relocks(env, args, {{0, 2, 0, rounds}, {1, 4, 0, rounds}});
}

// SNAPSHOT 1,000 and edges 1 and 4 cycles ahead of the boundary snapshot, which the edge fires at once,
// the re-lock frame starting one cycle later with its deadline, at N = 2 on port 0 and N = 4 on port 1
TB_TEST(test_relock_before_boundary, "relock_before_boundary", 929) {
  const std::vector<RelockRound> rounds = {{RelockAt::kBeforeSnapshot, 999, 8}, {RelockAt::kBeforeSnapshot, 996, 8}};
  run_cycle_relocks(env, args, {{0, 2, 1000, rounds}, {1, 4, 1000, rounds}});
}

}  // namespace tb
