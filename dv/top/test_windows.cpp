// Quiet window and ranging tests

#include <algorithm>
#include <iterator>
#include <optional>
#include <set>
#include <vector>

#include "tb_cal.h"
#include "tb_plan.h"
#include "tb_power.h"
#include "tb_report.h"
#include "tb_tables.h"
#include "tb_test.h"

namespace tb {

namespace {

// One port with windows: dynamic traffic, an optional calendar and the DISCOVERY register
struct WindowShape {
  uint8_t rate = 2;
  uint8_t cycle_code = 0;
  uint16_t snapshot_offset = 20000;
  int onus = 8;
  int allocs_per_onu = 2;
  double load = 1.2;
  uint16_t discovery_period = 2;
  uint16_t window_words = 2000;
  int calendar_onus = 0;
  bool periodic_only = false;
};

struct WindowPort {
  PortPlan plan;
  CalPlan calendar;
};

uint32_t discovery_word(uint16_t period, uint16_t words) { return period | (static_cast<uint32_t>(words) << 16); }

WindowPort start_window_port(Env& env, CalAgent& agent, int port, const WindowShape& shape) {
  WindowPort result;
  PlanShape plan_shape;
  plan_shape.onus = shape.onus;
  plan_shape.allocs_per_onu = shape.allocs_per_onu;
  plan_shape.rate = shape.rate;
  plan_shape.cycle_code = shape.cycle_code;
  plan_shape.snapshot_offset = shape.snapshot_offset;
  plan_shape.load = shape.load;
  result.plan = make_plan(env.rng(), plan_shape);
  if (shape.calendar_onus) {
    CalShape cal_shape;
    cal_shape.onus = shape.calendar_onus;
    cal_shape.entries_per_onu = 4;
    cal_shape.first_entry = 0;
    cal_shape.periodic_only = shape.periodic_only;
    result.calendar = make_cal_plan(env.rng(), port, result.plan, cal_shape);
    apply_cal_plan(env, agent, port, result.calendar);
  }
  env.write(port_reg(port, kPortDiscovery), discovery_word(shape.discovery_period, shape.window_words));
  apply_plan(env, port, result.plan);
  rep().info("port %d: %zu ONUs, %zu allocs, %zu calendar entries, rate %u, N %d, discovery every %u frames, "
             "window %u words", port, result.plan.onus.size(), result.plan.allocs.size(),
             result.calendar.entries.size(), shape.rate, cycle_frames_of(shape.cycle_code), shape.discovery_period,
             shape.window_words);
  return result;
}

// Port 0 with windows, locked and with its first commit applied
WindowPort lock_window_port(Env& env, CalAgent& agent, const WindowShape& shape, uint64_t sync_delay = 100) {
  WindowPort port = start_window_port(env, agent, 0, shape);
  env.start_sync(0, sync_delay, kNominalPeriod);
  run_frames(env, 3, "lock");
  settle_commit(env, 0);
  return port;
}

// Print the window counters, checked against the model, and the window checker's figures
void window_figures(Env& env, int port) {
  const uint32_t opened = env.read_checked(port_reg(port, kPortCntWinOpen));
  const uint32_t moved = env.read_checked(port_reg(port, kPortCntWinMoved));
  const uint32_t skipped = env.read_checked(port_reg(port, kPortCntWinSkip));
  const FramerStats& s = env.framer(port).stats();
  rep().info("port %d: windows opened %u, moved %u, skipped %u; seen %llu (%llu discovery, %llu into the next "
             "frame), %llu grants inside a window, low-latency grants %llu expected, %llu missing", port, opened,
             moved, skipped, static_cast<unsigned long long>(s.windows),
             static_cast<unsigned long long>(s.discovery_windows), static_cast<unsigned long long>(s.spilled_windows),
             static_cast<unsigned long long>(s.window_violations),
             static_cast<unsigned long long>(s.low_latency_expected),
             static_cast<unsigned long long>(s.low_latency_missing));
}

void ranging_figures(Env& env, int port) {
  const RangingFigures& r = env.onus(port).ranging();
  rep().info("port %d: %llu ranging grants answered with %llu results (%llu negative, %llu saturating, %llu for a "
             "wrong frame, %llu for a wrong ONU, %llu repeated), CNT_RANGING %u, CNT_EQD_LOST %u", port,
             static_cast<unsigned long long>(r.grants), static_cast<unsigned long long>(r.results),
             static_cast<unsigned long long>(r.negative), static_cast<unsigned long long>(r.saturating),
             static_cast<unsigned long long>(r.wrong_frame), static_cast<unsigned long long>(r.wrong_onu),
             static_cast<unsigned long long>(r.duplicates), env.read_checked(port_reg(port, kPortCntRanging)),
             env.read_checked(port_reg(port, kPortCntEqdLost)));
}

// Queue a ranging request, checked against the model's response
void range(Env& env, int port, int onu) { env.write(port_reg(port, kPortRangeCmd), static_cast<uint32_t>(onu)); }

// Wait for a cycle whose window runs into the next cycle, then for a quiet point of that cycle
void wait_spill_into_next_cycle(Env& env, int port, uint64_t limit_frames) {
  env.wait_until([&] { return env.model().window_carry(port) > 0; }, limit_frames * kNominalPeriod,
                 "a window that runs into the next cycle");
  wait_quiet(env, port);
}

// Commit new DISCOVERY settings of port 0 and wait until they apply
void commit_discovery(Env& env, uint16_t period, uint16_t words) {
  env.write(port_reg(0, kPortDiscovery), discovery_word(period, words));
  env.commit(0);
  settle_commit(env, 0);
}

// Queue ranging requests away from the boundaries that take requests off the queue
void range_quiet(Env& env, int port, const std::vector<int>& onus) {
  wait_quiet(env, port);
  fast_axil(env);
  for (int onu : onus) range(env, port, onu);
  normal_axil(env);
}

// Four ports with windows of several periods and lengths, fixed-interval and low-latency allocs, hints
// and ranging requests under overload
void windows_overload(Env& env, uint64_t frames) {
  env.set_watchdog((frames + 40) * 2 * kNominalPeriod);
  env.reset();
  CalAgent agent(env);
  static const uint16_t kOffsets[kMaxPorts] = {0, 20000, 12000, 30000};
  static const uint8_t kCycles[kMaxPorts] = {0, 1, 0, 2};
  static const uint16_t kPeriods[kMaxPorts] = {1, 2, 3, 5};
  static const uint16_t kLengths[kMaxPorts] = {3000, 12000, 30000, 58000};
  static const int kCalendarOnus[kMaxPorts] = {8, 8, 8, 1};
  std::vector<WindowPort> ports;
  for (int p = 0; p < kPorts; ++p) {
    WindowShape shape;
    shape.cycle_code = kCycles[p];
    shape.snapshot_offset = kOffsets[p];
    shape.onus = 120;
    shape.allocs_per_onu = 4;
    shape.load = 1.6;
    shape.discovery_period = kPeriods[p];
    shape.window_words = kLengths[p];
    shape.calendar_onus = kCalendarOnus[p];
    shape.periodic_only = p == 3;
    ports.push_back(start_window_port(env, agent, p, shape));
  }
  for (int p = 0; p < kPorts; ++p) env.start_sync(p, 100 + 13001 * p, kNominalPeriod);
  run_frames(env, 3, "lock and commit");
  for (int p = 0; p < kPorts; ++p) settle_commit(env, p);

  HintTraffic traffic;
  traffic.per_frame = 30;
  agent.set_traffic(traffic);
  for (uint64_t f = 0; f < frames; f += 4) {
    for (int p = 0; p < kPorts; ++p) {
      const std::vector<OnuSpec>& onus = ports[p].plan.onus;
      if (env.model().range_queue(p) < 4) range_quiet(env, p, {onus[env.rng().below(static_cast<uint32_t>(onus.size()))].onu});
    }
    run_frames(env, std::min<uint64_t>(4, frames - f), "windows under overload");
    for (int p = 0; p < kPorts; ++p) env.drain_eqd(p);
  }
  agent.set_traffic(HintTraffic());
  env.wait_until([&] { return env.hint().pending() == 0; }, 4 * kNominalPeriod, "the hint queue to drain");
  env.run(kNominalPeriod);
  agent.report();
  for (int p = 0; p < kPorts; ++p) {
    window_figures(env, p);
    ranging_figures(env, p);
    if (env.framer(p).stats().windows == 0) rep().error("port %d: no window was opened", p);
  }
  env.check_hint_registers();
  final_checks(env, {0, 1, 2, 3});
}

}  // namespace

TB_TEST(test_uc5_windows, "uc5_windows", 801) { windows_overload(env, scaled(12, args)); }

TB_TEST(test_uc5_windows_long, "uc5_windows_long", 802) { windows_overload(env, scaled(200, args)); }

// A window of 1.5 frames runs into the second frame of its cycle while woken ONUs want report grants
TB_TEST(test_dr13_window_wakes, "dr13_window_wakes", 803) {
  env.set_watchdog(60 * 2 * kNominalPeriod);
  env.reset();
  PowerShape power;
  power.cycle_code = 1;
  power.onus = 24;
  power.load = 1.4;
  const PortPlan plan = power_plan(env, power);
  env.write(port_reg(0, kPortDiscovery), discovery_word(2, kFrameWords10G * 3 / 2));
  apply_plan(env, 0, plan);
  env.start_sync(0, 100, kNominalPeriod);
  run_frames(env, 3, "lock");
  settle_commit(env, 0);
  fast_axil(env);
  for (const OnuSpec& onu : plan.onus) power_command(env, 0, onu.onu, 2);
  normal_axil(env);
  run_frames(env, 4, "ONUs asleep");

  // Wake ONUs across the frames that windows run into
  WakeTracker tracker(env);
  uint64_t into = 0;
  for (int round = 0; round < 12; ++round) {
    for (const OnuSpec& onu : plan.onus) {
      if (env.model().power(0, onu.onu).sleeping() && env.rng().chance(0.3)) {
        tracker.offer(0, onu.onu, env.cycle() + env.rng().below(2 * kNominalPeriod));
      }
    }
    run_frames(env, 2, "wakes");
    into += env.model().window(0, 0).spill > 0;
    fast_axil(env);
    for (const OnuSpec& onu : plan.onus) {
      if (!env.model().power(0, onu.onu).sleeping() && env.rng().chance(0.5)) power_command(env, 0, onu.onu, 2);
    }
    normal_axil(env);
  }
  env.run(2 * kNominalPeriod);
  tracker.report("wakes");
  tracker.check_overdue(4);
  window_figures(env, 0);
  rep().info("port 0: %llu report grants, %llu cycles sampled with a window running into the next frame",
             static_cast<unsigned long long>(env.framer(0).stats().report_grants),
             static_cast<unsigned long long>(into));
  if (env.framer(0).stats().spilled_windows == 0) rep().error("no window ran into the next frame");
  final_checks(env, {0});
}

// A commit that adds a calendar entry while a window runs into the next cycle is held with reason 3
TB_TEST(test_dr14_commit_window, "dr14_commit_window", 804) {
  env.set_watchdog(40 * 2 * kNominalPeriod);
  env.reset();
  CalAgent agent(env);
  WindowShape shape;
  shape.discovery_period = 2;
  shape.window_words = 40000;
  const WindowPort port = lock_window_port(env, agent, shape);
  run_frames(env, 2, "windows");
  wait_spill_into_next_cycle(env, 0, 8);

  // Add a calendar ONU with a constant entry, and commit inside the frame the window starts in
  CalShape cal_shape;
  cal_shape.onus = 1;
  cal_shape.entries_per_onu = 2;
  const CalPlan cal = make_cal_plan(env.rng(), 0, port.plan, cal_shape);
  apply_cal_plan(env, agent, 0, cal);
  env.commit(0);
  const uint64_t commits = env.model().counters(0).commits;
  const uint32_t before = env.read_checked(port_reg(0, kPortCommit));
  env.wait_until([&] { return env.held_commits(0) > 0; }, 2 * kNominalPeriod, "the held boundary");
  wait_quiet(env, 0);
  const uint32_t during = env.read_checked(port_reg(0, kPortCommit));
  env.wait_until([&] { return env.model().counters(0).commits > commits; }, 2 * kNominalPeriod, "the next boundary");
  wait_quiet(env, 0);
  const uint32_t after = env.read_checked(port_reg(0, kPortCommit));
  rep().info("COMMIT before 0x%08x, while held 0x%08x, after 0x%08x", before, during, after);
  if ((during & 0xF1) != 0x31 || (after & 1) != 0) rep().error("COMMIT did not show the hold with reason 3");
  if (env.read_checked(port_reg(0, kPortCntRefused)) != 0) rep().error("the held commit was counted as refused");
  run_frames(env, 4, "new calendar");
  window_figures(env, 0);
  final_checks(env, {0});
}

// A window of 1.5 frames next to a fixed-interval slot is never shortened: it moves or is skipped and
// counted, with interrupt event 7
TB_TEST(test_r2_2_window_skip, "r2_2_window_skip", 805) {
  env.set_watchdog(40 * 2 * kNominalPeriod);
  env.reset();
  CalAgent agent(env);
  WindowShape shape;
  shape.cycle_code = 2;
  shape.discovery_period = 1;
  shape.window_words = kFrameWords10G * 3 / 2;
  shape.calendar_onus = 1;
  shape.periodic_only = true;
  start_window_port(env, agent, 0, shape);
  env.write(kRegIrqEnable, 0xFFFFFFFF);
  env.start_sync(0, 100, kNominalPeriod);
  run_frames(env, 3, "lock");
  settle_commit(env, 0);
  run_frames(env, 16, "windows next to a fixed-interval slot");
  window_figures(env, 0);
  const uint32_t moved = env.read_checked(port_reg(0, kPortCntWinMoved));
  const uint32_t skipped = env.read_checked(port_reg(0, kPortCntWinSkip));
  if (moved + skipped == 0) rep().error("no window was moved or skipped");
  env.check_status(0);
  final_checks(env, {0});
}

// A hint for a frame that a window runs into is used, and the window moves
TB_TEST(test_hint_window, "hint_window", 806) {
  env.set_watchdog(40 * 2 * kNominalPeriod);
  env.reset();
  CalAgent agent(env);
  WindowShape shape;
  shape.cycle_code = 1;
  shape.discovery_period = 0;
  const WindowPort port = lock_window_port(env, agent, shape);

  // A periodic slot at word 0 due in the second frame of each cycle, then a low-latency slot
  const uint16_t first = env.model().last_job(0).first_frame;
  CalShape cal_shape;
  cal_shape.onus = 2;
  cal_shape.entries_per_onu = 1;
  cal_shape.periodic_only = true;
  CalPlan cal = make_cal_plan(env.rng(), 0, port.plan, cal_shape);
  cal.entries[0].second.interval = 1;
  cal.entries[0].second.phase = static_cast<uint8_t>((first + 1) & 1);
  gd::CalEntry& low = cal.entries[1].second;
  low.interval = 0;
  low.phase = 0;
  low.max_size = 200;
  low.default_size = 10;
  cal.allocs[1].timing = 2;
  cal.fixed.pop_back();
  cal.low_latency.push_back({0, cal.allocs[1].index, cal.allocs[1].alloc_id, low.default_size, low.max_size});
  apply_cal_plan(env, agent, 0, cal);
  env.commit(0);
  settle_commit(env, 0);

  // A window that runs into the next frame by less than the low-latency slot's anchor
  const gd::Calendar& calendar = env.model().calendar(0);
  if (calendar.slots.size() != 2) rep().fatal("calendar of %zu slots, expected 2", calendar.slots.size());
  const uint32_t anchor = calendar.slots[1].anchor;
  const uint32_t words = kFrameWords10G - calendar.region + anchor / 2;
  rep().info("calendar region %u, low-latency slot at %u, window of %u words", calendar.region, anchor, words);
  env.write(port_reg(0, kPortDiscovery), discovery_word(2, static_cast<uint16_t>(words)));
  env.commit(0);
  settle_commit(env, 0);

  // Hints for every frame, so that those of the frames the windows run into are checked
  HintTraffic traffic;
  traffic.per_frame = 6;
  traffic.min_ahead = 2;
  traffic.max_ahead = 6;
  traffic.oversize_prob = 0;
  agent.set_traffic(traffic);
  run_frames(env, 16, "hints and windows");
  agent.set_traffic(HintTraffic());
  env.run(2 * kNominalPeriod);
  agent.report();
  window_figures(env, 0);
  if (agent.figures().hinted_checked == 0) rep().error("no hinted size was checked");
  if (env.read_checked(port_reg(0, kPortCntWinMoved)) == 0) rep().error("no window moved");
  if (env.framer(0).stats().spilled_windows == 0) rep().error("no window ran into the next frame");
  env.check_hint_registers();
  final_checks(env, {0});
}

// A window that runs into the next frame up to the low-latency slot there, and one word further.
// Ending where the slot starts, the window runs into the first frame of the next cycle beside the
// hinted grant. One word more and it fits nowhere, so it is skipped, also when the hint for that
// frame gives the entry no grant, because a low-latency slot is due in every frame.
TB_TEST(test_hint_window_edge, "hint_window_edge", 812) {
  const uint64_t cycles = scaled(5, args);
  env.set_watchdog((4 * cycles + 40) * 2 * kNominalPeriod);
  env.reset();
  CalAgent agent(env);
  WindowShape shape;
  shape.cycle_code = 1;
  shape.discovery_period = 0;
  const WindowPort port = lock_window_port(env, agent, shape);

  // A periodic slot at word 0 due in the second frame of each cycle, then a low-latency slot, on profile 0
  const uint16_t first = env.model().last_job(0).first_frame;
  std::vector<int> onus;
  std::vector<int> allocs;
  free_plan_indices(port.plan, onus, allocs);
  CalPlan cal;
  for (int o = 0; o < 2; ++o) {
    OnuSpec onu;
    onu.onu = onus[o];
    onu.calendar = true;
    onu.report_alloc = static_cast<uint16_t>(allocs[o]);
    cal.onus.push_back(onu);
    AllocSpec a;
    a.index = allocs[o];
    a.onu = onu.onu;
    a.alloc_id = static_cast<uint16_t>(kAllocIdBase + o);
    a.maximum = 1;
    a.timing = o == 0 ? 1 : 2;
    cal.allocs.push_back(a);
    gd::CalEntry entry;
    entry.valid = true;
    entry.alloc = static_cast<uint16_t>(a.index);
    if (o == 0) {
      entry.interval = 1;
      entry.phase = static_cast<uint8_t>((first + 1) & 1);
      entry.fixed_size = 40;
      cal.fixed.push_back(a.index);
    } else {
      entry.default_size = 12;
      entry.max_size = 150;
      cal.low_latency.push_back({0, a.index, a.alloc_id, entry.default_size, entry.max_size});
    }
    cal.entries.push_back({o, entry});
  }
  apply_cal_plan(env, agent, 0, cal);
  env.commit(0);
  settle_commit(env, 0);

  // Slot anchors from the calendar rules, held to the model's calendar
  uint32_t region = 0;
  const std::vector<uint32_t> anchors = spill_anchors(cal, port.plan.setup.profile[0], region);
  const gd::Calendar& calendar = env.model().calendar(0);
  if (calendar.slots.size() != 2 || calendar.slots[1].anchor != anchors[1] || calendar.region != region) {
    rep().fatal("calendar of %zu slots, low-latency anchor %u and region %u in the model, %u and %u expected",
                calendar.slots.size(), calendar.slots.size() == 2 ? calendar.slots[1].anchor : 0, calendar.region,
                anchors[1], region);
  }
  const LowLatencyAlloc& low = cal.low_latency.front();
  rep().info("calendar region %u, low-latency slot at %u", region, anchors[1]);

  // Count the boundaries, and hint the first frame of the next cycle at each one
  static const uint16_t kSizes[] = {0, 150, 1, 77};
  uint64_t boundaries = 0;
  std::set<uint16_t> sizes;
  bool hinting = false;
  env.set_frame_hook([&](const FrameEvent& event) {
    if (event.port != 0 || !event.snapshot || !event.boundary) return;
    ++boundaries;
    if (!hinting) return;
    const uint16_t size = kSizes[boundaries % 4];
    agent.send(0, low.alloc_id, static_cast<uint16_t>(event.map_frame + 2), size);
    sizes.insert(size);
  });

  // The window starts at the calendar region end in the second frame of its cycle and runs s words on
  struct Round {
    const char* what;
    uint32_t spill;
    bool opens;
  };
  const Round rounds[] = {{"window ends where the low-latency slot starts", anchors[1], true},
                          {"window one word into the low-latency slot", anchors[1] + 1, false}};
  for (const Round& round : rounds) {
    const uint32_t words = kFrameWords10G - region + round.spill;
    rep().info("port 0: %s, windows of %u words every other frame, %u words into the next frame", round.what, words,
               round.spill);
    env.write(port_reg(0, kPortDiscovery), discovery_word(2, static_cast<uint16_t>(words)));
    env.commit(0);
    settle_commit(env, 0);
    hinting = true;
    run_frames(env, 2, "hints start");
    wait_quiet(env, 0);
    const uint32_t opened = env.read_checked(port_reg(0, kPortCntWinOpen));
    const uint32_t moved = env.read_checked(port_reg(0, kPortCntWinMoved));
    const uint32_t skipped = env.read_checked(port_reg(0, kPortCntWinSkip));
    const uint64_t spilled = env.framer(0).stats().spilled_windows;
    const uint64_t hinted = agent.figures().hinted_checked;
    const uint64_t start = boundaries;
    sizes.clear();
    env.wait_until([&] { return boundaries >= start + cycles; }, (2 * cycles + 2) * kNominalPeriod, "the boundaries");
    wait_quiet(env, 0);
    hinting = false;
    const uint64_t placed = boundaries - start;
    const uint32_t opened_now = env.read_checked(port_reg(0, kPortCntWinOpen)) - opened;
    const uint32_t moved_now = env.read_checked(port_reg(0, kPortCntWinMoved)) - moved;
    const uint32_t skipped_now = env.read_checked(port_reg(0, kPortCntWinSkip)) - skipped;
    const uint64_t spilled_now = env.framer(0).stats().spilled_windows - spilled;
    const uint64_t hinted_now = agent.figures().hinted_checked - hinted;
    rep().info("port 0: %llu boundaries, windows opened %u, moved %u, skipped %u, %llu seen running into the next "
               "frame, %llu hinted low-latency grants checked with %zu sizes", static_cast<unsigned long long>(placed),
               opened_now, moved_now, skipped_now, static_cast<unsigned long long>(spilled_now),
               static_cast<unsigned long long>(hinted_now), sizes.size());
    const uint64_t expect_open = round.opens ? placed : 0;
    if (opened_now != expect_open || moved_now != expect_open || skipped_now != placed - expect_open) {
      rep().error("port 0: %s: %llu windows placed should open and move %llu and skip %llu", round.what,
                  static_cast<unsigned long long>(placed), static_cast<unsigned long long>(expect_open),
                  static_cast<unsigned long long>(placed - expect_open));
    }
    if (round.opens ? spilled_now + 1 < placed : spilled_now != 0) {
      rep().error("port 0: %s: %llu windows seen running into the next frame", round.what,
                  static_cast<unsigned long long>(spilled_now));
    }
    if (hinted_now + 1 < placed || sizes.size() < std::min<uint64_t>(4, placed)) {
      rep().error("port 0: %s: %llu hinted grants checked in the frames after the windows", round.what,
                  static_cast<unsigned long long>(hinted_now));
    }
  }
  env.set_frame_hook(nullptr);
  env.run(2 * kNominalPeriod);
  agent.report();
  window_figures(env, 0);
  env.check_status(0);
  env.check_hint_registers();
  final_checks(env, {0});
}

// Ranging under traffic on two ports, with results of every kind and EQD_FIFO read by firmware
TB_TEST(test_ranging_traffic, "ranging_traffic", 807) {
  env.set_watchdog(80 * 2 * kNominalPeriod);
  env.reset();
  CalAgent agent(env);
  std::vector<WindowPort> ports;
  for (int p = 0; p < 2; ++p) {
    WindowShape shape;
    shape.cycle_code = p == 0 ? 0 : 2;
    shape.snapshot_offset = p == 0 ? 20000 : 9000;
    shape.onus = 32;
    shape.load = 1.5;
    shape.discovery_period = p == 0 ? 0 : 3;
    shape.window_words = 1500;
    ports.push_back(start_window_port(env, agent, p, shape));
  }
  env.start_sync(0, 100, kNominalPeriod);
  env.start_sync(1, 7100, kNominalPeriod);
  run_frames(env, 3, "lock");
  for (int p = 0; p < 2; ++p) settle_commit(env, p);

  // A full queue refuses the ninth request, and a request for a sleeping ONU is skipped
  std::vector<int> first;
  for (int i = 0; i < 9; ++i) first.push_back(ports[0].plan.onus[i].onu);
  range_quiet(env, 0, first);
  power_command(env, 1, ports[1].plan.onus[0].onu, 2);
  run_frames(env, 5, "ranging");
  range_quiet(env, 1, {ports[1].plan.onus[0].onu});
  uint32_t read_back = 0;
  for (int round = 0; round < 10; ++round) {
    for (int p = 0; p < 2; ++p) {
      const std::vector<OnuSpec>& onus = ports[p].plan.onus;
      std::vector<int> requests;
      for (size_t i = env.model().range_queue(p); i < 3; ++i) {
        const bool provisioned = env.rng().chance(0.8);
        requests.push_back(provisioned ? onus[env.rng().below(static_cast<uint32_t>(onus.size()))].onu
                                       : static_cast<int>(env.rng().below(kOnus)));
      }
      range_quiet(env, p, requests);
    }
    run_frames(env, 3, "ranging");
    for (int p = 0; p < 2; ++p) read_back += env.drain_eqd(p);
  }
  run_frames(env, 10, "ranging queue drain");
  for (int p = 0; p < 2; ++p) read_back += env.drain_eqd(p);
  rep().info("EQD_FIFO entries read %u", read_back);
  for (int p = 0; p < 2; ++p) {
    window_figures(env, p);
    ranging_figures(env, p);
  }
  if (read_back == 0) rep().error("no equalization delay was posted");
  final_checks(env, {0, 1});
}

// Ranging results that nobody reads fill EQD_FIFO: the delays still update and the posts are lost
TB_TEST(test_eqd_overflow, "eqd_overflow", 808) {
  env.set_watchdog(60 * 2 * kNominalPeriod);
  env.reset();
  CalAgent agent(env);
  WindowShape shape;
  shape.onus = 16;
  shape.discovery_period = 0;
  shape.window_words = 1000;
  const WindowPort port = start_window_port(env, agent, 0, shape);
  env.onus(0).set_ranging_errors(false);
  env.start_sync(0, 100, kNominalPeriod);
  run_frames(env, 3, "lock");
  settle_commit(env, 0);
  for (int round = 0; round < 2; ++round) {
    std::vector<int> requests;
    for (size_t i = 0; i < 7; ++i) requests.push_back(port.plan.onus[(7 * round + i) % port.plan.onus.size()].onu);
    range_quiet(env, 0, requests);
    run_frames(env, 8, "ranging without reads");
  }
  env.run(3 * kNominalPeriod);
  const uint32_t lost = env.read_checked(port_reg(0, kPortCntEqdLost));
  env.check_status(0);
  const uint32_t entries = env.drain_eqd(0);
  rep().info("CNT_EQD_LOST %u, %u entries read from EQD_FIFO", lost, entries);
  if (lost == 0 || entries != gd::kEqdFifoDepth) rep().error("EQD_FIFO did not overflow as expected");
  ranging_figures(env, 0);
  final_checks(env, {0});
}

// Ranging results that take the delays of four ONUs past the largest value and then below zero
TB_TEST(test_eqd_saturate, "eqd_saturate", 812) {
  env.set_watchdog(80 * 2 * kNominalPeriod);
  env.reset();
  CalAgent agent(env);
  WindowShape shape;
  shape.onus = 16;
  shape.discovery_period = 0;
  shape.window_words = 1000;
  const WindowPort port = start_window_port(env, agent, 0, shape);
  env.start_sync(0, 100, kNominalPeriod);
  run_frames(env, 3, "lock");
  settle_commit(env, 0);

  // Step every delay up three times and down three times, past each end of its range
  static const int32_t kSteps[] = {0x7FFFF, 0x7FFFF, 0x7FFFF, -0x80000, -0x80000, -0x80000};
  std::vector<int> onus;
  for (int i = 0; i < 4; ++i) onus.push_back(port.plan.onus[i].onu);
  uint32_t entries = 0;
  for (int32_t step : kSteps) {
    env.onus(0).set_ranging_offset(step);
    range_quiet(env, 0, onus);
    run_frames(env, 6, "ranging with one offset");
    entries += env.drain_eqd(0);
    rep().info("offset %d: %u EQD_FIFO entries read so far", step, entries);
  }
  env.onus(0).set_ranging_offset(std::nullopt);
  ranging_figures(env, 0);
  const uint32_t expected = static_cast<uint32_t>(onus.size() * std::size(kSteps));
  if (entries != expected) rep().error("%u EQD_FIFO entries read, %u ranging results sent", entries, expected);
  final_checks(env, {0});
}

// Two copies of a ranging result back to back on rpt, so that the second reaches the delay table in
// the cycle after the first one's write: the first is applied and the second is dropped and counted
TB_TEST(test_eqd_back_to_back, "eqd_back_to_back", 813) {
  const int rounds = static_cast<int>(scaled(4, args));
  env.set_watchdog((8 * rounds + 20) * 2 * kNominalPeriod);
  env.reset();
  PlanShape plan_shape;
  plan_shape.onus = 8;
  plan_shape.load = 1.2;
  const PortPlan plan = make_plan(env.rng(), plan_shape);
  env.write(port_reg(0, kPortDiscovery), discovery_word(0, 1000));
  apply_plan(env, 0, plan);
  env.onus(0).set_ranging_errors(false);
  env.start_sync(0, 100, kNominalPeriod);
  run_frames(env, 3, "lock");
  settle_commit(env, 0);

  // Send both copies as soon as the map with the ranging grant has been taken
  int target = -1;
  uint64_t pairs = 0;
  env.rpt(0).set_gap_prob(0.0);
  env.set_map_hook([&](int port, const std::vector<uint64_t>& beats) {
    if (port != 0 || target < 0 || beats.empty() || bits(beats[0], 63, 60) != kDescHeader) return;
    for (size_t b = 1; b < beats.size(); ++b) {
      const GrantDesc grant = decode_grant(beats[b]);
      if (bits(beats[b], 63, 60) != kDescGrant || grant.kind != 3 || (grant.tag & kWindowRangingBit) == 0) continue;
      if (static_cast<int>(grant.onu) != target) continue;
      const uint64_t result = encode_ranging(grant.onu, static_cast<uint32_t>(bits(beats[0], 55, 40)),
                                             static_cast<int32_t>(env.rng().below(2000)) + 1);
      env.rpt(0).push_front(result);
      env.rpt(0).push_front(result);
      target = -1;
      ++pairs;
    }
  });
  for (int round = 0; round < rounds; ++round) {
    const int onu = plan.onus[round].onu;
    range_quiet(env, 0, {onu});
    target = onu;
    env.wait_until([&] { return target < 0; }, 4 * kNominalPeriod, "the map with the ranging grant");
    run_frames(env, 2, "ranging results");
    const uint32_t entries = env.drain_eqd(0);
    rep().info("round %d: ONU %d ranged, delay now %u, %u EQD_FIFO entries read, CNT_RANGING %u", round, onu,
               env.model().eqd(0, onu), entries, env.read_checked(port_reg(0, kPortCntRanging)));
  }
  env.set_map_hook(nullptr);
  env.rpt(0).set_gap_prob(0.3);
  ranging_figures(env, 0);
  const gd::PortCounters& counters = env.model().counters(0);
  const uint64_t expected = static_cast<uint64_t>(rounds);
  if (pairs != expected || counters.eqd_posted != expected || counters.ranging < expected) {
    rep().error("%llu pairs sent, the model posted %llu delays and dropped %llu results, expected %d and at least %d",
                static_cast<unsigned long long>(pairs), static_cast<unsigned long long>(counters.eqd_posted),
                static_cast<unsigned long long>(counters.ranging), rounds, rounds);
  }
  final_checks(env, {0});
}

// A running port with windows is turned off by a commit and on again at another rate. While it is
// off it emits no map, opens no window, and drops records, ranging results and wakes.
TB_TEST(test_port_off_on, "port_off_on", 814) {
  env.set_watchdog(60 * 2 * kNominalPeriod);
  env.reset();
  CalAgent agent(env);
  WindowShape shape;
  shape.cycle_code = 1;
  shape.onus = 16;
  shape.discovery_period = 3;
  shape.window_words = 3000;
  WindowPort port = lock_window_port(env, agent, shape);
  const std::vector<OnuSpec>& onus = port.plan.onus;
  range_quiet(env, 0, {onus[0].onu, onus[1].onu});
  run_frames(env, 3, "windows at 10G");
  env.drain_eqd(0);

  // Turn the port off at its next boundary
  rep().info("port 0: turning the rate off");
  env.write(port_reg(0, kPortCtrl), 0);
  env.commit(0);
  settle_commit(env, 0);
  const uint64_t maps = env.framer(0).stats().maps;
  const uint32_t windows = env.read_checked(port_reg(0, kPortCntWinOpen));
  run_frames(env, 1, "port off");

  // Records, a ranging result for the last ranged ONU, a wake and a ranging request while off
  wait_quiet(env, 0);
  for (const AllocSpec& a : port.plan.allocs) {
    RecordDesc r;
    r.report_valid = true;
    r.tag = (static_cast<uint32_t>(env.model().est(0, a.index).gen) << 10) | static_cast<uint32_t>(a.index);
    r.frame = env.timer(0).frame();
    r.occupancy = 3000;
    r.used = 10;
    env.rpt(0).push(encode_record(r));
  }
  env.rpt(0).push(encode_ranging(static_cast<uint32_t>(onus[1].onu), env.timer(0).frame(), 100));
  env.wake().push(wake_beat(0, onus[2].onu));
  range(env, 0, onus[3].onu);
  run_frames(env, 2, "port off");
  const uint64_t off_maps = env.framer(0).stats().maps - maps;
  const uint32_t off_windows = env.read_checked(port_reg(0, kPortCntWinOpen)) - windows;
  rep().info("port 0 off: %llu maps, %u windows, CNT_BAD_TAG %u, CNT_RANGING %u, WAKE_DROP %u",
             static_cast<unsigned long long>(off_maps), off_windows, env.read_checked(port_reg(0, kPortCntBadTag)),
             env.read_checked(port_reg(0, kPortCntRanging)), env.read_checked(kRegWakeDrop));
  if (off_maps != 0 || off_windows != 0) rep().error("port 0 sent maps or opened windows while off");

  // On again at 2.5G and N = 4, where the queued request gets its window
  rep().info("port 0: turning the rate on at 2.5G");
  env.write(port_reg(0, kPortCtrl), 1 | (2u << 4));
  env.commit(0);
  settle_commit(env, 0);
  run_frames(env, scaled(8, args), "windows at 2.5G");
  env.drain_eqd(0);
  window_figures(env, 0);
  ranging_figures(env, 0);
  if (env.framer(0).stats().maps == maps) rep().error("port 0 sent no map after it was turned on");
  env.check_hint_registers();
  final_checks(env, {0});
}

// Discovery and ranging windows at 2.5G and N = 1 that are longer than two frames are skipped, and
// the skipped ranging request stays at the head of its queue. Shorter windows then open, and a
// shorter discovery period and then none are committed while the countdown runs.
TB_TEST(test_window_rules, "window_rules", 815) {
  env.set_watchdog(60 * 2 * kNominalPeriod);
  env.reset();
  CalAgent agent(env);
  WindowShape shape;
  shape.rate = 1;
  shape.onus = 8;
  shape.load = 1.0;
  shape.discovery_period = 1;
  shape.window_words = 30000;
  WindowPort port = lock_window_port(env, agent, shape);
  const std::vector<OnuSpec>& onus = port.plan.onus;

  // Every window runs more than a frame past the next frame start, so none fits
  range_quiet(env, 0, {onus[0].onu});
  run_frames(env, 3, "windows that fit nowhere");
  const uint32_t skipped = env.read_checked(port_reg(0, kPortCntWinSkip));
  rep().info("port 0: CNT_WIN_SKIP %u, ranging queue %zu", skipped, env.model().range_queue(0));
  if (skipped < 4 || env.model().range_queue(0) != 1) rep().error("the long windows were not skipped as expected");

  // Windows that fit, discovery every 5 frames, then every 2 frames while the countdown is above 1
  rep().info("port 0: windows of 2000 words, discovery every 5 frames");
  commit_discovery(env, 5, 2000);
  run_frames(env, 3, "discovery every 5 frames");
  rep().info("port 0: discovery every 2 frames");
  commit_discovery(env, 2, 2000);
  run_frames(env, 4, "discovery every 2 frames");

  // Ranging alone with the discovery period at 0
  rep().info("port 0: discovery off, ranging only");
  commit_discovery(env, 0, 2000);
  range_quiet(env, 0, {onus[1].onu, onus[2].onu});
  run_frames(env, 3, "ranging only");
  env.drain_eqd(0);
  window_figures(env, 0);
  ranging_figures(env, 0);
  if (env.model().range_queue(0) != 0) rep().error("the ranging queue did not drain");
  final_checks(env, {0});
}

// Reset in mid-traffic with a window open, then a register access in the first cycle after reset ends
TB_TEST(test_reset_window, "reset_window", 809) {
  env.set_watchdog(60 * 2 * kNominalPeriod);
  env.reset();
  {
    CalAgent agent(env);
    WindowShape shape;
    shape.cycle_code = 1;
    shape.onus = 32;
    shape.window_words = 40000;
    start_window_port(env, agent, 0, shape);
    env.start_sync(0, 100, kNominalPeriod);
    run_frames(env, 3, "lock");
    settle_commit(env, 0);
    run_frames(env, 3, "windows");
    env.wait_until([&] { return env.model().window(0, 0).valid && env.timer(0).count() > 30000; },
                   4 * kNominalPeriod, "a frame with a window open");
    rep().info("reset in frame %u at count %u, window at %u of %u words", env.timer(0).frame(), env.timer(0).count(),
               env.model().window(0, 0).start, env.model().window(0, 0).length);
  }
  env.assert_reset();
  env.run(6);
  fast_axil(env);
  AxilOpPtr op = env.axil().post_read(port_reg(0, kPortCntWinOpen));
  env.release_reset();
  env.wait_until([&] { return op->done || op->aborted; }, 4000, "the access after reset");
  const uint64_t first = env.release_cycle() + kResetSyncCycles + kInitSweep - 1;
  rep().info("read offered from release accepted %llu cycles after release, data 0x%08x resp %u",
             static_cast<unsigned long long>(op->addr_cycle - env.release_cycle()), op->rdata, op->resp);
  if (op->addr_cycle < first || op->addr_cycle > first + 2 || op->rdata != 0 || op->resp != kRespOkay) {
    rep().error("the first access after reset was not taken at the end of the sweep with CNT_WIN_OPEN 0");
  }
  normal_axil(env);
  env.wait_init();

  // The port starts over and opens windows again
  CalAgent agent(env);
  WindowShape shape;
  shape.cycle_code = 0;
  shape.window_words = 20000;
  lock_window_port(env, agent, shape, 300);
  run_frames(env, 6, "windows after reset");
  window_figures(env, 0);
  if (env.framer(0).stats().windows == 0) rep().error("no window after reset");
  final_checks(env, {0});
}

// A rate switch committed while a window runs into the next cycle waits for the boundary after it
TB_TEST(test_rate_switch_window, "rate_switch_window", 810) {
  env.set_watchdog(40 * 2 * kNominalPeriod);
  env.reset();
  CalAgent agent(env);
  WindowShape shape;
  shape.discovery_period = 2;
  shape.window_words = 40000;
  const WindowPort port = lock_window_port(env, agent, shape);
  wait_spill_into_next_cycle(env, 0, 8);
  env.write(port_reg(0, kPortCtrl), 1 | (1u << 4));
  env.write(port_reg(0, kPortDiscovery), discovery_word(1, 9000));
  env.commit(0);
  const uint32_t commit = settle_commit(env, 0);
  const uint64_t held = env.held_commits(0);
  rep().info("COMMIT 0x%08x after %llu held boundaries, rate now %u", commit, static_cast<unsigned long long>(held),
             env.model().active_cfg(0).rate);
  if (held != 1 || env.model().active_cfg(0).rate != 1) rep().error("the rate switch was not held for one boundary");
  run_frames(env, 8, "windows at 2.5G");
  window_figures(env, 0);
  (void)port;
  final_checks(env, {0});
}

// The model's own maps with windows, held to the framer's layout and window checkers without the
// design: random rates, cycle lengths, profiles, calendars, demand, wakes, windows, ranging and commits
TB_TEST(test_window_model_check, "window_model_check", 811) {
  (void)env;
  const int seeds = static_cast<int>(scaled(24, args));
  uint64_t maps = 0;
  uint64_t windows = 0;
  uint64_t spills = 0;
  uint64_t held = 0;
  for (int seed = 1; seed <= seeds; ++seed) {
    Rng rng(args.seed * 1000 + static_cast<uint64_t>(seed));
    gd::Model model(kPorts, kOnus, kAllocs);
    Framer framer(0, model);
    uint64_t cycle = 10;
    auto write = [&](uint16_t addr, uint32_t data) { model.reg_write(addr, data, cycle++); };
    auto table = [&](int kind, int index, const EntryWords& words) {
      for (int i = 0; i < 4; ++i) write(static_cast<uint16_t>(kRegTblData0 + 4 * i), words[i]);
      write(kRegTblSel, static_cast<uint32_t>(kind) | (static_cast<uint32_t>(index) << 16));
      write(kRegTblCmd, 2);
    };
    const uint8_t rate = static_cast<uint8_t>(rng.range(1, 2));
    const uint32_t frame_words = frame_words_of(rate);
    write(port_reg(0, kPortCtrl), rate | (rng.below(3) << 4));
    for (int i = 0; i < 3; ++i) {
      write(port_reg(0, static_cast<uint16_t>(kPortProfile0 + 4 * i)),
            rng.range(4, 16) | (rng.range(8, 24) << 8) | (rng.below(2) << 16));
    }
    const uint32_t report_words = rng.range(2, 8);
    write(port_reg(0, kPortReport), (seed % 4 == 0 ? 0 : report_words) | ((1u + static_cast<uint32_t>(seed) % 12) << 8));
    const uint32_t length = std::min<uint32_t>(0xFFFF, rng.range(100, frame_words * 8 / 5));
    write(port_reg(0, kPortDiscovery), discovery_word(static_cast<uint16_t>(rng.range(1, 4)), static_cast<uint16_t>(length)));

    // Two calendar ONUs, periodic entries only in every other seed
    for (int c = 0; c < 2; ++c) {
      OnuFields onu;
      onu.calendar = true;
      onu.profile = rng.below(3);
      onu.report_alloc = static_cast<uint32_t>(900 + c);
      table(1, c, onu_words(onu));
      for (int e = 0; e < 2; ++e) {
        const int index = 910 + 2 * c + e;
        const bool low = seed % 2 == 0 && e == 1;
        SlaFields sla;
        sla.onu = static_cast<uint32_t>(c);
        sla.alloc_id = static_cast<uint32_t>(index);
        sla.timing = low ? 2 : 1;
        table(0, index, sla_words(sla));
        gd::CalEntry cal;
        cal.valid = true;
        cal.alloc = static_cast<uint16_t>(index);
        cal.interval = static_cast<uint8_t>(low ? 0 : seed % 2 == 0 ? rng.below(3) : rng.range(1, 3));
        cal.phase = static_cast<uint8_t>(rng.below(1u << cal.interval));
        cal.fixed_size = static_cast<uint16_t>(rng.range(8, 60));
        cal.max_size = static_cast<uint16_t>(rng.range(20, 200));
        cal.default_size = static_cast<uint16_t>(rng.below(cal.max_size));
        uint32_t words[4];
        cal.encode(words);
        table(2, 2 * c + e, {words[0], words[1], words[2], words[3]});
      }
    }

    // Dynamic ONUs with one best-effort alloc each
    const int dynamic = rng.range(2, 30);
    for (int d = 0; d < dynamic; ++d) {
      OnuFields onu;
      onu.profile = rng.below(3);
      onu.report_alloc = static_cast<uint32_t>(d);
      onu.sleep = rng.range(1, 3);
      onu.aware = rng.range(1, 2);
      table(1, 10 + d, onu_words(onu));
      SlaFields sla;
      sla.onu = static_cast<uint32_t>(10 + d);
      sla.alloc_id = static_cast<uint32_t>(d);
      sla.elig = 2;
      sla.weight = rng.range(1, 255);
      sla.assured = rng.below(200);
      sla.maximum = 20000;
      table(0, d, sla_words(sla));
    }
    write(port_reg(0, kPortCommit), 1);

    uint64_t opened = 0;
    for (uint16_t frame = 1; frame <= 48; ++frame) {
      // Demand, sleep commands, wakes, ranging requests and now and then a commit
      for (int d = 0; d < dynamic; ++d) {
        RecordDesc record;
        record.report_valid = true;
        record.tag = (static_cast<uint32_t>(model.est(0, d).gen) << 10) | static_cast<uint32_t>(d);
        record.frame = frame - 1u;
        record.occupancy = rng.below(frame_words / 2);
        model.rpt_accepted(0, encode_record(record), cycle++);
        if (rng.chance(0.05)) write(port_reg(0, kPortPwrCmd), static_cast<uint32_t>(10 + d) | (2u << 8));
        if (rng.chance(0.08)) model.wake_accepted(wake_beat(0, 10 + d), cycle++);
      }
      if (rng.chance(0.3) && model.range_queue(0) < 8) write(port_reg(0, kPortRangeCmd), rng.below(kOnus));
      if (rng.chance(0.15)) write(port_reg(0, kPortCommit), 1);
      cycle += 1000;
      const gd::SnapInfo info = model.snapshot(0, cycle, frame);
      held += info.commit_held;
      spills += model.window_carry(0) > 0;
      cycle += 10;
      if (!info.map) continue;
      ExpectedMap map;
      map.frame = frame;
      map.beats = model.expected_map(0, frame);
      map.cfg = model.active_cfg(0);
      map.info = model.map_info(0, frame);
      framer.check_layout(map.beats, map);
      opened += map.info.window.valid;
      ++maps;
    }
    windows += opened;
    if (opened != model.counters(0).win_open) {
      rep().error("seed %d: %llu window grants in the maps, CNT_WIN_OPEN %llu", seed,
                  static_cast<unsigned long long>(opened),
                  static_cast<unsigned long long>(model.counters(0).win_open));
    }
  }
  rep().info("%d seeds, %llu maps, %llu windows, %llu cycles with a window into the next cycle, %llu commits held",
             seeds, static_cast<unsigned long long>(maps), static_cast<unsigned long long>(windows),
             static_cast<unsigned long long>(spills), static_cast<unsigned long long>(held));
  if (windows == 0 || held == 0) rep().error("the model runs opened no window or held no commit");
}

}  // namespace tb
