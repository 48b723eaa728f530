// Power state, wake and report grant tests

#include <algorithm>
#include <array>
#include <map>
#include <set>

#include "tb_plan.h"
#include "tb_power.h"
#include "tb_report.h"
#include "tb_tables.h"
#include "tb_test.h"

namespace tb {

namespace {

constexpr int kSleepStates = 4;
const char* const kStateNames[kSleepStates] = {"awake", "doze", "cyclic sleep", "watchful sleep"};

// Provision one port from a power plan and return the plan
PortPlan start_power_port(Env& env, int port, const PowerShape& shape) {
  const PortPlan plan = power_plan(env, shape);
  apply_plan(env, port, plan);
  rep().info("port %d: %zu ONUs, %zu allocs, rate %u, N %d, snapshot offset %u", port, plan.onus.size(),
             plan.allocs.size(), shape.rate, cycle_frames_of(shape.cycle_code), shape.snapshot_offset);
  return plan;
}

std::vector<int> onus_of(const PortPlan& plan) {
  std::vector<int> onus;
  for (const OnuSpec& onu : plan.onus) onus.push_back(onu.onu);
  std::sort(onus.begin(), onus.end());
  return onus;
}

// ONU and alloc indices that a plan leaves free
std::vector<int> free_onus(const PortPlan& plan, int count) {
  std::set<int> used;
  for (const OnuSpec& onu : plan.onus) used.insert(onu.onu);
  std::vector<int> result;
  for (int i = kOnus - 1; i >= 0 && static_cast<int>(result.size()) < count; --i) {
    if (!used.count(i)) result.push_back(i);
  }
  return result;
}

std::vector<int> free_allocs(const PortPlan& plan, int count) {
  std::set<int> used;
  for (const AllocSpec& alloc : plan.allocs) used.insert(alloc.index);
  for (const OnuSpec& onu : plan.onus) used.insert(onu.report_alloc);
  std::vector<int> result;
  for (int i = kAllocs - 1; i >= 0 && static_cast<int>(result.size()) < count; --i) {
    if (!used.count(i)) result.push_back(i);
  }
  return result;
}

// Read PWR_STATE of every listed ONU
void read_states(Env& env, int port, const std::vector<int>& onus) {
  wait_quiet(env, port);
  for (int onu : onus) read_power_state(env, port, onu);
}

// Sleep states in use on a port
std::string state_census(Env& env, int port) {
  uint64_t count[kSleepStates] = {};
  uint64_t aware = 0;
  for (int onu = 0; onu < kOnus; ++onu) {
    const gd::PwrOnu& pwr = env.model().power(port, onu);
    ++count[pwr.state & 3];
    aware += pwr.sleeping() && pwr.aware;
  }
  return strf("awake %llu doze %llu cyclic %llu watchful %llu, %llu aware, %llu woken",
              static_cast<unsigned long long>(count[0]), static_cast<unsigned long long>(count[1]),
              static_cast<unsigned long long>(count[2]), static_cast<unsigned long long>(count[3]),
              static_cast<unsigned long long>(aware),
              static_cast<unsigned long long>(env.model().woken_count(port)));
}

// Counters and interrupt bits of the wake stream
void check_wake_registers(Env& env) {
  env.read_checked(kRegWakeDrop);
  env.read_checked(kRegWakeType);
  env.read_checked(kRegIrqGlb);
}

uint64_t report_grants(Env& env, const std::vector<int>& ports) {
  uint64_t total = 0;
  for (int p : ports) total += env.framer(p).stats().report_grants;
  return total;
}

// Put ONUs to sleep in one state, or in a random sleep state when state is 0
void sleep_onus(Env& env, int port, const std::vector<int>& onus, int state) {
  fast_axil(env);
  for (int onu : onus) power_command(env, port, onu, state ? state : env.rng().range(1, 3));
  normal_axil(env);
}

// Wakes at random cycles of the next frame for sleeping ONUs, some in the cycles around the snapshot
void offer_wakes(Env& env, WakeTracker& tracker, int port, int count) {
  const uint64_t snapshot = env.timer(port).next_snapshot_estimate();
  std::vector<int> sleepers;
  for (int onu = 0; onu < kOnus; ++onu) {
    if (env.model().power(port, onu).sleeping() && !tracker.outstanding(port, onu)) sleepers.push_back(onu);
  }
  for (int i = 0; i < count && !sleepers.empty(); ++i) {
    const size_t pick = env.rng().below(static_cast<uint32_t>(sleepers.size()));
    const int onu = sleepers[pick];
    sleepers.erase(sleepers.begin() + static_cast<long>(pick));
    const uint32_t where = env.rng().below(4);
    uint64_t cycle = env.cycle() + env.rng().below(kNominalPeriod);
    if (where == 0) cycle = snapshot - 1;
    if (where == 1) cycle = snapshot;
    tracker.offer(port, onu, std::max(cycle, env.cycle()));
  }
}

// Send ONUs that were woken and granted back to sleep
void resleep(Env& env, WakeTracker& tracker, int port, double share) {
  fast_axil(env);
  for (int onu = 0; onu < kOnus; ++onu) {
    const gd::PwrOnu& pwr = env.model().power(port, onu);
    if (!env.model().active_onu(port, onu).valid || pwr.sleeping() || pwr.woken) continue;
    if (tracker.outstanding(port, onu) || !env.rng().chance(share)) continue;
    power_command(env, port, onu, env.rng().range(1, 3));
  }
  normal_axil(env);
}

// Port 0 at N = 1 and port 1 at N = 4, every ONU in cyclic sleep with long phases
void start_sleeping_ports(Env& env, PortPlan (&plans)[2], int onus, double load, uint16_t offset) {
  for (int p = 0; p < 2; ++p) {
    PowerShape shape;
    shape.cycle_code = p == 0 ? 0 : 2;
    shape.snapshot_offset = p == 0 ? 20000 : offset;
    shape.onus = onus;
    shape.allocs_per_onu = 1;
    shape.load = load;
    shape.sleep_min = 200;
    shape.sleep_max = 400;
    shape.aware_max = 1;
    plans[p] = start_power_port(env, p, shape);
  }
  env.start_sync(0, 100, kNominalPeriod);
  env.start_sync(1, 100 + 21011, kNominalPeriod);
  for (int p = 0; p < 2; ++p) sleep_onus(env, p, onus_of(plans[p]), 2);
  run_frames(env, 8, "every ONU asleep");
  for (int p = 0; p < 2; ++p) rep().info("port %d: %s", p, state_census(env, p).c_str());
}

// Port 0 with every ONU of the build, one alloc each and phases of 0 to 4 frames
PortPlan start_walk_port(Env& env, uint8_t cycle_code) {
  PowerShape shape;
  shape.cycle_code = cycle_code;
  shape.snapshot_offset = 5000;
  shape.onus = kOnus;
  shape.allocs_per_onu = 1;
  shape.load = 0.6;
  shape.sleep_min = 0;
  shape.sleep_max = 4;
  shape.aware_max = 3;
  return start_power_port(env, 0, shape);
}

// Start port 0, then put three ONUs of four to sleep, so that each walk visits most of the port
std::vector<int> sleep_three_of_four(Env& env, const std::vector<int>& onus, uint64_t lock_frames,
                                     uint64_t frames) {
  env.start_sync(0, 100, kNominalPeriod);
  run_frames(env, lock_frames, "lock");
  std::vector<int> sleepers;
  for (size_t i = 0; i < onus.size(); ++i) {
    if (i % 4 != 0) sleepers.push_back(onus[i]);
  }
  sleep_onus(env, 0, sleepers, 0);
  run_frames(env, frames, "enter the states");
  rep().info("port 0: %s", state_census(env, 0).c_str());
  return sleepers;
}

// Wake some ONUs and command others before a snapshot
void stir_onus(Env& env, const std::vector<int>& onus) {
  for (int i = 0; i < 6; ++i) {
    const int onu = onus[env.rng().below(static_cast<uint32_t>(onus.size()))];
    if (env.rng().chance(0.5)) {
      env.wake().push(wake_beat(0, onu));
    } else {
      power_command(env, 0, onu, env.rng().range(0, 3));
    }
  }
}

}  // namespace

// Every command in every state, the timers of every state, sleep and wake in one frame, commands
// around a commit and PWR_STATE read back
TB_TEST(test_power_states, "power_states", 701) {
  const uint64_t random_frames = scaled(24, args);
  env.set_watchdog((random_frames + 80) * 2 * kNominalPeriod);
  env.reset();
  const std::vector<int> ports = {0, 1};
  PowerShape shape;
  shape.onus = 16;
  shape.load = 1.2;
  shape.sleep_min = 0;
  shape.sleep_max = 4;
  shape.aware_max = 3;
  PortPlan plans[2];
  plans[0] = start_power_port(env, 0, shape);
  shape.rate = 1;
  shape.cycle_code = 2;
  shape.snapshot_offset = 5000;
  plans[1] = start_power_port(env, 1, shape);
  env.start_sync(0, 100, kNominalPeriod);
  env.start_sync(1, 100 + 17011, kNominalPeriod);
  run_frames(env, 3, "lock");

  // Every command in every state: ONU 4s + c goes to state s, then gets command c
  int covered[kSleepStates][kSleepStates] = {};
  for (int p : ports) {
    const std::vector<int> onus = onus_of(plans[p]);
    for (int s = 1; s < kSleepStates; ++s) {
      for (int c = 0; c < kSleepStates; ++c) power_command(env, p, onus[4 * s + c], s);
    }
  }
  run_frames(env, 5, "enter the states");
  for (int p : ports) {
    const std::vector<int> onus = onus_of(plans[p]);
    read_states(env, p, onus);
    wait_quiet(env, p);
    for (int s = 0; s < kSleepStates; ++s) {
      for (int c = 0; c < kSleepStates; ++c) {
        const int onu = onus[4 * s + c];
        ++covered[env.model().power(p, onu).state][c];
        power_command(env, p, onu, c);
      }
    }
    read_states(env, p, onus);
  }
  run_frames(env, 5, "commands in every state");
  for (int p : ports) {
    read_states(env, p, onus_of(plans[p]));
    rep().info("port %d: %s", p, state_census(env, p).c_str());
  }
  std::string matrix;
  for (int s = 0; s < kSleepStates; ++s) {
    for (int c = 0; c < kSleepStates; ++c) {
      matrix += strf(" %d", covered[s][c]);
      if (covered[s][c] == 0) rep().error("no command %s given in state %s", kStateNames[c], kStateNames[s]);
    }
    matrix += s + 1 < kSleepStates ? " |" : "";
  }
  rep().info("commands by state (rows awake, doze, cyclic, watchful; columns the same):%s", matrix.c_str());

  // Sleep and wake in one frame: a command and a wake before one snapshot, and a command after it
  for (int p : ports) {
    const std::vector<int> onus = onus_of(plans[p]);
    wait_quiet(env, p);
    power_command(env, p, onus[0], 2);
    env.wake().push(wake_beat(p, onus[0]));
    power_command(env, p, onus[1], 0);
    env.wake().push(wake_beat(p, onus[1]));
    const uint64_t snapshot = env.timer(p).last_snapshot();
    env.wait_until([&] { return env.timer(p).last_snapshot() != snapshot; }, 2 * kNominalPeriod, "a snapshot");
    env.run(20);
    power_command(env, p, onus[0], 1);
    read_power_state(env, p, onus[0]);
  }
  run_frames(env, 5, "sleep and wake in one frame");
  for (int p : ports) read_states(env, p, onus_of(plans[p]));

  // Commands and a wake around a commit that changes and removes ONUs
  for (int p : ports) {
    const std::vector<int> onus = onus_of(plans[p]);
    wait_quiet(env, p);
    power_command(env, p, onus[5], 2);
    power_command(env, p, onus[6], 3);
    OnuSpec changed = plans[p].onus[0];
    for (const OnuSpec& onu : plans[p].onus) {
      if (onu.onu == onus[5]) changed = onu;
    }
    changed.sleep_frames = 7;
    changed.aware_frames = 2;
    env.provision_onu(p, changed);
    const uint32_t removed[4] = {0, 0, 0, 0};
    env.table_write(1, p, onus[6], removed);
    env.commit(p);
    env.wake().push(wake_beat(p, onus[6]));
    power_command(env, p, onus[7], 1);
  }
  run_frames(env, 6, "commands around a commit");
  for (int p : ports) {
    read_states(env, p, onus_of(plans[p]));
    for (const OnuSpec& onu : plans[p].onus) {
      if (onu.onu == onus_of(plans[p])[6]) env.provision_onu(p, onu);
    }
    env.commit(p);
  }
  check_wake_registers(env);

  // Bad wakes: another type, and a port that is off
  env.wake().push(wake_beat(0, 1, kDescHint));
  env.wake().push(wake_beat(2, 1));
  env.run(200);
  check_wake_registers(env);

  // Random commands and wakes
  for (uint64_t f = 0; f < random_frames; ++f) {
    for (int p : ports) {
      const std::vector<int> onus = onus_of(plans[p]);
      const int writes = env.rng().range(0, 4);
      for (int i = 0; i < writes; ++i) {
        const int onu = onus[env.rng().below(static_cast<uint32_t>(onus.size()))];
        if (env.rng().chance(0.4)) {
          env.wake().push(wake_beat(p, onu));
        } else {
          power_command(env, p, onu, env.rng().range(0, 3));
        }
      }
    }
    env.run(kNominalPeriod);
    if (f % 6 == 5) {
      for (int p : ports) {
        read_states(env, p, onus_of(plans[p]));
        rep().info("random frame %llu port %d: %s", static_cast<unsigned long long>(f + 1), p,
                   state_census(env, p).c_str());
      }
    }
  }
  check_wake_registers(env);
  rep().info("report grants seen: %llu", static_cast<unsigned long long>(report_grants(env, ports)));
  if (report_grants(env, ports) == 0) rep().error("no report grant was seen");
  final_checks(env, ports);
}

// Random wakes on all four ports under overload, N = 1, 2 and 4
static void wake_latency(Env& env, uint64_t frames, int onus, const char* what) {
  env.set_watchdog((frames + 40) * 2 * kNominalPeriod);
  env.reset();
  struct Shape {
    uint8_t rate;
    uint8_t cycle_code;
    uint16_t offset;
    bool fec;
  };
  static const Shape kShapes[kMaxPorts] = {{2, 0, 20000, false}, {2, 1, 15000, false}, {1, 2, 25000, false},
                                         {2, 2, 5000, true}};
  std::vector<int> ports;
  PortPlan plans[kPorts];
  for (int p = 0; p < kPorts; ++p) {
    PowerShape shape;
    shape.rate = kShapes[p].rate;
    shape.cycle_code = kShapes[p].cycle_code;
    shape.snapshot_offset = kShapes[p].offset;
    shape.fec = kShapes[p].fec;
    shape.onus = onus;
    shape.load = 2.5;
    shape.sleep_min = 4;
    shape.sleep_max = 24;
    shape.aware_max = 2;
    plans[p] = start_power_port(env, p, shape);
    ports.push_back(p);
  }
  for (int p = 0; p < kPorts; ++p) env.start_sync(p, 100 + 9001 * static_cast<uint64_t>(p), kNominalPeriod);
  for (int p = 0; p < kPorts; ++p) {
    std::vector<int> sleepers = onus_of(plans[p]);
    sleepers.resize(sleepers.size() * 3 / 4);
    sleep_onus(env, p, sleepers, 0);
  }
  run_frames(env, 6, "put three quarters of the ONUs to sleep");
  for (int p = 0; p < kPorts; ++p) rep().info("port %d: %s", p, state_census(env, p).c_str());

  WakeTracker tracker(env);
  for (uint64_t f = 0; f < frames; ++f) {
    for (int p = 0; p < kPorts; ++p) offer_wakes(env, tracker, p, env.rng().range(0, 6));
    env.run(kNominalPeriod);
    tracker.check_overdue(4);
    if (f % 4 == 3) {
      for (int p = 0; p < kPorts; ++p) resleep(env, tracker, p, 0.5);
    }
    if (f % 10 == 9) tracker.report(what);
  }
  env.run(3 * kNominalPeriod);
  tracker.check_overdue(2);
  tracker.report(what);
  if (tracker.measured() == 0) rep().error("no wake was measured");
  check_wake_registers(env);
  final_checks(env, ports);
}

TB_TEST(test_wake_latency, "wake_latency", 702) { wake_latency(env, scaled(12, args), 64, "wake latency"); }

TB_TEST(test_wake_latency_long, "wake_latency_long", 703) {
  wake_latency(env, scaled(200, args), 256, "wake latency long");
}

// Every ONU of a port woken in one frame, N = 1 and N = 4
TB_TEST(test_dr4_wake_all, "dr4_wake_all", 704) {
  env.set_watchdog(60 * 2 * kNominalPeriod);
  env.reset();
  const std::vector<int> ports = {0, 1};
  PortPlan plans[2];
  start_sleeping_ports(env, plans, kOnus, 2.0, 8000);

  // Offer all 512 wakes at once, the stream takes them as the queue allows
  WakeTracker tracker(env);
  for (int p : ports) {
    for (int onu : onus_of(plans[p])) tracker.offer(p, onu, env.cycle());
  }
  const uint64_t offered = env.cycle();
  env.wait_until([&] { return env.wake().pending() == 0 && tracker.accepted().size() == 2u * kOnus; },
                 4 * kNominalPeriod, "every wake accepted");
  rep().info("512 wakes accepted in %llu cycles", static_cast<unsigned long long>(env.cycle() - offered));
  for (uint64_t f = 0; f < 6; ++f) {
    env.run(kNominalPeriod);
    for (int p : ports) {
      rep().info("frame %llu port %d: %s, %llu report grants so far", static_cast<unsigned long long>(f + 1), p,
                 state_census(env, p).c_str(),
                 static_cast<unsigned long long>(env.framer(p).stats().report_grants));
    }
  }
  tracker.check_overdue(2);
  tracker.report("wake all");
  if (tracker.measured() != 2u * kOnus) {
    rep().error("%llu of %d woken ONUs were granted", static_cast<unsigned long long>(tracker.measured()), 2 * kOnus);
  }
  check_wake_registers(env);
  final_checks(env, ports);
}

// A calendar ONU in cyclic sleep gets no grant outside its aware phase and keeps its slot
TB_TEST(test_dr6_calendar_sleep, "dr6_calendar_sleep", 705) {
  const uint64_t frames = scaled(24, args);
  env.set_watchdog((frames + 40) * 2 * kNominalPeriod);
  env.reset();
  const std::vector<int> ports = {0, 1};
  std::vector<int> cal_onus[2];
  for (int p : ports) {
    PowerShape shape;
    shape.cycle_code = p == 0 ? 0 : 2;
    shape.snapshot_offset = p == 0 ? 18000 : 6000;
    shape.onus = 12;
    const PortPlan plan = start_power_port(env, p, shape);
    cal_onus[p] = free_onus(plan, 3);
    std::sort(cal_onus[p].begin(), cal_onus[p].end());
    const std::vector<int> allocs = free_allocs(plan, 9);

    // Three calendar ONUs with constant and periodic entries
    fast_axil(env);
    for (int i = 0; i < 3; ++i) {
      OnuSpec onu;
      onu.onu = cal_onus[p][i];
      onu.profile = static_cast<uint8_t>(i);
      onu.calendar = true;
      onu.report_alloc = static_cast<uint16_t>(allocs[6 + i]);
      onu.eqd = kNominalPeriod;
      onu.sleep_frames = 3;
      onu.aware_frames = 2;
      env.provision_onu(p, onu);
      for (int e = 0; e < 2; ++e) {
        const int index = allocs[2 * i + e];
        AllocSpec a;
        a.index = index;
        a.onu = cal_onus[p][i];
        a.alloc_id = static_cast<uint16_t>(0x3000 + 16 * p + 2 * i + e);
        a.timing = 1;
        a.maximum = 4000;
        env.provision_alloc(p, a);
        gd::CalEntry cal;
        cal.alloc = static_cast<uint16_t>(index);
        cal.valid = true;
        cal.interval = static_cast<uint8_t>(e == 0 ? 0 : 1 + i);
        cal.phase = 0;
        cal.fixed_size = static_cast<uint16_t>(60 + 40 * i + 10 * e);
        env.calendar_write(p, 2 * i + e, cal);
      }
    }
    env.commit(p);
    normal_axil(env);
  }
  env.start_sync(0, 100, kNominalPeriod);
  env.start_sync(1, 100 + 13007, kNominalPeriod);
  run_frames(env, 4, "calendar running");

  // Check every calendar burst against the slot anchors of the active calendar
  uint64_t kept = 0;
  uint64_t sleeping_frames = 0;
  env.set_map_hook([&](int port, const std::vector<uint64_t>& beats) {
    if (port > 1 || beats.empty() || bits(beats[0], 63, 60) != kDescHeader) return;
    const gd::Calendar& cal = env.model().calendar(port);
    const gd::PortCfg& cfg = env.model().active_cfg(port);
    bool sleeper_granted = false;
    for (size_t i = 1; i < beats.size(); ++i) {
      const GrantDesc g = decode_grant(beats[i]);
      if (g.onu == static_cast<uint32_t>(cal_onus[port][1]) && g.kind != 2) sleeper_granted = true;
      if (g.kind != 1 || !g.burst_first) continue;
      for (const gd::CalSlot& slot : cal.slots) {
        if (slot.onu != g.onu) continue;
        if (g.start != slot.anchor + cfg.overhead(slot.profile)) {
          rep().error("port %d: calendar burst of ONU %u starts at %u, its slot anchor %u plus overhead "
                      "gives %u", port, g.onu, g.start, slot.anchor, slot.anchor + cfg.overhead(slot.profile));
        }
        ++kept;
      }
    }
    if (!sleeper_granted) ++sleeping_frames;
  });
  for (int p : ports) power_command(env, p, cal_onus[p][1], 2);
  run_frames(env, frames, "middle calendar ONU in cyclic sleep");
  for (int p : ports) rep().info("port %d: %s", p, state_census(env, p).c_str());

  // Wake it and let its calendar grants return
  for (int p : ports) env.wake().push(wake_beat(p, cal_onus[p][1]));
  run_frames(env, 6, "calendar ONU woken");
  env.set_map_hook(nullptr);
  rep().info("%llu calendar bursts checked against their anchors, %llu maps without a calendar or dynamic "
             "grant for the sleeping ONU, %llu report grants",
             static_cast<unsigned long long>(kept), static_cast<unsigned long long>(sleeping_frames),
             static_cast<unsigned long long>(report_grants(env, ports)));
  if (sleeping_frames < frames) rep().error("the calendar ONU was granted in its sleep");
  final_checks(env, ports);
}

// 200 of 256 ONUs asleep at 2.5G, the awake ONUs keep their assured words
TB_TEST(test_r2_5_sleepers, "r2_5_sleepers", 706) {
  const uint64_t frames = scaled(16, args);
  env.set_watchdog((frames + 40) * 2 * kNominalPeriod);
  env.reset();
  const std::vector<int> ports = {0, 1};
  for (int p : ports) {
    PortPlan plan;
    plan.setup.rate = 1;
    plan.setup.cycle_code = p == 0 ? 0 : 2;
    plan.setup.snapshot_offset = static_cast<uint16_t>(p == 0 ? 20000 : 7000);
    plan.setup.poll_log2 = 4;
    for (int i = 0; i < 3; ++i) {
      plan.setup.profile[i].guard = static_cast<uint8_t>(4 + 2 * i);
      plan.setup.profile[i].preamble = static_cast<uint8_t>(8 + 3 * i);
      plan.setup.profile[i].fec = i == 2;
    }
    for (int i = 0; i < kOnus; ++i) {
      OnuSpec onu;
      onu.onu = i;
      onu.profile = static_cast<uint8_t>(i % 3);
      onu.report_alloc = static_cast<uint16_t>(2 * i);
      onu.eqd = kNominalPeriod + env.rng().below(kNominalPeriod / 2);
      onu.sleep_frames = static_cast<uint16_t>(env.rng().range(3, 12));
      onu.doze_frames = static_cast<uint16_t>(env.rng().range(3, 12));
      onu.aware_frames = static_cast<uint16_t>(env.rng().range(1, 2));
      plan.onus.push_back(onu);
    }
    for (int i = 0; i < 2 * kOnus; ++i) {
      AllocSpec a;
      a.index = i;
      a.onu = i / 2;
      a.alloc_id = static_cast<uint16_t>(2048 * p + i);
      a.elig = static_cast<uint8_t>(1 + (i & 1));
      a.weight = static_cast<uint8_t>(env.rng().range(1, 255));
      a.assured = 12;
      a.maximum = 400;
      a.rate = 120;
      plan.allocs.push_back(a);
    }
    apply_plan(env, p, plan);
    std::vector<int> sleepers;
    for (int i = 0; i < 200; ++i) sleepers.push_back(i);
    sleep_onus(env, p, sleepers, 0);
  }
  env.start_sync(0, 100, kNominalPeriod);
  env.start_sync(1, 100 + 19009, kNominalPeriod);
  uint64_t largest_region = 0;
  uint64_t overcommitted = 0;
  env.set_snap_hook([&](int port, const FrameEvent& event, const gd::SnapInfo& info) {
    (void)event;
    if (!info.boundary || !info.job) return;
    const gd::JobTrace& trace = env.model().last_job(port);
    for (int k = 0; k < env.model().active_cfg(port).frames(); ++k) {
      largest_region = std::max<uint64_t>(largest_region, trace.dyn_start[k] - env.model().calendar(port).region);
    }
    overcommitted += trace.alloc.summary.overcommit;
  });
  run_frames(env, 4, "settle");
  for (int p : ports) rep().info("port %d: %s", p, state_census(env, p).c_str());
  const uint64_t cycles_before = env.framer(0).stats().checked_cycles + env.framer(1).stats().checked_cycles;
  run_frames(env, frames, "200 sleepers at 2.5G");
  env.set_snap_hook(nullptr);
  const uint64_t checked = env.framer(0).stats().checked_cycles + env.framer(1).stats().checked_cycles - cycles_before;
  rep().info("largest planned report region %llu words of 9,720, %llu overcommitted jobs, %llu DBA cycles "
             "checked for assured words, %llu report grants", static_cast<unsigned long long>(largest_region),
             static_cast<unsigned long long>(overcommitted), static_cast<unsigned long long>(checked),
             static_cast<unsigned long long>(report_grants(env, ports)));
  if (overcommitted) rep().error("%llu jobs overcommitted with 56 awake ONUs", static_cast<unsigned long long>(overcommitted));
  if (checked == 0) rep().error("no DBA cycle was checked");
  final_checks(env, ports);
}

// A woken calendar ONU gets report grants only until its first calendar grant
TB_TEST(test_r2_6_calendar_wake, "r2_6_calendar_wake", 707) {
  env.set_watchdog(80 * 2 * kNominalPeriod);
  env.reset();
  const std::vector<int> ports = {0, 1};
  int cal_onu[2] = {0, 0};
  for (int p : ports) {
    PowerShape shape;
    shape.cycle_code = p == 0 ? 0 : 2;
    shape.snapshot_offset = p == 0 ? 21000 : 9000;
    shape.onus = 8;
    shape.load = 2.0;
    const PortPlan plan = start_power_port(env, p, shape);
    cal_onu[p] = free_onus(plan, 1)[0];
    const std::vector<int> allocs = free_allocs(plan, 2);
    fast_axil(env);
    OnuSpec onu;
    onu.onu = cal_onu[p];
    onu.profile = 1;
    onu.calendar = true;
    onu.report_alloc = static_cast<uint16_t>(allocs[1]);
    onu.eqd = kNominalPeriod;
    onu.sleep_frames = 500;
    onu.aware_frames = 1;
    env.provision_onu(p, onu);
    AllocSpec a;
    a.index = allocs[0];
    a.onu = cal_onu[p];
    a.alloc_id = static_cast<uint16_t>(0x2000 + p);
    a.timing = 1;
    a.maximum = 1000;
    env.provision_alloc(p, a);
    gd::CalEntry cal;
    cal.alloc = static_cast<uint16_t>(allocs[0]);
    cal.valid = true;
    cal.interval = 3;
    cal.phase = 5;
    cal.fixed_size = 120;
    env.calendar_write(p, 0, cal);
    env.commit(p);
    normal_axil(env);
    power_command(env, p, cal_onu[p], 2);
  }
  env.start_sync(0, 100, kNominalPeriod);
  env.start_sync(1, 100 + 15013, kNominalPeriod);
  run_frames(env, 6, "calendar ONU asleep");

  // Track the calendar ONU's grants from each wake on
  struct Track {
    bool active = false;
    bool calendar_seen = false;
    uint64_t reports = 0;
    uint64_t reports_after = 0;
    uint64_t empty = 0;
  };
  Track track[2];
  env.set_map_hook([&](int port, const std::vector<uint64_t>& beats) {
    if (port > 1 || !track[port].active || beats.empty() || bits(beats[0], 63, 60) != kDescHeader) return;
    bool report = false;
    bool calendar = false;
    for (size_t i = 1; i < beats.size(); ++i) {
      const GrantDesc g = decode_grant(beats[i]);
      if (g.onu != static_cast<uint32_t>(cal_onu[port])) continue;
      report |= g.kind == 2;
      calendar |= g.kind == 1;
    }
    Track& t = track[port];
    if (report && t.calendar_seen) ++t.reports_after;
    if (report) ++t.reports;
    if (!report && !calendar && !t.calendar_seen) ++t.empty;
    t.calendar_seen |= calendar;
  });
  for (int round = 0; round < 3; ++round) {
    for (int p : ports) {
      wait_quiet(env, p);
      track[p] = Track();
      env.wake().push(wake_beat(p, cal_onu[p]));
    }
    env.run(2);
    for (int p : ports) track[p].active = true;
    run_frames(env, 12, "calendar ONU woken");
    for (int p : ports) {
      const Track& t = track[p];
      rep().info("round %d port %d: %llu report grants before the first calendar grant, %llu after, "
                 "%llu frames with neither, calendar grant seen %d", round, p,
                 static_cast<unsigned long long>(t.reports - t.reports_after),
                 static_cast<unsigned long long>(t.reports_after), static_cast<unsigned long long>(t.empty),
                 t.calendar_seen);
      if (!t.calendar_seen) rep().error("port %d: the woken calendar ONU got no calendar grant", p);
      if (t.reports_after) rep().error("port %d: report grants after the first calendar grant", p);
      if (t.reports == 0) rep().error("port %d: no report grant before the first calendar grant", p);
      track[p].active = false;
      power_command(env, p, cal_onu[p], 2);
    }
    run_frames(env, 5, "calendar ONU asleep again");
  }
  env.set_map_hook(nullptr);
  final_checks(env, ports);
}

// Reset under traffic with ONUs asleep, then a wake offered from the first cycle after reset
TB_TEST(test_reset_asleep, "reset_asleep", 708) {
  (void)args;
  env.set_watchdog(60 * 2 * kNominalPeriod);
  env.reset();
  const std::vector<int> ports = {0, 1};
  PortPlan plans[2];
  for (int p : ports) {
    PowerShape shape;
    shape.cycle_code = p == 0 ? 0 : 1;
    shape.snapshot_offset = p == 0 ? 20000 : 10000;
    plans[p] = start_power_port(env, p, shape);
  }
  env.start_sync(0, 100, kNominalPeriod);
  env.start_sync(1, 100 + 11003, kNominalPeriod);
  for (int p : ports) {
    std::vector<int> sleepers = onus_of(plans[p]);
    sleepers.resize(12);
    sleep_onus(env, p, sleepers, 0);
  }
  run_frames(env, 6, "ONUs asleep");
  for (int p : ports) rep().info("port %d before reset: %s", p, state_census(env, p).c_str());
  env.run(env.rng().below(kNominalPeriod));

  // Reset, with a wake waiting on valid from the first cycle after release
  rep().info("reset in frame %u at count %u", env.timer(0).frame(), env.timer(0).count());
  env.assert_reset();
  env.run(7);
  env.wake().push(wake_beat(0, onus_of(plans[0])[0]));
  env.release_reset();
  std::vector<uint64_t> accepted;
  env.set_wake_hook([&](uint64_t beat, uint64_t cycle) {
    (void)beat;
    accepted.push_back(cycle);
  });
  env.wait_init();
  env.wait_until([&] { return !accepted.empty(); }, 4000, "the wake after reset");
  env.set_wake_hook(nullptr);
  const uint64_t after = accepted.front() - env.release_cycle();
  rep().info("wake offered from the first cycle after reset accepted %llu cycles after release",
             static_cast<unsigned long long>(after));
  if (after < kResetSyncCycles + kInitSweep - 1) rep().error("wake accepted inside the initialization sweep");
  env.run(10);
  check_wake_registers(env);
  for (int p : ports) {
    std::vector<int> sleepers = onus_of(plans[p]);
    sleepers.resize(12);
    for (int onu : sleepers) {
      if ((read_power_state(env, p, onu) >> 8) & 0x1F) rep().error("port %d ONU %d not awake after reset", p, onu);
    }
  }

  // The same plans again, every ONU awake, then sleep and wake
  for (int p : ports) apply_plan(env, p, plans[p]);
  env.start_sync(0, 100, kNominalPeriod);
  env.start_sync(1, 100 + 11003, kNominalPeriod);
  run_frames(env, 4, "after reset");
  for (int p : ports) read_states(env, p, onus_of(plans[p]));
  WakeTracker tracker(env);
  for (int p : ports) {
    std::vector<int> sleepers = onus_of(plans[p]);
    sleepers.resize(8);
    sleep_onus(env, p, sleepers, 0);
  }
  run_frames(env, 5, "asleep again");
  for (int p : ports) offer_wakes(env, tracker, p, 4);
  run_frames(env, 5, "woken after reset");
  tracker.check_overdue(2);
  tracker.report("after reset");
  check_wake_registers(env);
  final_checks(env, ports);
}

// Wakes accepted at S-2, S-1, S and S+1, with and without a full wake queue
TB_TEST(test_dr1_wake_edges, "dr1_wake_edges", 709) {
  const uint64_t rounds = scaled(4, args);
  env.set_watchdog((rounds * 6 + 30) * 2 * kNominalPeriod);
  env.reset();
  const std::vector<int> ports = {0, 1};
  PortPlan plans[2];
  start_sleeping_ports(env, plans, 64, 1.5, 3000);

  WakeTracker tracker(env);
  std::map<int64_t, uint64_t> seen_offsets;
  uint64_t flood_stalls = 0;
  for (uint64_t round = 0; round < rounds; ++round) {
    const bool flood = round % 2 == 1;
    const uint64_t stalls_before = env.wake().stall_cycles();
    for (int p : ports) {
      wait_quiet(env, p);
      const uint64_t snapshot = env.timer(p).next_snapshot_estimate();

      // Fill the queue ahead of the edge wakes with wakes for other sleeping ONUs of both ports
      std::vector<int> sleepers;
      for (int onu : onus_of(plans[p])) {
        if (env.model().power(p, onu).sleeping() && !tracker.outstanding(p, onu)) sleepers.push_back(onu);
      }
      if (sleepers.size() < 4) continue;
      if (flood) {
        for (size_t i = 4; i < sleepers.size() && i < 40; ++i) tracker.offer(p, sleepers[i], snapshot - 40);
      }
      for (int i = 0; i < 4; ++i) tracker.offer(p, sleepers[i], snapshot - 2 + static_cast<uint64_t>(i));
    }
    run_frames(env, 3, flood ? "edge wakes behind a full queue" : "edge wakes");
    if (flood) flood_stalls += env.wake().stall_cycles() - stalls_before;
    for (int p : ports) sleep_onus(env, p, onus_of(plans[p]), 2);
    run_frames(env, 2, "back to sleep");
  }

  // Acceptance offsets from the nearest snapshot of the port
  for (const WakeTracker::Accepted& a : tracker.accepted()) {
    int64_t best = INT64_MAX;
    for (uint64_t s : env.snapshot_cycles(a.port)) {
      const int64_t d = static_cast<int64_t>(a.cycle) - static_cast<int64_t>(s);
      if (std::llabs(d) < std::llabs(best)) best = d;
    }
    if (std::llabs(best) <= 2) ++seen_offsets[best];
  }
  std::string line;
  for (const auto& entry : seen_offsets) {
    line += strf(" S%+lld:%llu", static_cast<long long>(entry.first), static_cast<unsigned long long>(entry.second));
  }
  rep().info("wakes accepted near a snapshot:%s", line.empty() ? " none" : line.c_str());
  for (int64_t d = -2; d <= 1; ++d) {
    if (!seen_offsets.count(d)) rep().error("no wake was accepted at S%+lld", static_cast<long long>(d));
  }

  // Say when the flood never filled the wake queue, which the stream is free to avoid
  rep().info("wake stream stalled %llu cycles in the flood rounds", static_cast<unsigned long long>(flood_stalls));
  if (rounds > 1 && flood_stalls == 0) {
    rep().info("the wake queue never filled, so the case of edge wakes behind a full queue was not reached");
  }
  tracker.check_overdue(2);
  tracker.report("edge wakes");
  final_checks(env, ports);
}

}  // namespace tb

