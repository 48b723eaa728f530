// Calendar bit order and records after a renumbering

#include <algorithm>
#include <iterator>
#include <map>
#include <string>
#include <vector>

#include "tb_cal.h"
#include "tb_plan.h"
#include "tb_power.h"
#include "tb_report.h"
#include "tb_tables.h"
#include "tb_test.h"

namespace tb {

namespace {

constexpr int kPort = 0;

const char* resp_name(uint8_t resp) { return resp == kRespOkay ? "OKAY" : resp == kRespSlverr ? "SLVERR" : "other"; }

// Grants and bursts of the watched ONUs in the design's maps
struct OnuCounts {
  uint64_t calendar = 0;
  uint64_t dynamic = 0;
  uint64_t mixed_maps = 0;
};

struct BurstWatch {
  std::map<uint32_t, OnuCounts> onus;
  uint64_t maps = 0;
  uint32_t most_bursts = 0;
  uint64_t double_bursts = 0;
  uint16_t last_frame = 0;
  bool seen = false;

  void clear() {
    for (auto& entry : onus) entry.second = OnuCounts();
    maps = 0;
    most_bursts = 0;
    double_bursts = 0;
  }

  // Count the bursts of every ONU and the calendar and dynamic grants of the watched ones
  void take(const std::vector<uint64_t>& beats) {
    if (beats.empty() || bits(beats[0], 63, 60) != kDescHeader) return;
    last_frame = static_cast<uint16_t>(bits(beats[0], 55, 40));
    seen = true;
    ++maps;
    std::map<uint32_t, uint32_t> bursts;
    std::map<uint32_t, uint32_t> kinds;
    for (size_t i = 1; i < beats.size(); ++i) {
      if (bits(beats[i], 63, 60) != kDescGrant) continue;
      const GrantDesc g = decode_grant(beats[i]);
      if (g.burst_first) ++bursts[g.onu];
      kinds[g.onu] |= 1u << g.kind;
      auto it = onus.find(g.onu);
      if (it == onus.end()) continue;
      it->second.calendar += g.kind == 1;
      it->second.dynamic += g.kind == 0;
    }
    for (const auto& entry : bursts) {
      most_bursts = std::max(most_bursts, entry.second);
      double_bursts += entry.second > 1;
    }
    for (auto& entry : onus) {
      const uint32_t mask = kinds[entry.first];
      entry.second.mixed_maps += (mask & 1u) && (mask & 2u);
    }
  }
};

OnuFields onu_fields(bool valid, bool calendar, uint32_t report_alloc) {
  OnuFields onu;
  onu.valid = valid;
  onu.calendar = calendar;
  onu.report_alloc = report_alloc;
  return onu;
}

// The dynamic alloc of the defect: non-assured with weight 1, assured 100, maximum 1,000
SlaFields dynamic_sla(uint32_t alloc_id, uint32_t onu) {
  SlaFields sla;
  sla.alloc_id = alloc_id;
  sla.onu = onu;
  sla.elig = 1;
  sla.weight = 1;
  sla.assured = 100;
  sla.maximum = 1000;
  return sla;
}

SlaFields fixed_interval_sla(uint32_t alloc_id, uint32_t onu) {
  SlaFields sla;
  sla.alloc_id = alloc_id;
  sla.onu = onu;
  sla.timing = 1;
  sla.maximum = 1000;
  return sla;
}

CalFields every_frame_entry(uint32_t alloc, bool valid) {
  CalFields cal;
  cal.alloc = alloc;
  cal.valid = valid;
  cal.fixed_size = 50;
  return cal;
}

// Write one table entry and hold its response to the one that the rules give
void expect_table(Env& env, const char* what, int table, int index, const EntryWords& words, uint8_t expected) {
  const uint8_t resp = env.table_write(table, kPort, index, words.data());
  rep().info("%s: %s, expected %s", what, resp_name(resp), resp_name(expected));
  if (resp != expected) rep().error("%s: response %s, expected %s", what, resp_name(resp), resp_name(expected));
}

// Send one report for an alloc with the generation of its est entry, for a frame that has ended
void send_report(Env& env, const BurstWatch& watch, int index, uint32_t occupancy) {
  RecordDesc record;
  record.report_valid = true;
  record.tag = (static_cast<uint32_t>(env.model().est(kPort, index).gen) << 10) | static_cast<uint32_t>(index);
  record.frame = static_cast<uint16_t>(watch.last_frame - 2);
  record.occupancy = occupancy;
  env.onus(kPort).schedule(env.cycle() + 1, encode_record(record));
}

}  // namespace

// The writes of a dynamic alloc, a calendar ONU and a fixed-interval alloc on one ONU in both
// orders, each refused where it would change the calendar bit under a valid SLA entry, and then
// the accepted order: delete the SLA entries, change the bit, provision again
TB_TEST(test_calendar_bit_order, "calendar_bit_order", 881) {
  const uint64_t frames = scaled(6, args);
  env.set_watchdog((6 * frames + 60) * 2 * kNominalPeriod);
  env.reset();
  PlanShape shape;
  shape.onus = 6;
  shape.allocs_per_onu = 2;
  shape.cycle_code = 0;
  shape.load = 1.2;
  const PortPlan plan = make_plan(env.rng(), shape);
  apply_plan(env, kPort, plan);
  env.start_sync(kPort, 100, kNominalPeriod);
  run_frames(env, 3, "lock");
  settle_commit(env, kPort);

  // ONU x and y, dynamic alloc a and fixed-interval alloc b of x, fixed-interval c and dynamic d of y
  std::vector<int> free_onus;
  std::vector<int> free_allocs;
  free_plan_indices(plan, free_onus, free_allocs);
  const int x = free_onus[0];
  const int y = free_onus[1];
  const int a = free_allocs[0];
  const int b = free_allocs[1];
  const int c = free_allocs[2];
  const int d = free_allocs[3];
  env.onus(kPort).set_eqd(x, kNominalPeriod + 1000);
  env.onus(kPort).set_eqd(y, kNominalPeriod + 3000);
  rep().info("port 0: %zu dynamic ONUs at 10G and N 1, ONU x %d with allocs a %d and b %d, ONU y %d with allocs c %d "
             "and d %d", plan.onus.size(), x, a, b, y, c, d);

  BurstWatch watch;
  watch.onus[static_cast<uint32_t>(x)] = OnuCounts();
  watch.onus[static_cast<uint32_t>(y)] = OnuCounts();
  env.set_map_hook([&](int port, const std::vector<uint64_t>& beats) {
    if (port == kPort) watch.take(beats);
  });

  // Commit, give the dynamic allocs a report, run, and print the grants of x and y
  uint64_t total_maps = 0;
  uint32_t most_bursts = 0;
  const auto run_phase = [&](const char* what, bool expect_dynamic, bool expect_calendar, int watched) {
    env.commit(kPort);
    const uint32_t commit = settle_commit(env, kPort);
    if (commit & 2) rep().error("%s: commit refused with reason %u", what, (commit >> 4) & 0xF);
    watch.clear();
    const uint64_t mismatched = env.framer(kPort).stats().mismatched_maps;
    env.run(kNominalPeriod / 2);
    for (const int index : {a, d}) {
      if (env.model().est(kPort, index).sla.valid) send_report(env, watch, index, 900);
    }
    run_frames(env, frames, what);
    const OnuCounts& counts = watch.onus[static_cast<uint32_t>(watched)];
    rep().info("%s: %llu maps, ONU %d got %llu calendar and %llu dynamic grants, %llu maps with both, largest "
               "burst count of one ONU in a frame %u, %llu maps differ from the model", what,
               static_cast<unsigned long long>(watch.maps), watched, static_cast<unsigned long long>(counts.calendar),
               static_cast<unsigned long long>(counts.dynamic), static_cast<unsigned long long>(counts.mixed_maps),
               watch.most_bursts,
               static_cast<unsigned long long>(env.framer(kPort).stats().mismatched_maps - mismatched));
    for (const auto& entry : watch.onus) {
      if (entry.second.mixed_maps) {
        rep().error("%s: ONU %u has calendar and dynamic grants in %llu maps", what, entry.first,
                    static_cast<unsigned long long>(entry.second.mixed_maps));
      }
    }
    if (watch.double_bursts) {
      rep().error("%s: %llu ONU frames with two or more bursts", what, static_cast<unsigned long long>(watch.double_bursts));
    }
    if ((counts.dynamic > 0) != expect_dynamic) {
      rep().error("%s: ONU %d got %llu dynamic grants, expected %s", what, watched,
                  static_cast<unsigned long long>(counts.dynamic), expect_dynamic ? "some" : "none");
    }
    if ((counts.calendar > 0) != expect_calendar) {
      rep().error("%s: ONU %d got %llu calendar grants, expected %s", what, watched,
                  static_cast<unsigned long long>(counts.calendar), expect_calendar ? "some" : "none");
    }
    total_maps += watch.maps;
    most_bursts = std::max(most_bursts, watch.most_bursts);
  };

  // The writes of the defect in their order: the calendar bit may not change under alloc a
  rep().info("order 1: dynamic alloc a on invalid dynamic ONU x, then x made a valid calendar ONU");
  expect_table(env, "1. ONU x invalid, calendar bit clear", 1, x, onu_words(onu_fields(false, false, a)), kRespOkay);
  expect_table(env, "2. SLA a valid dynamic on ONU x", 0, a, sla_words(dynamic_sla(0x200, x)), kRespOkay);
  env.onus(kPort).source(a).rate = 1500;
  expect_table(env, "3. ONU x valid, calendar bit set", 1, x, onu_words(onu_fields(true, true, a)), kRespSlverr);
  expect_table(env, "4. SLA b fixed-interval on ONU x", 0, b, sla_words(fixed_interval_sla(0x201, x)), kRespSlverr);
  expect_table(env, "4. calendar entry 0 for alloc b", 2, 0, cal_words(every_frame_entry(b, true)), kRespOkay);
  run_phase("order 1 committed, ONU x invalid", false, false, x);
  expect_table(env, "ONU x made valid with its calendar bit clear", 1, x, onu_words(onu_fields(true, false, a)),
               kRespOkay);
  run_phase("order 1, ONU x valid and dynamic", true, false, x);

  // The reverse order: the calendar bit may not change under alloc c
  rep().info("order 2: fixed-interval alloc c on invalid calendar ONU y, then y made a valid dynamic ONU");
  expect_table(env, "1. ONU y invalid, calendar bit set", 1, y, onu_words(onu_fields(false, true, c)), kRespOkay);
  expect_table(env, "2. SLA c fixed-interval on ONU y", 0, c, sla_words(fixed_interval_sla(0x202, y)), kRespOkay);
  expect_table(env, "3. calendar entry 1 for alloc c", 2, 1, cal_words(every_frame_entry(c, true)), kRespOkay);
  expect_table(env, "4. ONU y valid, calendar bit clear", 1, y, onu_words(onu_fields(true, false, c)), kRespSlverr);
  expect_table(env, "5. SLA d dynamic on ONU y", 0, d, sla_words(dynamic_sla(0x203, y)), kRespSlverr);
  run_phase("order 2 committed, ONU y invalid", false, false, y);
  expect_table(env, "ONU y made valid with its calendar bit set", 1, y, onu_words(onu_fields(true, true, c)),
               kRespOkay);
  run_phase("order 2, ONU y valid calendar ONU", false, true, y);

  // Delete alloc a, change the bit of x while x is invalid, then provision alloc b
  rep().info("accepted order on ONU x: delete alloc a, set the calendar bit, provision alloc b");
  expect_table(env, "SLA a deleted", 0, a, sla_words(SlaFields{false}), kRespOkay);
  env.onus(kPort).source(a).rate = 0;
  expect_table(env, "ONU x invalid, calendar bit clear", 1, x, onu_words(onu_fields(false, false, a)), kRespOkay);
  expect_table(env, "ONU x invalid, calendar bit set", 1, x, onu_words(onu_fields(false, true, a)), kRespOkay);
  expect_table(env, "ONU x valid calendar ONU", 1, x, onu_words(onu_fields(true, true, a)), kRespOkay);
  expect_table(env, "SLA b fixed-interval on ONU x", 0, b, sla_words(fixed_interval_sla(0x201, x)), kRespOkay);
  run_phase("ONU x made a calendar ONU", false, true, x);

  // Delete alloc c and its calendar entry, clear the bit of y while y is invalid, then provision d
  rep().info("accepted order on ONU y: delete alloc c, clear the calendar bit, provision alloc d");
  expect_table(env, "SLA c deleted", 0, c, sla_words(SlaFields{false}), kRespOkay);
  expect_table(env, "calendar entry 1 made invalid", 2, 1, cal_words(every_frame_entry(c, false)), kRespOkay);
  expect_table(env, "ONU y invalid, calendar bit set", 1, y, onu_words(onu_fields(false, true, c)), kRespOkay);
  expect_table(env, "ONU y invalid, calendar bit clear", 1, y, onu_words(onu_fields(false, false, c)), kRespOkay);
  expect_table(env, "ONU y valid dynamic ONU", 1, y, onu_words(onu_fields(true, false, c)), kRespOkay);
  expect_table(env, "SLA d dynamic on ONU y", 0, d, sla_words(dynamic_sla(0x203, y)), kRespOkay);
  env.onus(kPort).source(d).rate = 1500;
  run_phase("ONU y made a dynamic ONU", true, false, y);
  env.set_map_hook(nullptr);

  const FramerStats& s = env.framer(kPort).stats();
  rep().info("port 0: %llu maps in the phases, largest burst count of one ONU in a frame %u, %llu maps compared, "
             "%llu differ from the model", static_cast<unsigned long long>(total_maps), most_bursts,
             static_cast<unsigned long long>(s.maps), static_cast<unsigned long long>(s.mismatched_maps));
  final_checks(env, {kPort});
}

// FRAME_NUM written six times with the number of the current frame or one or two below it, at
// N = 1 under dynamic overload, while half of the records come one or two frames late, so that
// late records of frames before each renumbering carry the numbers of the new cycle's frames
TB_TEST(test_renumber_late_records, "renumber_late_records", 882) {
  static const uint64_t kSeeds[] = {882, 883, 884, 885, 886};
  constexpr int kWrites = 6;
  const uint64_t after = scaled(2, args);
  env.set_watchdog(std::size(kSeeds) * (kWrites * (after + 3) + 16) * 2 * kNominalPeriod);

  uint64_t total_repeated = 0;
  uint64_t total_mismatched = 0;
  for (const uint64_t seed : kSeeds) {
    env.rng().seed(seed);
    env.reset();
    for (int i = 0; i < kAllocIndices; ++i) env.onus(kPort).source(i) = AllocSource();
    PlanShape shape;
    shape.onus = 16;
    shape.allocs_per_onu = 4;
    shape.cycle_code = 0;
    shape.load = 1.5;
    shape.idle_share = 0;
    const PortPlan plan = make_plan(env.rng(), shape);

    // Hold back half of the records by one or two frames
    Rng late(seed * 7 + 1);
    uint64_t held = 0;
    env.onus(kPort).set_delay([&](const UpstreamAlloc&) -> uint64_t {
      if (!late.chance(0.5)) return 0;
      ++held;
      return (1 + late.below(2)) * static_cast<uint64_t>(kNominalPeriod);
    });
    apply_plan(env, kPort, plan);
    env.start_sync(kPort, 100, kNominalPeriod);
    run_frames(env, 2, "lock");
    settle_commit(env, kPort);
    run_frames(env, 1, "warm-up");

    // Name every map by its snapshot
    std::vector<std::pair<uint64_t, uint16_t>> maps;
    env.set_snap_hook([&](int port, const FrameEvent& event, const gd::SnapInfo& info) {
      (void)info;
      if (port == kPort) maps.emplace_back(event.cycle, event.map_frame);
    });

    // Count the records accepted after a renumbering whose frame bits name both a map before it
    // and a map of a cycle after it
    uint64_t renumbered = ~0ULL;
    uint64_t repeated = 0;
    env.set_record_hook([&](int port, uint64_t beat, uint64_t cycle) {
      if (port != kPort || renumbered == ~0ULL || cycle <= renumbered || bits(beat, 63, 60) != kDescRecord) return;
      const uint8_t frame = static_cast<uint8_t>(bits(beat, 43, 36));
      bool old = false;
      bool renamed = false;
      for (const auto& map : maps) {
        if ((map.second & 0xFF) != frame) continue;
        old |= map.first < renumbered;
        renamed |= map.first >= renumbered;
      }
      repeated += old && renamed;
    });

    const uint64_t mismatched = env.framer(kPort).stats().mismatched_maps;
    const uint64_t races = env.model().history_races(kPort);
    const uint64_t compared = env.framer(kPort).stats().maps;
    std::string values;
    for (int write = 0; write < kWrites; ++write) {
      wait_quiet(env, kPort);
      const uint16_t current = static_cast<uint16_t>(env.read_checked(port_reg(kPort, kPortFrameNum)));
      const uint16_t value = static_cast<uint16_t>(current - env.rng().below(3));
      if (env.write(port_reg(kPort, kPortFrameNum), value) != kRespOkay) rep().error("FRAME_NUM %u refused", value);
      env.model().advance(env.cycle());
      env.wait_until([&] { return !env.model().frame_load_pending(kPort); }, 3 * kNominalPeriod,
                     "the boundary that takes the write");
      renumbered = maps.empty() ? env.cycle() : maps.back().first;
      values += strf(" %u->%u", current, value);
      run_frames(env, after, "after the renumbering");
    }
    env.set_record_hook(nullptr);
    env.set_snap_hook(nullptr);
    env.onus(kPort).set_delay(nullptr);

    const FramerStats& s = env.framer(kPort).stats();
    rep().info("seed %llu: %zu ONUs, %zu allocs, stale limit %u, FRAME_NUM from the current frame to%s, %llu records "
               "held one or two frames, %llu records after a renumbering whose frame bits name a map before it and "
               "one after it, %llu records whose update depends on the write-back order, %llu maps compared, %llu "
               "differ from the model", static_cast<unsigned long long>(seed), plan.onus.size(), plan.allocs.size(),
               plan.setup.stale, values.c_str(), static_cast<unsigned long long>(held),
               static_cast<unsigned long long>(repeated),
               static_cast<unsigned long long>(env.model().history_races(kPort) - races),
               static_cast<unsigned long long>(s.maps - compared),
               static_cast<unsigned long long>(s.mismatched_maps - mismatched));
    total_repeated += repeated;
    total_mismatched += s.mismatched_maps - mismatched;
    final_checks(env, {kPort});
  }
  rep().info("port 0: %zu seeds, %llu records of a repeated frame number after a renumbering, %llu maps differ from "
             "the model", std::size(kSeeds), static_cast<unsigned long long>(total_repeated),
             static_cast<unsigned long long>(total_mismatched));
  if (total_repeated == 0) rep().error("no record of a frame before a renumbering carried a number of a later frame");
}

}  // namespace tb
