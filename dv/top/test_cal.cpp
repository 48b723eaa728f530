// Calendar and hint tests

#include <algorithm>
#include <set>

#include "tb_cal.h"
#include "tb_plan.h"
#include "tb_report.h"
#include "tb_test.h"

namespace tb {

namespace {

constexpr uint32_t kJitterTarget = 256;

// Small port with a few dynamic allocs and one calendar plan
struct SmallPort {
  PortPlan dynamic;
  CalPlan calendar;
};

SmallPort small_port(Env& env, CalAgent& agent, int port, uint16_t offset, const CalShape& shape,
                     uint8_t rate = 2) {
  SmallPort result;
  PlanShape plan_shape;
  plan_shape.onus = 4;
  plan_shape.allocs_per_onu = 2;
  plan_shape.rate = rate;
  plan_shape.snapshot_offset = offset;
  plan_shape.load = 0.6;
  result.dynamic = make_plan(env.rng(), plan_shape);
  result.calendar = make_cal_plan(env.rng(), port, result.dynamic, shape);
  apply_cal_plan(env, agent, port, result.calendar);
  apply_plan(env, port, result.dynamic);
  return result;
}

// Small calendar port 0 that has locked and applied its first commit
SmallPort lock_small_port(Env& env, CalAgent& agent, uint16_t offset, const CalShape& shape = CalShape()) {
  SmallPort port = small_port(env, agent, 0, offset, shape);
  env.start_sync(0, 100, kNominalPeriod);
  run_frames(env, 3, "lock");
  settle_commit(env, 0);
  return port;
}

// Wait for a frame of a port to reach a frame count
void wait_count(Env& env, int port, uint32_t count) {
  const uint16_t start = env.timer(port).frame();
  env.wait_until([&] { return env.timer(port).frame() != start; }, 2 * kNominalPeriod, "a frame start");
  env.wait_until([&] { return env.timer(port).count() >= count; }, 2 * kNominalPeriod, "a frame count");
}

void check_jitter(const CalAgent& agent) {
  if (agent.figures().max_jitter > kJitterTarget) {
    rep().error("a fixed-interval alloc moved by %u words between due frames, above %u",
                agent.figures().max_jitter, kJitterTarget);
  }
}

void check_early_share(const CalAgent& agent) {
  const CalFigures& f = agent.figures();
  if (f.early_seen != f.early) {
    rep().error("%llu of %llu hints sent 2 or more frames ahead did not appear in their frame",
                static_cast<unsigned long long>(f.early - f.early_seen), static_cast<unsigned long long>(f.early));
  }
}

void cal_final_checks(Env& env, const CalAgent& agent, const std::vector<int>& ports) {
  env.wait_until([&] { return env.hint().pending() == 0; }, 4 * kNominalPeriod, "the hint queue to drain");
  env.run(kNominalPeriod);
  agent.report();
  check_jitter(agent);
  check_early_share(agent);
  env.check_hint_registers();
  final_checks(env, ports);
}

// Four ports at 10G with full tables, overloaded, calendar ONUs with fixed-interval and low-latency
// allocs, and hints 1 to 20 frames ahead
void fronthaul(Env& env, const TestArgs& args, uint64_t frames) {
  env.set_watchdog((frames + 40) * 2 * kNominalPeriod);
  env.reset();
  CalAgent agent(env);
  static const uint16_t kOffsets[kMaxPorts] = {0, 20000, 12000, 30000};
  static const uint8_t kCycles[kMaxPorts] = {0, 1, 0, 2};
  for (int p = 0; p < kPorts; ++p) {
    PlanShape shape;
    shape.onus = 240;
    shape.allocs_per_onu = 4;
    shape.cycle_code = kCycles[p];
    shape.snapshot_offset = kOffsets[p];
    shape.load = 1.6;
    PortPlan plan = make_plan(env.rng(), shape);
    CalShape cal_shape;
    cal_shape.onus = 16;
    cal_shape.entries_per_onu = 4;
    const CalPlan cal = make_cal_plan(env.rng(), p, plan, cal_shape);
    rep().info("port %d: %zu dynamic ONUs, %zu dynamic allocs, %zu calendar ONUs, %zu calendar entries, "
               "%zu low-latency", p, plan.onus.size(), plan.allocs.size(), cal.onus.size(),
               cal.entries.size(), cal.low_latency.size());
    apply_cal_plan(env, agent, p, cal);
    apply_plan(env, p, plan);
  }
  for (int p = 0; p < kPorts; ++p) env.start_sync(p, 100 + 13001 * p, kNominalPeriod);
  run_frames(env, 3, "lock and commit");
  for (int p = 0; p < kPorts; ++p) {
    const uint32_t commit = settle_commit(env, p);
    rep().info("port %d: COMMIT 0x%08x, calendar region %u words", p, commit, env.model().calendar(p).region);
    if (commit & 2) rep().error("port %d: commit refused with reason %u", p, (commit >> 4) & 0xF);
  }

  HintTraffic traffic;
  traffic.per_frame = 40;
  traffic.min_ahead = 1;
  traffic.max_ahead = 20;
  agent.set_traffic(traffic);
  env.hint().set_gap_prob(0.3);
  run_frames(env, frames, "fronthaul");
  agent.set_traffic(HintTraffic());
  cal_final_checks(env, agent, {0, 1, 2, 3});
  (void)args;
}

}  // namespace

TB_TEST(test_uc4_fronthaul, "uc4_fronthaul", 601) { fronthaul(env, args, scaled(200, args)); }

TB_TEST(test_uc4_fronthaul_short, "uc4_fronthaul_short", 602) { fronthaul(env, args, scaled(12, args)); }

// Enable activity and table reads with 16 calendar ONUs and about 32 active dynamic allocs per port
TB_TEST(test_activity_calendar, "activity_calendar", 603) {
  const uint64_t frames = scaled(16, args);
  env.set_watchdog((frames + 40) * 2 * kNominalPeriod);
  env.reset();
  CalAgent agent(env);
  int active = 0;
  for (int p = 0; p < kPorts; ++p) {
    PlanShape shape;
    shape.onus = 240;
    shape.allocs_per_onu = 4;
    shape.snapshot_offset = static_cast<uint16_t>(10000 + 5000 * p);
    PortPlan plan = make_plan(env.rng(), shape);
    plan.setup.poll_log2 = 7;
    plan.setup.poll_words = 4;

    // Give traffic to every 32nd alloc only, and keep fixed words off the others
    for (AllocSpec& a : plan.allocs) {
      const bool on = (a.index % 32 == 0);
      a.rate = on ? 300 : 0;
      if (!on) a.fixed = 0;
      active += on ? 1 : 0;
    }
    CalShape cal_shape;
    cal_shape.onus = 16;
    cal_shape.entries_per_onu = 4;
    const CalPlan cal = make_cal_plan(env.rng(), p, plan, cal_shape);
    rep().info("port %d: %zu calendar ONUs, %zu calendar entries, %zu low-latency", p, cal.onus.size(),
               cal.entries.size(), cal.low_latency.size());
    apply_cal_plan(env, agent, p, cal);
    apply_plan(env, p, plan);
  }
  for (int p = 0; p < kPorts; ++p) env.start_sync(p, 100 + 13001 * p, kNominalPeriod);
  run_frames(env, 8, "warm-up");
  for (int p = 0; p < kPorts; ++p) {
    const uint32_t commit = settle_commit(env, p);
    if (commit & 2) rep().error("port %d: commit refused with reason %u", p, (commit >> 4) & 0xF);
  }
  rep().info("%d active dynamic allocs over %d ports", active, kPorts);
  measure_activity(env, frames, static_cast<double>(active));
  cal_final_checks(env, agent, {0, 1, 2, 3});
}

// A stored hint whose alloc a commit deletes or moves is dropped as stale at use
TB_TEST(test_dr5_hint_stale, "dr5_hint_stale", 611) {
  (void)args;
  env.set_watchdog(60 * 2 * kNominalPeriod);
  env.reset();
  CalAgent agent(env);
  CalShape shape;
  shape.onus = 2;
  const SmallPort port = lock_small_port(env, agent, 20000, shape);
  env.write(kRegIrqGlbEn, 0xFF);

  // Hints for both low-latency allocs 10 frames ahead
  const LowLatencyAlloc deleted = port.calendar.low_latency.at(0);
  const LowLatencyAlloc moved = port.calendar.low_latency.at(1);
  const uint16_t target = static_cast<uint16_t>(agent.frame_now(0) + 10);
  agent.send(0, deleted.alloc_id, target, deleted.max_size);
  agent.send(0, moved.alloc_id, target, moved.max_size);
  env.run(1000);
  rep().info("hints for frame %u stored for alloc-IDs %u and %u", target, deleted.alloc_id, moved.alloc_id);

  // Delete one alloc and give the other a new alloc-ID, then commit before the target frame
  env.delete_alloc(0, deleted.index);
  agent.clear_low_latency(0, deleted.index);
  AllocSpec again;
  again.index = moved.index;
  again.onu = env.model().est(0, moved.index).sla.onu;
  again.alloc_id = static_cast<uint16_t>(moved.alloc_id + 1000);
  again.maximum = 1;
  again.timing = 2;
  env.provision_alloc(0, again);
  agent.clear_low_latency(0, moved.index);
  agent.add_low_latency({0, moved.index, again.alloc_id, moved.default_size, moved.max_size});
  env.commit(0);
  settle_commit(env, 0);
  const uint16_t now = agent.frame_now(0);
  if (static_cast<uint16_t>(target - now) >= 0x8000 || target == now) {
    rep().error("the commit applied in frame %u, not before the target frame %u", now, target);
  }
  env.wait_until([&] { return static_cast<uint16_t>(agent.frame_now(0) - target) < 0x8000 &&
                              agent.frame_now(0) != target; }, 16 * kNominalPeriod, "the target frame");
  run_frames(env, 2, "after the target frame");

  const uint32_t stale = env.read_checked(kRegHintStale);
  const uint32_t global = env.read_checked(kRegIrqGlb);
  rep().info("HINT_STALE %u, IRQ_GLB 0x%02x, model stale %llu", stale, global,
             static_cast<unsigned long long>(env.model().global().hint[gd::kHintStale]));
  if (env.model().global().hint[gd::kHintStale] != 2) {
    rep().error("the model counted %llu stale hints, the stimulus makes 2",
                static_cast<unsigned long long>(env.model().global().hint[gd::kHintStale]));
  }
  if (stale != 2 || !(global & (1u << gd::kHintStale))) rep().error("stale hints not counted and raised");
  cal_final_checks(env, agent, {0});
}

// Commits refused for reasons 1 and 2, then start variation over hints of every size and mixed intervals
TB_TEST(test_dr11_commit_refused, "dr11_commit_refused", 612) {
  env.set_watchdog(120 * 2 * kNominalPeriod);
  env.reset();
  CalAgent agent(env);
  env.write(kRegIrqEnable, 0xFFFFFFFF);
  CalShape shape;
  shape.onus = 6;
  shape.entries_per_onu = 8;
  shape.max_low_latency = 150;
  SmallPort port = small_port(env, agent, 0, 16000, shape, 1);
  env.start_sync(0, 100, kNominalPeriod);
  run_frames(env, 2, "lock");
  const uint32_t applied = settle_commit(env, 0) >> 16;
  rep().info("first commit: %u applied, region %u words", applied, env.model().calendar(0).region);

  // Reason 1: a constant entry that does not fit the 2.5G frame
  const auto& big = port.calendar.entries.front();
  gd::CalEntry huge = big.second;
  huge.fixed_size = static_cast<uint16_t>(kFrameWords2G5);
  env.calendar_write(0, big.first, huge);
  env.commit(0);
  uint32_t commit = settle_commit(env, 0);
  uint32_t status = env.read(port_reg(0, kPortStatus));
  rep().info("reason 1: COMMIT 0x%08x, STATUS 0x%05x, IRQ_STATUS 0x%08x, CNT_REFUSED %u", commit, status,
             env.read(kRegIrqStatus), env.read_checked(port_reg(0, kPortCntRefused)));
  if ((commit & 0xF2) != 0x12 || (commit >> 16) != applied) {
    rep().error("COMMIT 0x%08x, expected refusal reason 1 and %u applied", commit, applied);
  }
  env.read_checked(port_reg(0, kPortCommit));
  env.check_status(0);
  env.check_irq();

  // Reason 2: a wide periodic entry first in a slot of four periodic entries
  env.calendar_write(0, big.first, big.second);
  for (const auto& e : port.calendar.entries) {
    if (e.second.interval > 0) {
      gd::CalEntry wide = e.second;
      wide.fixed_size = 300;
      wide.interval = 1;
      wide.phase = 0;
      env.calendar_write(0, e.first, wide);
      break;
    }
  }
  env.commit(0);
  commit = settle_commit(env, 0);
  rep().info("reason 2: COMMIT 0x%08x, CNT_REFUSED %u", commit, env.read_checked(port_reg(0, kPortCntRefused)));
  if ((commit & 0xF2) != 0x22 || (commit >> 16) != applied) {
    rep().error("COMMIT 0x%08x, expected refusal reason 2 and %u applied", commit, applied);
  }
  env.read_checked(port_reg(0, kPortCommit));
  env.check_status(0);

  // Restore the plan and commit it
  for (const auto& e : port.calendar.entries) {
    if (e.second.interval > 0) {
      env.calendar_write(0, e.first, e.second);
      break;
    }
  }
  env.commit(0);
  commit = settle_commit(env, 0);
  rep().info("restored: COMMIT 0x%08x, region %u words", commit, env.model().calendar(0).region);
  if (commit & 2) rep().error("the restored plan was refused with reason %u", (commit >> 4) & 0xF);
  env.check_irq();

  // Hints of every size from 0 to the maximum, with random ahead
  HintTraffic traffic;
  traffic.per_frame = 60;
  traffic.min_ahead = 1;
  traffic.max_ahead = 16;
  traffic.zero_prob = 0.1;
  traffic.oversize_prob = 0;
  agent.set_traffic(traffic);
  run_frames(env, scaled(40, args), "mixed intervals");
  agent.set_traffic(HintTraffic());
  if (agent.figures().jitter_samples == 0) rep().error("no fixed-interval start was measured");
  cal_final_checks(env, agent, {0});
}

// Hints 2 to 16 frames ahead all appear, one 17 ahead is refused as too far
TB_TEST(test_dr16_hint_horizon, "dr16_hint_horizon", 616) {
  const uint64_t rounds = scaled(6, args);
  env.set_watchdog((rounds * 3 + 40) * 2 * kNominalPeriod);
  env.reset();
  CalAgent agent(env);
  CalShape shape;
  shape.onus = 6;
  shape.entries_per_onu = 4;
  const SmallPort port = lock_small_port(env, agent, 0, shape);

  const std::vector<LowLatencyAlloc>& ll = port.calendar.low_latency;
  uint64_t far = 0;
  for (uint64_t round = 0; round < rounds; ++round) {
    wait_count(env, 0, 1000 + 7000 * static_cast<uint32_t>(round % 6));
    const uint16_t n = agent.frame_now(0);
    const LowLatencyAlloc& a = ll[round % ll.size()];
    for (int ahead = 2; ahead <= 17; ++ahead) {
      agent.send(0, a.alloc_id, static_cast<uint16_t>(n + ahead), static_cast<uint16_t>(env.rng().range(0, a.max_size)));
    }
    ++far;
    env.wait_until([&] { return env.hint().pending() == 0; }, 2000, "the hints of the round");
    if (agent.frame_now(0) != n) rep().error("round %llu: the hints left frame %u", static_cast<unsigned long long>(round), n);
    rep().info("round %llu: 16 hints for alloc-ID %u in frame %u at count %u", static_cast<unsigned long long>(round),
               a.alloc_id, n, env.timer(0).count());
  }
  run_frames(env, 18, "horizon");
  const uint32_t far_seen = env.read_checked(kRegHintFar);
  rep().info("HINT_FAR %u, %llu hints sent 17 frames ahead", far_seen, static_cast<unsigned long long>(far));
  if (far_seen != far) rep().error("HINT_FAR %u, expected %llu", far_seen, static_cast<unsigned long long>(far));
  const uint64_t checked = agent.figures().early + agent.figures().replaced;
  if (checked != 15 * rounds) {
    rep().error("%llu hints 2 to 16 frames ahead were checked in their frame or replaced, expected %llu",
                static_cast<unsigned long long>(checked), static_cast<unsigned long long>(15 * rounds));
  }
  cal_final_checks(env, agent, {0});
}

// Two hints for one alloc and frame: the later accepted one wins
TB_TEST(test_hint_two_same, "hint_two_same", 621) {
  const uint64_t rounds = scaled(6, args);
  env.set_watchdog((rounds * 2 + 40) * 2 * kNominalPeriod);
  env.reset();
  CalAgent agent(env);
  const SmallPort port = lock_small_port(env, agent, 18000);
  const LowLatencyAlloc& a = port.calendar.low_latency.at(0);
  for (uint64_t round = 0; round < rounds; ++round) {
    const uint16_t target = static_cast<uint16_t>(agent.frame_now(0) + 3);
    const uint16_t first = static_cast<uint16_t>(env.rng().range(1, a.max_size));
    const uint16_t second = static_cast<uint16_t>(round % 3 == 2 ? 0 : env.rng().range(1, a.max_size));
    agent.send(0, a.alloc_id, target, first);
    if (round & 1) env.run(env.rng().range(1, 20000));
    agent.send(0, a.alloc_id, target, second);
    rep().info("round %llu: frame %u hinted %u, then %u", static_cast<unsigned long long>(round), target, first, second);
    run_frames(env, 2, "two hints");
  }
  run_frames(env, 3, "drain");
  if (agent.figures().replaced < rounds) {
    rep().error("%llu hints replaced an earlier one, expected %llu",
                static_cast<unsigned long long>(agent.figures().replaced), static_cast<unsigned long long>(rounds));
  }
  cal_final_checks(env, agent, {0});
}

// Hints for the next frame accepted in the cycles S-1, S and S+1 around its snapshot
TB_TEST(test_hint_snapshot_edges, "hint_snapshot_edges", 622) {
  const uint64_t rounds = scaled(6, args);
  env.set_watchdog((rounds * 2 + 40) * 2 * kNominalPeriod);
  env.reset();
  CalAgent agent(env);
  const SmallPort port = lock_small_port(env, agent, 21000);

  uint64_t late = 0;
  for (uint64_t round = 0; round < rounds; ++round) {
    const int offset = static_cast<int>(round % 3) - 1;
    const LowLatencyAlloc& a = port.calendar.low_latency.at(round % port.calendar.low_latency.size());
    const uint64_t snap = env.timer(0).next_snapshot_estimate();
    const uint64_t cycle = static_cast<uint64_t>(static_cast<int64_t>(snap) + offset);
    env.wait_until([&] { return env.cycle() >= cycle; }, 2 * kNominalPeriod, "the hint cycle");
    const uint16_t target = static_cast<uint16_t>(agent.frame_now(0) + 1);
    const uint64_t before = env.hint().accepted();
    const uint64_t intended = env.cycle();
    agent.send(0, a.alloc_id, target, a.max_size);
    env.wait_until([&] { return env.hint().accepted() != before; }, 100, "the hint acceptance");
    const uint64_t at = env.cycle() - 1;
    rep().info("round %llu: hint for frame %u accepted in cycle S%+lld (intended S%+d)",
               static_cast<unsigned long long>(round), target,
               static_cast<long long>(at) - static_cast<long long>(snap), offset);
    if (at != intended) rep().error("the hint was not accepted in the cycle it was offered");
    if (offset >= 0) ++late;
    run_frames(env, 2, "after the snapshot");
  }
  const uint32_t late_seen = env.read_checked(kRegHintLate);
  if (late_seen != late) rep().error("HINT_LATE %u, expected %llu", late_seen, static_cast<unsigned long long>(late));
  cal_final_checks(env, agent, {0});
}

// Hints naming allocs that are not used low-latency entries, and beats of another type
TB_TEST(test_hint_deleted_alloc, "hint_deleted_alloc", 623) {
  (void)args;
  env.set_watchdog(40 * 2 * kNominalPeriod);
  env.reset();
  CalAgent agent(env);
  SmallPort port = lock_small_port(env, agent, 15000);
  env.write(kRegIrqGlbEn, 0xFF);

  // Remove the calendar entry of one low-latency alloc and commit
  const LowLatencyAlloc gone = port.calendar.low_latency.at(0);
  for (const auto& e : port.calendar.entries) {
    if (e.second.alloc != gone.index) continue;
    gd::CalEntry off = e.second;
    off.valid = false;
    env.calendar_write(0, e.first, off);
  }
  agent.clear_low_latency(0, gone.index);
  env.commit(0);
  settle_commit(env, 0);

  // Unknown: removed entry, a fixed-interval alloc, a dynamic alloc, a port that is off
  const uint16_t target = static_cast<uint16_t>(agent.frame_now(0) + 4);
  agent.send(0, gone.alloc_id, target, 1);
  agent.send(0, env.model().est(0, port.calendar.fixed.at(0)).sla.alloc_id, target, 1);
  agent.send(0, port.dynamic.allocs.at(0).alloc_id, target, 1);
  agent.send(2, gone.alloc_id, target, 1);
  env.hint().push(0x2000000000000000ULL);
  env.hint().push(0xF3FF000000000000ULL);
  env.run(2000);
  rep().info("HINT_UNKNOWN %u HINT_TYPE %u IRQ_GLB 0x%02x", env.read_checked(kRegHintUnknown),
             env.read_checked(kRegHintType), env.read_checked(kRegIrqGlb));
  if (env.model().global().hint[gd::kHintUnknown] != 4 || env.model().global().hint[gd::kHintType] != 2) {
    rep().error("the model counted %llu unknown and %llu bad-type hints, the stimulus makes 4 and 2",
                static_cast<unsigned long long>(env.model().global().hint[gd::kHintUnknown]),
                static_cast<unsigned long long>(env.model().global().hint[gd::kHintType]));
  }
  env.check_hint_registers();

  // Clear the counters and the interrupt bits
  env.write(kRegHintUnknown, 0);
  env.write(kRegHintType, 0);
  env.write(kRegIrqGlb, 0xFF);
  env.read_checked(kRegHintUnknown);
  env.read_checked(kRegIrqGlb);
  env.check_hint_registers();
  if (env.irq_level()) rep().error("irq_o high after IRQ_GLB was cleared");
  run_frames(env, 6, "after the removal");
  cal_final_checks(env, agent, {0});
}

// Hints with random gaps on valid while commits copy the calendar again and again
TB_TEST(test_hint_backpressure, "hint_backpressure", 624) {
  const uint64_t rounds = scaled(6, args);
  env.set_watchdog((rounds * 4 + 40) * 2 * kNominalPeriod);
  env.reset();
  CalAgent agent(env);
  SmallPort port0 = small_port(env, agent, 0, 0, CalShape());
  SmallPort port1 = small_port(env, agent, 1, 25000, CalShape());
  env.start_sync(0, 100, kNominalPeriod);
  env.start_sync(1, 100 + 17003, kNominalPeriod);
  run_frames(env, 3, "lock");
  settle_commit(env, 0);
  settle_commit(env, 1);
  HintTraffic traffic;
  traffic.per_frame = 3000;
  traffic.max_ahead = 17;
  agent.set_traffic(traffic);
  env.hint().set_gap_prob(0.5);

  // Change one fixed entry on each port every round so every boundary copies a calendar
  for (uint64_t round = 0; round < rounds; ++round) {
    for (int p = 0; p < 2; ++p) {
      SmallPort& port = p == 0 ? port0 : port1;
      auto& e = port.calendar.entries.front();
      e.second.fixed_size = static_cast<uint16_t>(env.rng().range(8, 60));
      env.calendar_write(p, e.first, e.second);
      env.commit(p);
    }
    run_frames(env, 3, "commits under hints");
    rep().info("round %llu: %llu hints accepted, ready in %llu cycles", static_cast<unsigned long long>(round),
               static_cast<unsigned long long>(env.hint().accepted()),
               static_cast<unsigned long long>(env.hint().ready_cycles()));
  }
  agent.set_traffic(HintTraffic());
  env.hint().set_gap_prob(0);
  cal_final_checks(env, agent, {0, 1});
}

// Reset in mid-traffic with hints stored, and a hint offered in the first cycle after reset
TB_TEST(test_hint_reset, "hint_reset", 625) {
  (void)args;
  env.set_watchdog(60 * 2 * kNominalPeriod);
  env.reset();
  {
    CalAgent agent(env);
    small_port(env, agent, 0, 0, CalShape());
    env.start_sync(0, 100, kNominalPeriod);
    run_frames(env, 3, "lock");
    settle_commit(env, 0);
    HintTraffic traffic;
    traffic.per_frame = 200;
    traffic.min_ahead = 2;
    traffic.max_ahead = 15;
    agent.set_traffic(traffic);
    run_frames(env, 4, "hints before reset");
    wait_count(env, 0, 25000);
    agent.report();
  }

  // Reset with hints stored, a hint waiting on valid from the first cycle after release
  rep().info("reset in frame %u at count %u", env.timer(0).frame(), env.timer(0).count());
  env.assert_reset();
  env.run(7);
  env.hint().push(gd::HintFields::encode(0, kAllocIdBase, 5, 1));
  env.release_reset();
  std::vector<uint64_t> accepted;
  env.set_hint_hook([&](uint64_t beat, uint64_t cycle) {
    (void)beat;
    accepted.push_back(cycle);
  });
  env.wait_init();
  env.wait_until([&] { return !accepted.empty(); }, 4000, "the hint after reset");
  env.set_hint_hook(nullptr);
  const uint64_t after = accepted.front() - env.release_cycle();
  rep().info("hint offered from the first cycle after reset accepted %llu cycles after release",
             static_cast<unsigned long long>(after));
  if (after < kResetSyncCycles + kInitSweep - 1) rep().error("hint accepted inside the initialization sweep");
  env.check_hint_registers();

  // The same plan again: the stored hints are gone, so every low-latency entry gets its default
  CalAgent agent(env);
  small_port(env, agent, 0, 0, CalShape());
  env.start_sync(0, 100, kNominalPeriod);
  run_frames(env, 20, "after reset");
  cal_final_checks(env, agent, {0});
}

}  // namespace tb