namespace tb {

// PWR_STATE read while the power states of a snapshot settle: right at the snapshot, in the
// walk and at a boundary with a commit, every field compared with the model's settled state
TB_TEST(test_pwr_state_walk, "pwr_state_walk", 710) {
  static const uint64_t kOffsets[] = {0, 1, 2, 4, 30, 90, 150, 220, 300};
  constexpr size_t kOffsetCount = sizeof(kOffsets) / sizeof(kOffsets[0]);
  constexpr uint64_t kWalkBound = kOnus + 11;
  const uint64_t rounds = scaled(14, args);
  env.set_watchdog((rounds * 3 + 40) * 2 * kNominalPeriod);
  env.reset();
  const std::vector<int> onus = onus_of(start_walk_port(env, 2));

  // Count the snapshots of port 0 to know which one is a boundary
  uint64_t snapshots = 0;
  uint64_t last_boundary = 0;
  std::map<uint64_t, bool> boundary_at;
  env.set_frame_hook([&](const FrameEvent& event) {
    if (event.port != 0 || !event.snapshot) return;
    ++snapshots;
    if (event.boundary) last_boundary = snapshots;
    boundary_at[event.cycle] = event.boundary;
  });

  const std::vector<int> sleepers = sleep_three_of_four(env, onus, 3, 5);

  uint64_t held = 0;
  uint64_t held_first = 0;
  uint64_t held_boundary = 0;
  uint64_t held_commit = 0;
  uint64_t held_pending = 0;
  uint64_t longest = 0;
  uint64_t longest_commit = 0;
  for (uint64_t round = 0; round < rounds; ++round) {
    const uint64_t offset = kOffsets[round % kOffsetCount];
    const bool commit = round >= kOffsetCount;
    const bool late_command = round % 4 == 1;
    wait_quiet(env, 0);

    // Aim at a boundary in the commit rounds, whose walk waits for the commit copy
    if (commit) {
      while (snapshots - last_boundary != 3) {
        env.run(kNominalPeriod);
        wait_quiet(env, 0);
      }
      env.commit(0);
    }

    // Wake some sleepers and command some ONUs before the snapshot, then select one ONU
    fast_axil(env);
    stir_onus(env, onus);
    const int onu = sleepers[env.rng().below(static_cast<uint32_t>(sleepers.size()))];
    env.write(port_reg(0, kPortPwrState), static_cast<uint32_t>(onu));
    const uint64_t snap = env.timer(0).next_snapshot_estimate();

    // A command written after the snapshot stays pending through the walk
    if (late_command && offset >= 30) {
      env.wait_until([&] { return env.cycle() > snap + 2; }, 2 * kNominalPeriod, "the snapshot");
      power_command(env, 0, onu, env.rng().range(1, 3));
    }

    // Read PWR_STATE with its address accepted at the chosen cycle of the walk
    env.wait_until([&] { return env.cycle() >= snap + offset; }, 2 * kNominalPeriod, "the read cycle");
    AxilOpPtr op = env.axil().post_read(port_reg(0, kPortPwrState));
    env.wait_until([&] { return op->done || op->aborted; }, 4 * kNominalPeriod, "the PWR_STATE answer");
    normal_axil(env);
    const uint64_t last = env.timer(0).last_snapshot();
    const bool boundary = boundary_at.count(last) && boundary_at[last];
    const int64_t at = static_cast<int64_t>(op->addr_cycle) - static_cast<int64_t>(last);
    const uint64_t wait = op->resp_cycle - op->addr_cycle;
    uint32_t expected = 0;
    int resp = 0;
    env.model().reg_read(port_reg(0, kPortPwrState), op->addr_cycle, expected, resp);
    rep().info("round %llu: ONU %d, read accepted at S%+lld%s%s%s, answered %llu cycles later: 0x%08x, model 0x%08x",
               static_cast<unsigned long long>(round), onu, static_cast<long long>(at),
               boundary ? " of a boundary" : "", boundary && commit ? " with a commit" : "",
               late_command && offset >= 30 ? " after a late command" : "",
               static_cast<unsigned long long>(wait), op->rdata, expected);
    if (at < 0) {
      rep().error("round %llu: the read was accepted %lld cycles before the snapshot, so it tests no walk",
                  static_cast<unsigned long long>(round), static_cast<long long>(-at));
    }
    if (op->rdata != expected || op->resp != resp) {
      rep().error("round %llu: PWR_STATE of ONU %d read 0x%08x resp %u, model 0x%08x resp %d",
                  static_cast<unsigned long long>(round), onu, op->rdata, op->resp, expected, resp);
    }

    // Tell the held reads by their wait, which is 2 cycles for a read that is answered at once
    if (wait > 3) {
      ++held;
      held_first += at == 0;
      held_boundary += boundary;
      held_commit += boundary && commit;
      held_pending += (expected >> 12) & 1;
      if (boundary && commit) {
        longest_commit = std::max(longest_commit, wait);
      } else if (!boundary) {
        longest = std::max(longest, wait + static_cast<uint64_t>(at));
      }
    }

    // Read three more ONUs after the walk
    for (int i = 0; i < 3; ++i) {
      read_power_state(env, 0, onus[env.rng().below(static_cast<uint32_t>(onus.size()))]);
    }
  }
  env.set_frame_hook(nullptr);
  rep().info("%llu of %llu reads held for the walk: %llu accepted in the snapshot cycle, %llu at a boundary, "
             "%llu at a boundary with a commit, %llu with a command pending",
             static_cast<unsigned long long>(held), static_cast<unsigned long long>(rounds),
             static_cast<unsigned long long>(held_first), static_cast<unsigned long long>(held_boundary),
             static_cast<unsigned long long>(held_commit), static_cast<unsigned long long>(held_pending));
  rep().info("longest answer %llu cycles after a snapshot that is not a boundary (bound %llu), "
             "%llu cycles after the read at a boundary with a commit",
             static_cast<unsigned long long>(longest), static_cast<unsigned long long>(kWalkBound),
             static_cast<unsigned long long>(longest_commit));
  if (longest > kWalkBound) {
    rep().error("a held read was answered %llu cycles after its snapshot, above %llu",
                static_cast<unsigned long long>(longest), static_cast<unsigned long long>(kWalkBound));
  }
  if (held_first == 0 || held_commit == 0 || held == held_boundary) {
    rep().error("the rounds did not hold a read at the snapshot, at a boundary with a commit and in "
                "another walk");
  }
  final_checks(env, {0});
}

// PWR_CMD for the ONU of a held PWR_STATE read, written between the read's address and its answer.
// The answer carries the fields settled at the snapshot and shows the command pending.
TB_TEST(test_pwr_cmd_held_read, "pwr_cmd_held_read", 712) {
  static const uint64_t kReadOffsets[] = {0, 2, 20};
  static const uint64_t kCommandDelays[] = {1, 6, 40};
  const uint64_t rounds = scaled(6, args);
  env.set_watchdog((rounds * 2 + 30) * 2 * kNominalPeriod);
  env.reset();
  const std::vector<int> onus = onus_of(start_walk_port(env, 1));
  std::map<uint64_t, bool> boundary_at;
  env.set_frame_hook([&](const FrameEvent& event) {
    if (event.port == 0 && event.snapshot) boundary_at[event.cycle] = event.boundary;
  });

  const std::vector<int> sleepers = sleep_three_of_four(env, onus, 2, 3);

  uint64_t reached = 0;
  uint64_t reached_boundary = 0;
  uint64_t reached_commit = 0;
  uint64_t same_cycle = 0;
  for (uint64_t round = 0; round < rounds; ++round) {
    const uint64_t offset = kReadOffsets[round % 3];
    const uint64_t delay = kCommandDelays[(round / 3) % 3];
    wait_quiet(env, 0);

    // Request a commit before every boundary, whose walk waits for the commit copy
    const bool commit = !boundary_at.empty() && !boundary_at.rbegin()->second;
    if (commit) env.commit(0);

    // Wake and command some ONUs before the snapshot, then select a sleeper, the last one of the
    // port in even rounds so that the walk reaches it late
    fast_axil(env);
    stir_onus(env, onus);
    const int onu =
        round % 2 == 0 ? sleepers.back() : sleepers[env.rng().below(static_cast<uint32_t>(sleepers.size()))];
    env.write(port_reg(0, kPortPwrState), static_cast<uint32_t>(onu));
    const uint64_t snap = env.timer(0).next_snapshot_estimate();

    // Read at the chosen cycle of the walk, then write the command once the address is taken
    env.wait_until([&] { return env.cycle() >= snap + offset; }, 2 * kNominalPeriod, "the read cycle");
    AxilOpPtr read = env.axil().post_read(port_reg(0, kPortPwrState));
    env.wait_until([&] { return read->addr_cycle != 0; }, 100, "the PWR_STATE address");
    env.wait_until([&] { return env.cycle() >= read->addr_cycle + delay; }, 100, "the command cycle");
    const int state = env.rng().range(0, 3);
    AxilOpPtr command = env.axil().post_write(port_reg(0, kPortPwrCmd),
                                              static_cast<uint32_t>(onu) | (static_cast<uint32_t>(state) << 8));
    env.wait_until([&] { return (read->done || read->aborted) && command->done; }, 4 * kNominalPeriod,
                   "the PWR_STATE answer and the command response");
    normal_axil(env);

    // The model answers with the state settled at the snapshot and the commands before the answer
    uint32_t expected = 0;
    int resp = 0;
    env.model().reg_read(port_reg(0, kPortPwrState), read->resp_cycle, expected, resp);
    const bool boundary = boundary_at.count(snap) && boundary_at[snap];
    const bool between = command->resp_cycle > read->addr_cycle && command->resp_cycle < read->resp_cycle;
    const bool held = read->resp_cycle - read->addr_cycle > 3;
    const int64_t at = static_cast<int64_t>(read->addr_cycle) - static_cast<int64_t>(snap);
    const char* where = boundary ? (commit ? " of a boundary with a commit" : " of a boundary") : "";
    rep().info("round %llu: ONU %d, read accepted at S%+lld%s, command to %s answered at S%+lld, read answered "
               "at S%+lld: 0x%08x, model 0x%08x", static_cast<unsigned long long>(round), onu,
               static_cast<long long>(at), where, kStateNames[state],
               static_cast<long long>(command->resp_cycle - snap), static_cast<long long>(read->resp_cycle - snap),
               read->rdata, expected);

    // A command answered in the cycle of the read's answer is left out of the [12] comparison
    uint32_t mask = ~0u;
    if (command->resp_cycle == read->resp_cycle) {
      mask &= ~(1u << 12);
      ++same_cycle;
    }
    if ((read->rdata & mask) != (expected & mask) || read->resp != resp) {
      rep().error("round %llu: PWR_STATE of ONU %d read 0x%08x resp %u, model 0x%08x resp %d",
                  static_cast<unsigned long long>(round), onu, read->rdata, read->resp, expected, resp);
    }
    if (between && held) {
      ++reached;
      reached_boundary += boundary;
      reached_commit += boundary && commit;
      if (((read->rdata >> 12) & 1) == 0) {
        rep().error("round %llu: PWR_STATE of ONU %d read 0x%08x without the command written at S%+lld pending",
                    static_cast<unsigned long long>(round), onu, read->rdata,
                    static_cast<long long>(command->resp_cycle - snap));
      }
    }

    // The settling leaves the command pending for the next read as well
    read_power_state(env, 0, onu);
  }
  env.set_frame_hook(nullptr);
  rep().info("%llu of %llu rounds wrote the command between the address of a held read and its answer, "
             "%llu of them at a boundary, %llu with a commit, %llu answered in the cycle of the command response",
             static_cast<unsigned long long>(reached), static_cast<unsigned long long>(rounds),
             static_cast<unsigned long long>(reached_boundary), static_cast<unsigned long long>(reached_commit),
             static_cast<unsigned long long>(same_cycle));
  if (reached == 0) rep().error("no command was written between the address of a held read and its answer");
  final_checks(env, {0});
}


// A planned set that overfills a 2.5G frame, with small report slots behind the first slot that
// does not fit. An ONU whose slot would end past the frame is left out, and every later ONU whose
// slot still fits is planned after the slots taken so far.
TB_TEST(test_report_plan_overflow, "report_plan_overflow", 713) {
  constexpr int kBig = 19;
  constexpr int kSmall = 3;
  (void)args;
  env.set_watchdog(60 * 2 * kNominalPeriod);
  env.reset();
  PowerShape shape;
  shape.rate = 1;
  shape.cycle_code = 0;
  shape.onus = kBig + kSmall;
  shape.allocs_per_onu = 1;
  shape.load = 0.2;
  shape.sleep_min = 200;
  shape.sleep_max = 400;
  shape.aware_max = 0;
  PortPlan plan = power_plan(env, shape);

  // Profile 0 has the largest overhead, and the ONUs of the highest indices take the smallest one
  plan.setup.profile[0].guard = 255;
  plan.setup.profile[0].preamble = 255;
  plan.setup.profile[0].fec = false;
  plan.setup.profile[1].guard = 4;
  plan.setup.profile[1].preamble = 8;
  plan.setup.profile[1].fec = false;
  std::vector<int> onus = onus_of(plan);
  for (OnuSpec& onu : plan.onus) {
    const size_t rank = static_cast<size_t>(std::find(onus.begin(), onus.end(), onu.onu) - onus.begin());
    onu.profile = rank < static_cast<size_t>(kBig) ? 0 : 1;
    onu.sleep_frames = 300;
    onu.doze_frames = 300;
  }
  apply_plan(env, 0, plan);
  const uint32_t big_slot = 255 + 255 + 4;
  const uint32_t small_slot = 4 + 8 + 4;
  rep().info("port 0: 2.5G, N 1, %d ONUs with report slots of %u words, then %d with slots of %u words, frame of %u "
             "words", kBig, big_slot, kSmall, small_slot, frame_words_of(1));
  env.start_sync(0, 100, kNominalPeriod);
  run_frames(env, 3, "lock");
  sleep_onus(env, 0, onus, 1);
  run_frames(env, 4, "every ONU asleep");
  rep().info("port 0: %s", state_census(env, 0).c_str());

  // Wake every ONU at once, so that every one is planned at the next boundary
  WakeTracker tracker(env);
  for (int onu : onus) tracker.offer(0, onu, env.cycle());
  env.wait_until([&] { return env.wake().pending() == 0 && tracker.accepted().size() == onus.size(); },
                 kNominalPeriod, "every wake accepted");
  uint64_t report_before = env.framer(0).stats().report_grants;
  const uint64_t mismatched_before = env.framer(0).stats().mismatched_maps;
  run_frames(env, 3, "woken");
  rep().info("port 0: %s, %llu report grants after the wakes, %llu maps differ from the model",
             state_census(env, 0).c_str(),
             static_cast<unsigned long long>(env.framer(0).stats().report_grants - report_before),
             static_cast<unsigned long long>(env.framer(0).stats().mismatched_maps - mismatched_before));
  final_checks(env, {0});
}

// Report plan at 2.5G with ONUs of a large burst overhead ahead of an ONU of a small one. The
// planned set of every frame is 21 aware ONUs: 20 with slots of 514 words, of which 18 fit the
// frame, then one with a slot of 6 words. The two large slots that do not fit are left out and
// the small one is planned after the 18 that fit, and every map is compared with the model.
TB_TEST(test_report_plan_profiles, "report_plan_profiles", 713) {
  constexpr int kLarge = 20;
  const uint64_t frames = scaled(8, args);
  env.set_watchdog((frames + 20) * 2 * kNominalPeriod);
  env.reset();
  PortPlan plan;
  plan.setup.rate = 1;
  plan.setup.cycle_code = 0;
  plan.setup.snapshot_offset = 20000;
  plan.setup.profile[0].guard = 255;
  plan.setup.profile[0].preamble = 255;
  plan.setup.profile[1].guard = 1;
  plan.setup.profile[1].preamble = 1;
  plan.setup.profile[2].guard = 4;
  plan.setup.profile[2].preamble = 8;
  std::vector<int> sleepers;
  for (int i = 0; i <= kLarge; ++i) {
    OnuSpec onu;
    onu.onu = i;
    onu.profile = static_cast<uint8_t>(i < kLarge ? 0 : 1);
    onu.report_alloc = static_cast<uint16_t>(i);
    onu.eqd = kNominalPeriod;
    onu.doze_frames = 1;
    onu.aware_frames = 5000;
    plan.onus.push_back(onu);
    AllocSpec a;
    a.index = i;
    a.onu = i;
    a.alloc_id = static_cast<uint16_t>(0x100 + i);
    a.elig = 1;
    a.weight = 10;
    a.maximum = 200;
    a.rate = 20;
    plan.allocs.push_back(a);
    sleepers.push_back(i);
  }
  apply_plan(env, 0, plan);
  sleep_onus(env, 0, sleepers, 1);
  env.start_sync(0, 100, kNominalPeriod);

  // Print the model's plan end and report grants of each map
  constexpr uint32_t kFit = 9720 / 514;
  uint64_t maps = 0;
  uint64_t planned_past = 0;
  env.set_snap_hook([&](int port, const FrameEvent& event, const gd::SnapInfo& info) {
    if (port != 0 || !info.boundary || !info.job) return;
    const uint16_t frame = env.model().last_job(port).first_frame;
    const gd::MapInfo map = env.model().map_info(port, frame);
    ++maps;
    planned_past += map.report_grants == kFit + 1 && map.refused_reports == kLarge - kFit;
    rep().info("cycle %llu: model plan end %u of 9,720 words, %u report grants, %u refused",
               static_cast<unsigned long long>(event.cycle), env.model().last_job(port).dyn_start[0],
               map.report_grants, map.refused_reports);
  });
  run_frames(env, frames, "aware ONUs of two overheads");
  env.set_snap_hook(nullptr);
  rep().info("port 0: %s, %llu maps, %llu with the small slot planned after the large ones left out",
             state_census(env, 0).c_str(), static_cast<unsigned long long>(maps),
             static_cast<unsigned long long>(planned_past));
  if (planned_past == 0) rep().error("no map planned the small slot after the large ones left out");
  final_checks(env, {0});
}

// Wakes in the last cycle before a map is closed or sent, at N = 1 and N = 4. A wake accepted
// in the cycle before S(f) gives its ONU a grant in frame f. A wake accepted in the cycle before
// the header of map f is taken comes after S(f), so map f leaves the ONU out and frame f + 1
// grants it. The framer holds the map until the wake is in, and each case is run before a
// boundary snapshot and, on port 1, before a snapshot inside the cycle.
TB_TEST(test_wake_before_release, "wake_before_release", 714) {
  const uint64_t repeats = scaled(2, args);
  env.set_watchdog((repeats * 40 + 40) * 2 * kNominalPeriod);
  env.reset();
  const std::vector<int> ports = {0, 1};
  PortPlan plans[2];
  for (int p : ports) {
    PowerShape shape;
    shape.cycle_code = p == 0 ? 0 : 2;
    shape.snapshot_offset = p == 0 ? 20000 : 6000;
    shape.onus = 32;
    shape.allocs_per_onu = 1;
    shape.load = 1.4;
    shape.sleep_min = 200;
    shape.sleep_max = 400;
    shape.aware_max = 1;
    plans[p] = start_power_port(env, p, shape);
  }
  env.start_sync(0, 100, kNominalPeriod);
  env.start_sync(1, 100 + 21011, kNominalPeriod);
  for (int p : ports) {
    std::vector<int> sleepers = onus_of(plans[p]);
    sleepers.resize(sleepers.size() / 2);
    sleep_onus(env, p, sleepers, 2);
  }
  run_frames(env, 6, "half of the ONUs asleep");
  for (int p : ports) rep().info("port %d: %s", p, state_census(env, p).c_str());

  // Snapshots, the ONUs granted in each map and the wakes taken
  struct Snap {
    uint64_t cycle;
    uint16_t frame;
    bool boundary;
  };
  std::array<std::vector<Snap>, 2> snaps;
  std::array<std::map<uint16_t, std::set<int>>, 2> granted;
  std::vector<std::pair<uint64_t, uint64_t>> wakes;
  env.set_frame_hook([&](const FrameEvent& event) {
    if (event.snapshot && event.port < 2) snaps[event.port].push_back({event.cycle, event.map_frame, event.boundary});
  });
  env.set_map_hook([&](int port, const std::vector<uint64_t>& beats) {
    if (port > 1 || beats.empty() || bits(beats[0], 63, 60) != kDescHeader) return;
    std::set<int>& onus = granted[port][static_cast<uint16_t>(bits(beats[0], 55, 40))];
    for (size_t i = 1; i < beats.size(); ++i) {
      if (bits(beats[i], 63, 60) != kDescGrant) continue;
      const GrantDesc g = decode_grant(beats[i]);
      if (g.kind == 3 && (g.tag & kWindowRangingBit) == 0) continue;
      onus.insert(static_cast<int>(g.onu));
    }
  });
  env.set_wake_hook([&](uint64_t beat, uint64_t cycle) { wakes.push_back({beat, cycle}); });

  // Snapshot of a map frame, and whether the snapshot some steps ahead of the last is a boundary
  auto snap_of = [&](int p, uint16_t frame) -> const Snap* {
    for (auto it = snaps[p].rbegin(); it != snaps[p].rend(); ++it) {
      if (it->frame == frame) return &*it;
    }
    return nullptr;
  };
  auto boundary_ahead = [&](int p, int ahead) {
    uint16_t last_boundary = snaps[p].back().frame;
    for (auto it = snaps[p].rbegin(); it != snaps[p].rend(); ++it) {
      if (it->boundary) {
        last_boundary = it->frame;
        break;
      }
    }
    const uint16_t frame = static_cast<uint16_t>(snaps[p].back().frame + ahead);
    return static_cast<uint16_t>(frame - last_boundary) % env.model().active_cfg(p).frames() == 0;
  };

  // Wait away from the snapshots until the snapshot some steps ahead is of the kind wanted
  auto wait_kind = [&](int p, int ahead, bool boundary) {
    for (;;) {
      wait_quiet(env, p);
      if (!snaps[p].empty() && boundary_ahead(p, ahead) == boundary) return;
      const uint64_t snap = env.timer(p).next_snapshot_estimate();
      env.wait_until([&] { return env.cycle() > snap; }, 2 * kNominalPeriod, "the next snapshot");
    }
  };

  // A sleeping ONU in its sleep phase for several more frames
  auto pick_onu = [&](int p) {
    std::vector<int> candidates;
    for (int onu : onus_of(plans[p])) {
      const gd::PwrOnu& pwr = env.model().power(p, onu);
      if (pwr.sleeping() && !pwr.aware && pwr.left >= 8 && !pwr.woken) candidates.push_back(onu);
    }
    if (candidates.empty()) rep().fatal("port %d: no ONU left in a long sleep phase", p);
    return candidates[env.rng().below(static_cast<uint32_t>(candidates.size()))];
  };
  auto wake_cycle_of = [&](int p, int onu, size_t from) -> uint64_t {
    for (size_t i = from; i < wakes.size(); ++i) {
      if (wakes[i].first == wake_beat(p, onu)) return wakes[i].second;
    }
    return ~0ULL;
  };
  auto wait_map = [&](int p, uint16_t frame) {
    env.wait_until([&] { return granted[p].count(frame) != 0; }, 3 * kNominalPeriod, "the map after the wake");
  };

  uint64_t produced[2][2] = {};
  for (uint64_t repeat = 0; repeat < repeats; ++repeat) {
    for (int p : ports) {
      for (const bool boundary : {true, false}) {
        if (!boundary && env.model().active_cfg(p).frames() == 1) continue;
        const char* kind = boundary ? "boundary" : "inside the cycle";

        // A wake in the cycle before S(f)
        wait_kind(p, 1, boundary);
        int onu = pick_onu(p);
        uint64_t snap = env.timer(p).next_snapshot_estimate();
        uint16_t frame = static_cast<uint16_t>(snaps[p].back().frame + 1);
        size_t from = wakes.size();
        env.set_step_hook([&](uint64_t cycle) {
          if (cycle + 1 == snap) env.wake().push(wake_beat(p, onu));
        });
        wait_map(p, static_cast<uint16_t>(frame + 1));
        env.set_step_hook(nullptr);
        const Snap* closing = snap_of(p, frame);
        uint64_t accepted = wake_cycle_of(p, onu, from);
        if (closing == nullptr || accepted == ~0ULL || accepted + 1 != closing->cycle ||
            closing->boundary != boundary) {
          rep().error("port %d: the wake for ONU %d was not accepted in the cycle before a snapshot %s of frame %u",
                      p, onu, kind, frame);
        } else {
          ++produced[0][boundary];
          rep().info("port %d: wake for ONU %d accepted at S-1 of frame %u (%s), granted in frame %u: %d, in frame "
                     "%u: %d",
                     p, onu, frame, kind, frame, granted[p][frame].count(onu) != 0,
                     static_cast<uint16_t>(frame + 1), granted[p][static_cast<uint16_t>(frame + 1)].count(onu) != 0);
          if (granted[p][frame].count(onu) == 0) {
            rep().error("port %d: ONU %d woken by a request accepted in the cycle before S(%u) has no grant in "
                        "frame %u",
                        p, onu, frame, frame);
          }
        }
        wait_quiet(env, p);
        power_command(env, p, onu, 2);

        // A wake in the cycle before the header of map f is taken, with map f held after S(f)
        wait_kind(p, 2, boundary);
        onu = pick_onu(p);
        snap = env.timer(p).next_snapshot_estimate();
        frame = static_cast<uint16_t>(snaps[p].back().frame + 1);
        from = wakes.size();
        uint64_t offered = ~0ULL;
        uint64_t maps_before = 0;
        bool early = false;
        bool taken = false;
        env.set_step_hook([&](uint64_t cycle) {
          if (cycle == snap + 1) env.gnt(p).hold(true);
          if (cycle > snap + 1 && offered == ~0ULL && ((env.dut().gnt_tvalid_o >> p) & 1)) {
            env.wake().push(wake_beat(p, onu));
            offered = cycle;
          } else if (offered != ~0ULL && cycle == offered + 1) {
            early = env.framer(p).in_map();
            maps_before = env.framer(p).stats().maps;
            env.gnt(p).set_ready_prob(1.0);
            env.gnt(p).hold(false);
          } else if (offered != ~0ULL && cycle == offered + 2) {
            taken = env.framer(p).in_map() || env.framer(p).stats().maps != maps_before;
            env.gnt(p).set_ready_prob(0.8);
          }
        });
        wait_map(p, static_cast<uint16_t>(frame + 1));
        env.set_step_hook(nullptr);
        closing = snap_of(p, frame);
        const Snap* next = snap_of(p, static_cast<uint16_t>(frame + 1));
        accepted = wake_cycle_of(p, onu, from);
        if (closing == nullptr || next == nullptr || offered == ~0ULL || accepted != offered || early || !taken ||
            closing->cycle >= accepted || next->cycle <= accepted || next->boundary != boundary) {
          rep().error("port %d: the wake for ONU %d was not accepted in the cycle before map %u was taken, ahead of a "
                      "snapshot %s", p, onu, frame, kind);
        } else {
          ++produced[1][boundary];
          rep().info("port %d: wake for ONU %d accepted %llu cycles after S(%u), in the cycle before the header, "
                     "granted in frame %u: %d, in frame %u: %d (%s)", p, onu,
                     static_cast<unsigned long long>(accepted - closing->cycle), frame, frame,
                     granted[p][frame].count(onu) != 0, static_cast<uint16_t>(frame + 1),
                     granted[p][static_cast<uint16_t>(frame + 1)].count(onu) != 0, kind);
          if (granted[p][frame].count(onu) != 0) {
            rep().error("port %d: ONU %d woken after S(%u) has a grant in map %u", p, onu, frame, frame);
          }
          if (granted[p][static_cast<uint16_t>(frame + 1)].count(onu) == 0) {
            rep().error("port %d: ONU %d woken before S(%u) has no grant in frame %u", p, onu,
                        static_cast<uint16_t>(frame + 1), static_cast<uint16_t>(frame + 1));
          }
        }
        wait_quiet(env, p);
        power_command(env, p, onu, 2);
      }
    }
  }
  env.set_frame_hook(nullptr);
  env.set_map_hook(nullptr);
  env.set_wake_hook(nullptr);
  rep().info("wakes at S-1: %llu before a boundary, %llu inside a cycle; wakes before a header: %llu ahead of a "
             "boundary, %llu inside a cycle", static_cast<unsigned long long>(produced[0][1]),
             static_cast<unsigned long long>(produced[0][0]), static_cast<unsigned long long>(produced[1][1]),
             static_cast<unsigned long long>(produced[1][0]));
  run_frames(env, 2, "drain");
  check_wake_registers(env);
  final_checks(env, ports);
}

}  // namespace tb
