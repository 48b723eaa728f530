// Window grant field, window grant words, ranging frame bits and ranged ONU tests

#include <algorithm>
#include <map>
#include <set>
#include <vector>

#include "tb_cal.h"
#include "tb_plan.h"
#include "tb_power.h"
#include "tb_report.h"
#include "tb_test.h"

namespace tb {

namespace {

uint32_t discovery_word(uint16_t period, uint16_t words) { return period | (static_cast<uint32_t>(words) << 16); }

// Give plan ONU slot the ONU index onu, swapping indices with the plan ONU that has it
void pin_onu(PortPlan& plan, size_t slot, int onu) {
  const int old = plan.onus[slot].onu;
  for (OnuSpec& spec : plan.onus) {
    if (spec.onu == onu) spec.onu = old;
  }
  plan.onus[slot].onu = onu;
  for (AllocSpec& alloc : plan.allocs) {
    if (alloc.onu == old) {
      alloc.onu = onu;
    } else if (alloc.onu == onu) {
      alloc.onu = old;
    }
  }
}

// Dynamic plan of one port with the given cycle code and snapshot offset
PortPlan review_plan(Env& env, uint8_t cycle_code, int onus, double load) {
  PlanShape shape;
  shape.onus = onus;
  shape.allocs_per_onu = 2;
  shape.cycle_code = cycle_code;
  shape.snapshot_offset = 20000;
  shape.load = load;
  return make_plan(env.rng(), shape);
}

// Lock port 0 and wait for its first commit
void lock_port(Env& env) {
  env.start_sync(0, 100, kNominalPeriod);
  run_frames(env, 3, "lock");
  settle_commit(env, 0);
}

// Queue ranging requests away from the snapshots
void range_quiet(Env& env, const std::vector<int>& onus) {
  wait_quiet(env, 0);
  for (int onu : onus) env.write(port_reg(0, kPortRangeCmd), static_cast<uint32_t>(onu));
}

// Window grants seen in the design's maps, the kind taken from the window field alone
struct KindCount {
  uint64_t discovery = 0;
  uint64_t maps_with_both = 0;
  std::map<int, uint64_t> ranging;
  uint64_t report_grants = 0;
};

void count_kinds(const std::vector<uint64_t>& beats, KindCount& count) {
  if (beats.empty() || bits(beats[0], 63, 60) != kDescHeader) return;
  bool discovery = false;
  bool ranging = false;
  for (size_t i = 1; i < beats.size(); ++i) {
    if (bits(beats[i], 63, 60) != kDescGrant) continue;
    const GrantDesc g = decode_grant(beats[i]);
    if (g.kind == 2) ++count.report_grants;
    if (g.kind != 3) continue;
    if (g.tag & kWindowRangingBit) {
      ++count.ranging[static_cast<int>(g.onu)];
      ranging = true;
    } else {
      ++count.discovery;
      discovery = true;
    }
  }
  count.maps_with_both += discovery && ranging;
}

void ranging_summary(Env& env, const KindCount& count) {
  std::string line;
  for (const auto& entry : count.ranging) {
    line += strf(" ONU %d: %llu", entry.first, static_cast<unsigned long long>(entry.second));
  }
  const RangingFigures& r = env.onus(0).ranging();
  rep().info("port 0: %llu discovery grants, ranging grants%s, %llu report grants; %llu ranging grants answered "
             "with %llu results, CNT_RANGING %u", static_cast<unsigned long long>(count.discovery),
             line.empty() ? " none" : line.c_str(), static_cast<unsigned long long>(count.report_grants),
             static_cast<unsigned long long>(r.grants), static_cast<unsigned long long>(r.results),
             env.read_checked(port_reg(0, kPortCntRanging)));
}

// One ranging window placed at a boundary, and what its ONU would have had in the window's frame
struct RangedCase {
  int onu = 0;
  uint16_t frame = 0;
  uint16_t first = 0;
  int frames = 1;
  bool woken = false;
  bool calendar_due = false;
  bool dynamic_before = false;
  bool ranging_seen = false;
  uint64_t reports_elsewhere = 0;
};

// A ranging request for a calendar ONU, refused at its write, and the cycle that follows it
struct RefusedCase {
  int onu = 0;
  uint16_t first = 0;
  bool woken = false;
};

// Ranged dynamic ONUs with dynamic and report grants due in the window's frame, and refused calendar
// ONUs that keep their calendar grants, at one cycle length
void ranged_bursts(Env& env, uint8_t cycle_code, uint64_t rounds) {
  const int frames = cycle_frames_of(cycle_code);
  env.set_watchdog((rounds * (2 * frames + 4) + 40) * 2 * kNominalPeriod);
  env.reset();
  CalAgent agent(env);
  PortPlan plan = review_plan(env, cycle_code, 12, 1.4);
  CalShape cal_shape;
  cal_shape.onus = 3;
  cal_shape.entries_per_onu = 2;
  const CalPlan cal = make_cal_plan(env.rng(), 0, plan, cal_shape);
  apply_cal_plan(env, agent, 0, cal);
  env.write(port_reg(0, kPortDiscovery), discovery_word(0, 1500));
  env.onus(0).set_ranging_errors(false);
  apply_plan(env, 0, plan);
  rep().info("port 0: %zu dynamic ONUs, %zu calendar ONUs, N %d, a ranging window of 1,500 words each cycle",
             plan.onus.size(), cal.onus.size(), frames);
  lock_port(env);

  // Follow the boundaries that place a ranging window, and the design's maps
  std::vector<RangedCase> cases;
  std::vector<RefusedCase> refused;
  std::map<int, std::set<uint16_t>> calendar_frames;
  std::map<int, uint16_t> last_dynamic;
  int frame_index = 0;
  uint16_t boundary_first = 0;
  env.set_snap_hook([&](int port, const FrameEvent& event, const gd::SnapInfo& info) {
    if (port != 0) return;
    frame_index = info.frame_index;
    if (info.boundary) boundary_first = event.map_frame;
    const int onu = env.model().ranged_onu(0);
    if (!info.boundary || onu < 0) return;
    RangedCase c;
    c.onu = onu;
    c.first = event.map_frame;
    c.frames = frames;
    c.frame = static_cast<uint16_t>(event.map_frame + env.model().ranged_frame(0));
    c.woken = env.model().power(0, onu).woken;
    for (const gd::CalUse& use : env.model().calendar(0).used) c.calendar_due |= use.onu == onu && use.due(c.frame);
    const auto seen = last_dynamic.find(onu);
    c.dynamic_before = seen != last_dynamic.end() && static_cast<uint16_t>(event.map_frame - seen->second) <= frames + 1;
    cases.push_back(c);
  });
  env.set_map_hook([&](int port, const std::vector<uint64_t>& beats) {
    if (port != 0 || beats.empty() || bits(beats[0], 63, 60) != kDescHeader) return;
    const uint16_t frame = static_cast<uint16_t>(bits(beats[0], 55, 40));
    for (size_t i = 1; i < beats.size(); ++i) {
      if (bits(beats[i], 63, 60) != kDescGrant) continue;
      const GrantDesc g = decode_grant(beats[i]);
      if (g.kind == 0) last_dynamic[static_cast<int>(g.onu)] = frame;
      if (g.kind == 1) calendar_frames[static_cast<int>(g.onu)].insert(frame);
      for (RangedCase& c : cases) {
        if (static_cast<int>(g.onu) != c.onu || static_cast<uint16_t>(frame - c.first) >= c.frames) continue;
        if (frame == c.frame && g.kind == 3 && (g.tag & kWindowRangingBit)) c.ranging_seen = true;
        if (frame != c.frame && g.kind == 2) ++c.reports_elsewhere;
      }
    }
  });

  // Range calendar and dynamic ONUs in turn, every other pair asleep and woken just before the
  // boundary. A calendar ONU holds used entries, so its request is refused at the write.
  std::vector<int> dynamic_onus;
  for (const OnuSpec& onu : plan.onus) dynamic_onus.push_back(onu.onu);
  std::vector<int> calendar_onus;
  for (const OnuSpec& onu : cal.onus) calendar_onus.push_back(onu.onu);
  for (uint64_t round = 0; round < rounds; ++round) {
    const bool calendar = round % 2 == 0;
    const bool woken = (round / 2) % 2 == 1;
    const std::vector<int>& pool = calendar ? calendar_onus : dynamic_onus;
    const int onu = pool[(round / 2) % pool.size()];
    if (woken) {
      wait_quiet(env, 0);
      power_command(env, 0, onu, 2);
      const uint64_t id = env.cycle_id(0);
      env.wait_until([&] { return env.cycle_id(0) > id; }, 2 * frames * kNominalPeriod, "the sleep command");
    }

    // Queue the request, and the wake, in the last frame of a cycle
    env.wait_until([&] { return frame_index == frames - 1; }, 2 * frames * kNominalPeriod, "the last frame of a cycle");
    wait_quiet(env, 0);
    const uint64_t id = env.cycle_id(0);
    const uint8_t resp = env.write(port_reg(0, kPortRangeCmd), static_cast<uint32_t>(onu));
    if (resp != (calendar ? kRespSlverr : kRespOkay)) {
      rep().error("round %llu: RANGE_CMD for %s ONU %d answered %u", static_cast<unsigned long long>(round),
                  calendar ? "calendar" : "dynamic", onu, resp);
    }
    if (woken) env.wake().push(wake_beat(0, onu));
    env.wait_until([&] { return env.cycle_id(0) > id; }, 2 * kNominalPeriod, "the boundary");
    if (calendar) refused.push_back({onu, boundary_first, woken});
    rep().info("round %llu: %s ONU %d%s, answered %u, ranged ONU %d", static_cast<unsigned long long>(round),
               calendar ? "calendar" : "dynamic", onu, woken ? " woken" : "", resp, env.model().ranged_onu(0));
    env.drain_eqd(0);
  }
  run_frames(env, static_cast<uint64_t>(frames) + 3, "last ranged cycle");
  env.drain_eqd(0);
  env.set_snap_hook(nullptr);
  env.set_map_hook(nullptr);

  // Tell what each ranged ONU would have had in the window's frame
  uint64_t with_calendar = 0;
  uint64_t with_dynamic = 0;
  uint64_t with_wake = 0;
  uint64_t reports_elsewhere = 0;
  uint64_t seen = 0;
  for (const RangedCase& c : cases) {
    rep().info("ONU %d ranged in frame %u: calendar grant due %d, dynamic grants before %d, woken %d, ranging grant "
               "seen %d, report grants in the other frames %llu", c.onu, c.frame, c.calendar_due, c.dynamic_before,
               c.woken, c.ranging_seen, static_cast<unsigned long long>(c.reports_elsewhere));
    with_calendar += c.calendar_due;
    with_dynamic += c.dynamic_before;
    with_wake += c.woken;
    reports_elsewhere += c.woken ? c.reports_elsewhere : 0;
    seen += c.ranging_seen;
  }
  rep().info("%zu ranging windows: %llu with a calendar grant due, %llu with dynamic grants before, %llu woken, "
             "%llu ranging grants seen", cases.size(), static_cast<unsigned long long>(with_calendar),
             static_cast<unsigned long long>(with_dynamic), static_cast<unsigned long long>(with_wake),
             static_cast<unsigned long long>(seen));
  if (with_dynamic == 0 || with_wake == 0) {
    rep().error("no ranged ONU had dynamic grants and a wake in its window's frame");
  }
  if (with_calendar != 0) rep().error("%llu ranged ONUs had a calendar grant due", static_cast<unsigned long long>(with_calendar));

  // Every frame of the cycle after a refusal in which the calendar ONU has an entry due carries its burst
  uint64_t served = 0;
  for (const RefusedCase& r : refused) {
    int due = 0;
    int seen = 0;
    for (int k = 0; k < frames; ++k) {
      const uint16_t frame = static_cast<uint16_t>(r.first + k);
      bool entry_due = false;
      for (const gd::CalUse& use : env.model().calendar(0).used) {
        entry_due |= use.onu == r.onu && use.due(frame) && use.cls != gd::CalClass::kLowLatency && use.fixed_size > 0;
      }
      due += entry_due;
      seen += entry_due && calendar_frames[r.onu].count(frame);
    }
    rep().info("calendar ONU %d%s refused: calendar bursts in %d of the %d frames of the cycle of frame %u with an "
               "entry due", r.onu, r.woken ? " woken" : "", seen, due, r.first);
    if (seen != due) rep().error("calendar ONU %d lost calendar grants after its ranging request was refused", r.onu);
    served += due > 0 && seen == due;
  }
  const uint32_t range_refused = env.read_checked(port_reg(0, kPortCntRangeRefused));
  const uint32_t status = env.read(port_reg(0, kPortStatus));
  rep().info("%zu calendar ONU requests refused, %llu with their calendar grants seen, CNT_RANGE_REFUSED %u, STATUS 0x%05x",
             refused.size(), static_cast<unsigned long long>(served), range_refused, status);
  if (refused.empty() || served == 0) rep().error("no refused calendar ONU had a calendar grant due in the next cycle");
  if (range_refused != refused.size() || (status & (1u << kStRangeRefused)) == 0) {
    rep().error("CNT_RANGE_REFUSED %u and STATUS [11] %u after %zu refusals", range_refused,
                (status >> kStRangeRefused) & 1, refused.size());
  }
  if (seen != cases.size()) rep().error("%llu of %zu ranging grants seen", static_cast<unsigned long long>(seen), cases.size());
  if (frames > 1 && reports_elsewhere == 0) rep().error("no woken ranged ONU got a report grant in another frame");
  if (env.read_checked(port_reg(0, kPortCntRanging)) != 0) rep().error("a ranging result was dropped");
  final_checks(env, {0});
}

}  // namespace

// Ranging of ONU 255 and ONU 0 beside discovery windows, the kind told by the window field alone
TB_TEST(test_window_kind_field, "window_kind_field", 821) {
  const uint64_t rounds = scaled(8, args);
  env.set_watchdog((rounds * 6 + 40) * 2 * kNominalPeriod);
  env.reset();
  PortPlan plan = review_plan(env, 1, 16, 1.2);
  pin_onu(plan, 0, 0);
  pin_onu(plan, 1, 255);
  env.write(port_reg(0, kPortDiscovery), discovery_word(2, 3000));
  env.onus(0).set_ranging_errors(false);
  apply_plan(env, 0, plan);
  rep().info("port 0: 16 ONUs with ONU 0 and ONU 255, N 2, discovery in the first frame of every cycle");
  lock_port(env);

  KindCount count;
  env.set_map_hook([&](int port, const std::vector<uint64_t>& beats) {
    if (port == 0) count_kinds(beats, count);
  });
  uint32_t entries = 0;
  for (uint64_t round = 0; round < rounds; ++round) {
    range_quiet(env, {round % 2 == 0 ? 255 : 0});
    run_frames(env, 4, "ranging beside discovery");
    entries += env.drain_eqd(0);
  }
  run_frames(env, 4, "last ranging results");
  entries += env.drain_eqd(0);
  env.set_map_hook(nullptr);
  ranging_summary(env, count);
  const RangingFigures& r = env.onus(0).ranging();
  rep().info("EQD_FIFO entries read %u, %llu maps with a discovery and a ranging grant", entries,
             static_cast<unsigned long long>(count.maps_with_both));
  if (count.ranging[255] == 0 || count.ranging[0] == 0 || count.discovery == 0) {
    rep().error("ranging grants of ONU 255 and ONU 0 and discovery grants were not all seen");
  }
  if (entries != r.grants || r.grants != count.ranging[255] + count.ranging[0]) {
    rep().error("%u EQD_FIFO entries for %llu ranging grants answered", entries,
                static_cast<unsigned long long>(r.grants));
  }
  final_checks(env, {0});
}

// REPORT [7:0] 0 with windows on: window grants of the window grant words, no report grant, and a REPORT
// write without window grant words refused
TB_TEST(test_window_grant_words, "window_grant_words", 822) {
  env.set_watchdog(60 * 2 * kNominalPeriod);
  env.reset();
  PortPlan plan = review_plan(env, 1, 16, 1.2);
  env.write(port_reg(0, kPortDiscovery), discovery_word(2, 1));
  env.write(port_reg(0, kPortReport), 9u << 8);
  apply_plan(env, 0, plan);
  lock_port(env);
  KindCount count;
  env.set_map_hook([&](int port, const std::vector<uint64_t>& beats) {
    if (port == 0) count_kinds(beats, count);
  });
  uint64_t woken = 0;
  env.set_snap_hook([&](int port, const FrameEvent&, const gd::SnapInfo&) {
    if (port == 0) woken += env.model().woken_count(0);
  });

  // A write with no window grant words changes nothing
  const uint8_t resp = env.write(port_reg(0, kPortReport), 0x0004);
  const uint32_t report = env.read_checked(port_reg(0, kPortReport));
  rep().info("REPORT write 0x0004 answered %u, REPORT reads 0x%04x", resp, report);
  if (resp != kRespSlverr || report != 0x0900) rep().error("the REPORT write without window grant words was taken");
  env.commit(0);
  settle_commit(env, 0);

  // Sleep and wake half of the ONUs, which want report grants in the frames of their cycle without
  // a dynamic grant, and range a few ONUs
  fast_axil(env);
  for (size_t i = 0; i < plan.onus.size(); i += 2) power_command(env, 0, plan.onus[i].onu, 2);
  normal_axil(env);
  run_frames(env, 3, "ONUs asleep");
  for (size_t i = 0; i < plan.onus.size(); i += 2) env.wake().push(wake_beat(0, plan.onus[i].onu));
  range_quiet(env, {plan.onus[1].onu, plan.onus[3].onu});
  run_frames(env, 6, "woken ONUs and windows of 9 grant words");
  const uint32_t short_length = env.model().active_cfg(0).overhead(0) + 9;
  rep().info("window length %u words with DISCOVERY length 1 (OH0 + 9 is %u), %llu woken ONU frames",
             gd::window_length(env.model().active_cfg(0)), short_length, static_cast<unsigned long long>(woken));
  if (gd::window_length(env.model().active_cfg(0)) != short_length) rep().error("the model's window length is not OH0 + Wg");

  // Window grant words above the window length
  env.write(port_reg(0, kPortDiscovery), discovery_word(2, 100));
  env.write(port_reg(0, kPortReport), 200u << 8);
  env.commit(0);
  settle_commit(env, 0);
  range_quiet(env, {plan.onus[5].onu});
  run_frames(env, 6, "windows of 200 grant words");
  env.drain_eqd(0);
  env.set_map_hook(nullptr);
  env.set_snap_hook(nullptr);
  ranging_summary(env, count);
  const FramerStats& s = env.framer(0).stats();
  rep().info("window length %u words at DISCOVERY length 100, %llu windows seen", gd::window_length(env.model().active_cfg(0)),
             static_cast<unsigned long long>(s.windows));
  if (count.report_grants != 0) rep().error("report grants with REPORT [7:0] 0");
  if (count.discovery == 0 || count.ranging.empty() || woken == 0) rep().error("windows or woken ONUs missing");
  final_checks(env, {0});
}

// FRAME_NUM writes between the boundary that places a ranging window and its map, and after its map
TB_TEST(test_ranging_frame_load, "ranging_frame_load", 823) {
  const uint64_t rounds = scaled(2, args);
  env.set_watchdog((rounds * 30 + 40) * 2 * kNominalPeriod);
  env.reset();
  PortPlan plan = review_plan(env, 2, 12, 1.2);
  env.write(port_reg(0, kPortDiscovery), discovery_word(4, 2000));
  env.onus(0).set_ranging_errors(false);
  apply_plan(env, 0, plan);
  rep().info("port 0: N 4, discovery in the first frame of every cycle, so each ranging window is in the second");
  lock_port(env);

  uint32_t entries = 0;
  uint64_t loads = 0;
  for (uint64_t round = 0; round < 2 * rounds; ++round) {
    const bool before_map = round % 2 == 0;
    const int onu = plan.onus[round % plan.onus.size()].onu;
    range_quiet(env, {onu});
    env.wait_until([&] { return env.model().ranged_onu(0) == onu; }, 6 * kNominalPeriod, "the ranging window");
    const uint16_t first = env.model().map_frame(0);
    const int index = env.model().ranged_frame(0);
    if (index != 1) rep().error("ranging window of ONU %d placed in frame %d of its cycle, not 1", onu, index);
    if (before_map) {
      wait_quiet(env, 0);
      if (env.model().map_frame(0) != first) rep().error("the window's map was closed before the frame load");
    } else {
      env.wait_until([&] { return env.model().map_frame(0) != first; }, 2 * kNominalPeriod, "the window's snapshot");
      env.wait_until([&] { return env.framer(0).expected_pending() == 0; }, kNominalPeriod, "the window's map");
    }

    // Renumber the current frame so that frame bits 7:0 change
    const uint16_t now = env.timer(0).frame();
    const uint16_t load = static_cast<uint16_t>(now + (before_map ? 77 : 50));
    rep().info("round %llu: ONU %d ranged in the cycle of frame %u, FRAME_NUM load %u in frame %u %s its map",
               static_cast<unsigned long long>(round), onu, first, load, now, before_map ? "before" : "after");
    env.write(port_reg(0, kPortFrameNum), load);
    ++loads;
    run_frames(env, 6, "ranging result");
    const uint32_t read = env.drain_eqd(0);
    entries += read;
    if (read != 1) rep().error("round %llu: %u EQD_FIFO entries, expected 1", static_cast<unsigned long long>(round), read);
  }
  const RangingFigures& r = env.onus(0).ranging();
  const uint32_t dropped = env.read_checked(port_reg(0, kPortCntRanging));
  rep().info("%llu frame loads, %llu ranging grants, %u EQD_FIFO entries, CNT_RANGING %u",
             static_cast<unsigned long long>(loads), static_cast<unsigned long long>(r.grants), entries, dropped);
  if (dropped != 0) rep().error("a ranging result was dropped after a frame load");
  final_checks(env, {0});
}

// Ranged dynamic ONUs with dynamic or report grants due in the window's frame, and refused calendar ONUs
TB_TEST(test_ranged_onu_n1, "ranged_onu_n1", 824) { ranged_bursts(env, 0, scaled(8, args)); }

TB_TEST(test_ranged_onu_n4, "ranged_onu_n4", 825) { ranged_bursts(env, 2, scaled(8, args)); }

}  // namespace tb
