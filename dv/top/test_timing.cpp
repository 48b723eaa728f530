// Frame timing tests

#include "tb_plan.h"
#include "tb_report.h"
#include "tb_test.h"

namespace tb {

namespace {

struct TimingPort {
  double ppm;
  uint32_t tolerance;
  uint16_t snapshot_offset;
  uint64_t sync_delay;
};

// Wait for the next boundary of a port, then for offset cycles after it
uint64_t wait_boundary(Env& env, int port, uint64_t& last_boundary) {
  const uint64_t seen = last_boundary;
  env.wait_until([&] { return last_boundary != seen; }, 6 * kNominalPeriod, "a boundary");
  (void)port;
  return last_boundary;
}

void commit_cycle_length(Env& env, int port, uint8_t code) {
  rep().info("port %d: cycle length N=%d requested", port, cycle_frames_of(code));
  env.write(port_reg(port, kPortCtrl), 2u | (static_cast<uint32_t>(code) << 4));
  env.commit(port);
}

void check_map_end(Env& env, int port) {
  env.wait_until([&] { return env.framer(port).expected_pending() == 0 && !env.framer(port).in_map(); },
                 2 * kNominalPeriod, "an idle map stream");
  const uint32_t map_end = env.read(port_reg(port, kPortMapEnd)) & 0x1FFFF;
  const uint64_t expected = env.framer(port).stats().last_map_end;
  if (map_end != expected) {
    rep().error("port %d: MAP_END %u, harness measured %llu cycles from the snapshot to the last "
                "beat", port, map_end, static_cast<unsigned long long>(expected));
  }
}

}  // namespace

TB_TEST(test_frame_timing, "frame_timing", 201) {
  static const TimingPort kPorts4[kMaxPorts] = {
      {+100, 8, 20000, 200},
      {-100, 8, 12000, 200 + 13001},
      {0, 4, 30000, 200 + 26003},
      {0, 4, 8000, 200 + 39007},
  };
  const uint64_t phase = scaled(5, args);
  env.set_watchdog((4 * phase + 20) * 2 * kNominalPeriod);
  env.reset();
  env.write(kRegIrqEnable, 0xFFFFFFFF);

  std::array<uint64_t, kPorts> boundary{};
  env.set_frame_hook([&](const FrameEvent& event) {
    if (event.boundary) boundary[event.port] = event.cycle;
    if (event.missing) rep().info("port %d: missing edge", event.port);
    if (event.relock) rep().info("port %d: re-lock at frame %u", event.port, event.frame);
    if (event.restart && event.port >= 2) {
      rep().info("port %d: late edge restarts frame %u", event.port, event.frame);
    }
  });

  // Small tables on every port, N=1 to start
  for (int p = 0; p < kPorts; ++p) {
    PlanShape shape;
    shape.onus = 3;
    shape.allocs_per_onu = 2;
    shape.snapshot_offset = kPorts4[p].snapshot_offset;
    shape.load = 1.3;
    shape.idle_share = 0;
    PortPlan plan = make_plan(env.rng(), shape);
    plan.sync_tolerance = kPorts4[p].tolerance;
    apply_plan(env, p, plan);
  }
  for (int p = 0; p < kPorts; ++p) {
    const double period = SyncDriver::ppm_period(kNominalPeriod, kPorts4[p].ppm);
    rep().info("port %d: sync period %.3f cycles (%+.0f ppm), tolerance %u", p, period,
               kPorts4[p].ppm, kPorts4[p].tolerance);
    env.start_sync(p, kPorts4[p].sync_delay, period);
  }
  run_frames(env, phase, "lock");

  // Allow the marker of the map that the phase jump of port 2 cuts off, whose job has not started
  env.framer(2).set_allow_truncation(true);
  env.framer(2).set_allow_skips(true);

  // Missing edge, late edge after own timing, N to 4
  rep().info("port 2: one missing edge, port 3: edge one cycle late");
  env.sync(2).skip_next();
  env.sync(3).jitter_next(+1);
  commit_cycle_length(env, 0, 2);
  run_frames(env, phase, "missing edge and N=4");

  // Phase jump, another late edge, frame number load in the middle of a cycle
  rep().info("port 2: phase jump of 20000 cycles, port 3: edge one cycle late again");
  env.sync(2).jump(20000);
  env.sync(3).jitter_next(+1);
  const uint64_t start = wait_boundary(env, 0, boundary[0]);
  env.wait_until([&] { return env.cycle() >= start + kNominalPeriod + 20000; }, 3 * kNominalPeriod,
                 "the middle of a cycle");
  rep().info("port 0: frame number load 0x8000 in frame %u, %llu cycles after the boundary",
             env.timer(0).frame(), static_cast<unsigned long long>(env.cycle() - start));
  env.write(port_reg(0, kPortFrameNum), 0x8000);
  run_frames(env, phase, "phase jump and frame load");

  // N to 2, then to 1, under traffic
  commit_cycle_length(env, 0, 1);
  commit_cycle_length(env, 1, 2);
  run_frames(env, phase, "N=2");
  commit_cycle_length(env, 0, 0);
  run_frames(env, 2, "N=1");

  // Every edge gave exactly one frame
  for (int p = 0; p < kPorts; ++p) {
    const uint64_t edges = env.sync(p).toggles();
    const uint64_t frames = env.timer(p).frames();
    rep().info("port %d: %llu edges, %llu frames, %llu missing, %llu re-locks, P %u", p,
               static_cast<unsigned long long>(edges), static_cast<unsigned long long>(frames),
               static_cast<unsigned long long>(env.sync_missing(p)),
               static_cast<unsigned long long>(env.sync_relocks(p)), env.timer(p).period());
  }
  if (env.sync_missing(0) || env.sync_relocks(0) || env.sync_missing(1) || env.sync_relocks(1)) {
    rep().error("the ports at +/-100 ppm reported missing edges or re-locks");
  }
  if (env.sync_missing(3) || env.sync_relocks(3)) {
    rep().error("a late edge inside the tolerance was counted as missing or re-lock");
  }
  // The jump of 20,000 cycles comes after an own-timed start, which counts the second missing edge, and
  // its edge re-locks 20,000 cycles into the frame. The edge comes before the snapshot offset of 30,000,
  // so the snapshot fires at the edge and the next frame starts in the cycle after it.
  if (env.sync_missing(2) != 2 || env.sync_relocks(2) != 1) {
    rep().error("port 2 reference counted %llu missing and %llu re-locks, the stimulus makes 2 and 1",
                static_cast<unsigned long long>(env.sync_missing(2)),
                static_cast<unsigned long long>(env.sync_relocks(2)));
  }
  if (env.framer(2).stats().missed_maps > 1) {
    rep().error("port 2: %llu maps missed, only the map of the frame that the jump's edge starts may be",
                static_cast<unsigned long long>(env.framer(2).stats().missed_maps));
  }
  std::vector<int> ports = {0, 1, 2, 3};
  final_checks(env, ports);
  for (int p = 0; p < kPorts; ++p) check_map_end(env, p);
}

}  // namespace tb
