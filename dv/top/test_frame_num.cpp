// FRAME_NUM writes inside a DBA cycle

#include <iterator>
#include <map>
#include <set>
#include <vector>

#include "tb_cal.h"
#include "tb_plan.h"
#include "tb_power.h"
#include "tb_report.h"
#include "tb_test.h"
#include <string>

namespace tb {

namespace {

// Where a round puts its write: after the snapshot of a frame position, or aimed at a boundary
struct FrameLoad {
  int position = 0;
  int64_t aim = 0;
  bool aimed = false;
  bool twice = false;
};

}  // namespace

// FRAME_NUM written in every frame position of a cycle at N = 4 and in the boundary cycle, with
// calendar entries of intervals 2, 4 and 8 and discovery windows that run into the next frame
TB_TEST(test_frame_num_cycle, "frame_num_cycle", 871) {
  std::vector<FrameLoad> loads;
  const uint64_t sets = scaled(1, args);
  for (uint64_t set = 0; set < sets; ++set) {
    loads.push_back({0, 0, false, false});
    loads.push_back({1, 0, false, false});
    loads.push_back({2, 0, false, true});
    loads.push_back({3, 0, false, false});
    loads.push_back({3, -1, true, false});
    loads.push_back({3, 0, true, false});
  }
  env.set_watchdog((loads.size() * 8 + 30) * 2 * kNominalPeriod);
  env.reset();
  CalAgent agent(env);
  PlanShape shape;
  shape.onus = 8;
  shape.allocs_per_onu = 2;
  shape.cycle_code = 2;
  shape.snapshot_offset = 20000;
  shape.load = 1.2;
  PortPlan plan = make_plan(env.rng(), shape);
  const CalPlan cal = spill_calendar(env, plan);
  apply_cal_plan(env, agent, 0, cal);
  HintTraffic traffic;
  traffic.per_frame = 3;
  traffic.max_ahead = 18;
  agent.set_traffic(traffic);

  // Size the discovery windows from the slot layout to run into the next frame past the first two slots
  uint32_t region = 0;
  const std::vector<uint32_t> anchors = spill_anchors(cal, plan.setup.profile[0], region);
  const uint32_t spill = (anchors[1] + anchors[2]) / 2;
  const uint32_t length = kFrameWords10G - region + spill;
  env.write(port_reg(0, kPortDiscovery), 3u | (length << 16));
  apply_plan(env, 0, plan);
  env.start_sync(0, 100, kNominalPeriod);
  run_frames(env, 3, "lock");
  settle_commit(env, 0);
  const gd::Calendar& calendar = env.model().calendar(0);
  rep().info("port 0: N 4, calendar region %u words with slots at %u, %u, %u and %u, discovery every third frame "
             "with windows of %u words that run %u words into the next frame", region, anchors[0], anchors[1],
             anchors[2], anchors[3], length, spill);
  if (calendar.region != region || calendar.slots.size() != anchors.size()) {
    rep().error("the model's calendar region is %u words in %zu slots", calendar.region, calendar.slots.size());
  }

  // Each round writes after a boundary, and the boundary that takes its write starts the next round
  fast_axil(env);
  std::map<int64_t, uint64_t> landed;
  uint64_t latency = 0;
  uint64_t held = 0;
  uint64_t checked_reads = 0;
  const uint64_t start_id = env.cycle_id(0);
  env.wait_until([&] { return env.cycle_id(0) > start_id; }, 2 * 4 * kNominalPeriod, "a boundary");
  uint32_t boundary_epoch = env.timer(0).epoch();
  for (size_t round = 0; round < loads.size(); ++round) {
    const FrameLoad& load = loads[round];
    env.wait_until([&] { return env.timer(0).epoch() >= boundary_epoch + static_cast<uint32_t>(load.position); },
                   5 * kNominalPeriod, "the frame position");
    const uint16_t value = static_cast<uint16_t>(env.rng().next());
    const uint64_t written_id = env.cycle_id(0);
    AxilOpPtr op;
    uint64_t boundary = 0;
    uint64_t post = 0;
    if (load.aimed) {
      if (latency == 0) rep().fatal("round %zu: no FRAME_NUM write has been timed", round);
      boundary = env.timer(0).next_snapshot_estimate();
      post = static_cast<uint64_t>(static_cast<int64_t>(boundary) + load.aim) - latency;
      env.wait_until([&] { return env.cycle() >= post; }, 2 * kNominalPeriod, "the aimed cycle");
    } else {
      wait_quiet(env, 0);
      if (load.twice) env.write(port_reg(0, kPortFrameNum), static_cast<uint16_t>(value ^ 0x5555));
      post = env.cycle();
    }
    op = env.axil().post_write(port_reg(0, kPortFrameNum), value);
    env.wait_until([&] { return op->done; }, kNominalPeriod, "the FRAME_NUM write");
    if (op->resp != kRespOkay) rep().error("round %zu: FRAME_NUM write answered %u", round, op->resp);
    const int64_t at = load.aimed ? static_cast<int64_t>(op->resp_cycle) - static_cast<int64_t>(boundary) : 0;
    if (load.aimed) ++landed[at];
    if (!load.aimed || at < 0) latency = op->resp_cycle - post;

    // Follow the boundaries until the model takes the write, then read FRAME_NUM early in the next frame
    env.model().advance(env.cycle());
    env.wait_until([&] { return !env.model().frame_load_pending(0); }, 3 * 4 * kNominalPeriod,
                   "the boundary that takes the write");
    boundary_epoch = env.timer(0).epoch();
    const uint64_t boundaries = env.cycle_id(0) - written_id;
    held += boundaries > (at >= 0 && load.aimed ? 2u : 1u);
    const uint16_t before = env.timer(0).frame();
    env.wait_until([&] { return env.timer(0).frame() != before; }, 2 * kNominalPeriod, "the next frame start");
    env.wait_until([&] { return env.timer(0).count() >= 1000; }, kNominalPeriod, "the early part of the frame");
    const uint32_t read = env.read(port_reg(0, kPortFrameNum)) & 0xFFFF;
    ++checked_reads;
    const std::string answered = load.aimed ? strf(", answered at S%+lld", static_cast<long long>(at)) : "";
    rep().info("round %zu: FRAME_NUM %u written after snapshot %d of a cycle%s%s, taken %llu boundaries later, "
               "FRAME_NUM reads %u in frame %u", round, value, load.position, load.twice ? " after a first write" : "",
               answered.c_str(), static_cast<unsigned long long>(boundaries), read, env.timer(0).frame());
    if (read != env.timer(0).frame()) {
      rep().error("round %zu: FRAME_NUM reads %u, the reference frame is %u", round, read, env.timer(0).frame());
    }
  }
  run_frames(env, 2, "the last maps");
  normal_axil(env);

  // Report the windows and the low-latency grants, which every map checks
  std::string line;
  for (const auto& entry : landed) {
    line += strf(" S%+lld:%llu", static_cast<long long>(entry.first), static_cast<unsigned long long>(entry.second));
  }
  const FramerStats& s = env.framer(0).stats();
  rep().info("aimed writes answered at%s; %llu writes held a boundary longer, %llu FRAME_NUM reads", line.c_str(),
             static_cast<unsigned long long>(held), static_cast<unsigned long long>(checked_reads));
  rep().info("port 0: %llu windows, %llu run into the next frame, %llu grant words inside a window, %llu of %llu "
             "low-latency grants missing, %llu maps differ from the model", static_cast<unsigned long long>(s.windows),
             static_cast<unsigned long long>(s.spilled_windows), static_cast<unsigned long long>(s.window_violations),
             static_cast<unsigned long long>(s.low_latency_missing),
             static_cast<unsigned long long>(s.low_latency_expected), static_cast<unsigned long long>(s.mismatched_maps));
  agent.report();
  if (!landed.count(0)) rep().error("no aimed FRAME_NUM write was answered in the boundary cycle");
  if (!landed.count(-1)) rep().error("no aimed FRAME_NUM write was answered in the cycle before the boundary");
  if (s.spilled_windows == 0) rep().error("no window ran into the next frame");
  if (s.low_latency_expected == 0) rep().error("no low-latency grant was due");
  env.check_hint_registers();
  final_checks(env, {0});
}

namespace {

// One map of port 0: the cycle of its snapshot and its frame number
struct MapName {
  uint64_t snapshot = 0;
  uint16_t frame = 0;
};

// Records of one renumbering that carry the frame bits of a map before it
struct OldRecords {
  uint64_t records = 0;
  uint64_t reports = 0;
  uint64_t slots = 0;
  uint64_t stale = 0;
};

// Renumber port 0 by each jump while the records and reports of the frames before are on their
// way, and follow the 8 frames after each renumbering. A run that needs stale reports fails when
// no report of a frame before a renumbering was older than the stale limit by the new numbers.
void renumber_history(Env& env, const std::vector<int>& jumps, int onus, bool need_stale) {
  constexpr uint8_t kStale = 4;
  constexpr uint64_t kAfterFrames = 8;
  env.set_watchdog((std::size(jumps) * (kAfterFrames + 3) + 12) * 2 * kNominalPeriod);
  env.reset();
  PlanShape shape;
  shape.onus = onus;
  shape.allocs_per_onu = 2;
  shape.cycle_code = 0;
  shape.snapshot_offset = 20000;
  shape.load = 1.2;
  PortPlan plan = make_plan(env.rng(), shape);
  plan.setup.stale = kStale;
  apply_plan(env, 0, plan);
  env.start_sync(0, 100, kNominalPeriod);
  run_frames(env, 3, "lock");
  settle_commit(env, 0);
  rep().info("port 0: %zu ONUs, %zu allocs, N 1, stale limit %u, equalization delays of one to two frames",
             plan.onus.size(), plan.allocs.size(), kStale);

  // Name every map by its snapshot, and mark the renumbering boundary of each round
  std::vector<MapName> maps;
  uint64_t renumbered = ~0ULL;
  OldRecords counts;
  env.set_snap_hook([&](int port, const FrameEvent& event, const gd::SnapInfo& info) {
    (void)info;
    if (port == 0) maps.push_back({event.cycle, event.map_frame});
  });
  const uint64_t named = env.cycle_id(0);
  env.wait_until([&] { return env.cycle_id(0) > named; }, 2 * kNominalPeriod, "a boundary");

  // Count the records accepted after the renumbering whose frame bits name a map before it. A
  // record of a later map with the same bits comes at least a frame after that map's snapshot,
  // since every equalization delay is a frame or more.
  env.set_record_hook([&](int port, uint64_t beat, uint64_t cycle) {
    if (port != 0 || renumbered == ~0ULL || cycle <= renumbered || bits(beat, 63, 60) != kDescRecord) return;
    const uint8_t frame = static_cast<uint8_t>(bits(beat, 43, 36));
    bool old = false;
    for (const MapName& map : maps) {
      if ((map.frame & 0xFF) != frame) continue;
      if (map.snapshot < renumbered) old = true;
      if (map.snapshot >= renumbered && map.snapshot + kNominalPeriod <= cycle) return;
    }
    if (!old) return;
    const uint8_t newest = static_cast<uint8_t>(maps.back().frame);
    ++counts.records;
    counts.slots += static_cast<uint8_t>(newest - frame) < 8;
    if (bits(beat, 58, 58)) {
      ++counts.reports;
      counts.stale += static_cast<uint8_t>(newest - frame) > kStale;
    }
  });

  // Write each jump away from the snapshot, then follow the 8 frames after the boundary that takes it
  uint64_t total_records = 0;
  uint64_t total_slots = 0;
  uint64_t total_stale = 0;
  for (size_t round = 0; round < std::size(jumps); ++round) {
    wait_quiet(env, 0);
    const uint16_t last_old = maps.back().frame;
    const uint16_t value = static_cast<uint16_t>(last_old + 1 + jumps[round]);
    if (env.write(port_reg(0, kPortFrameNum), value) != kRespOkay) rep().error("round %zu: FRAME_NUM refused", round);
    env.model().advance(env.cycle());
    env.wait_until([&] { return !env.model().frame_load_pending(0); }, 3 * kNominalPeriod,
                   "the boundary that takes the write");
    renumbered = maps.back().snapshot;
    const uint16_t first_new = maps.back().frame;
    counts = OldRecords();
    const uint64_t mismatched = env.framer(0).stats().mismatched_maps;
    run_frames(env, kAfterFrames, "after the renumbering");
    rep().info("round %zu: FRAME_NUM %u, map %u followed by map %u (a jump of %d), then %llu records with the frame "
               "bits of a map before the renumbering, %llu of them in the history window of the newest cycle, "
               "%llu reports, %llu of them older than the stale limit by the new numbers, %llu maps differ from the "
               "model", round, value, last_old, first_new, static_cast<int16_t>(first_new - last_old - 1),
               static_cast<unsigned long long>(counts.records), static_cast<unsigned long long>(counts.slots),
               static_cast<unsigned long long>(counts.reports), static_cast<unsigned long long>(counts.stale),
               static_cast<unsigned long long>(env.framer(0).stats().mismatched_maps - mismatched));
    total_records += counts.records;
    total_slots += counts.slots;
    total_stale += counts.stale;
    renumbered = ~0ULL;
  }
  env.set_record_hook(nullptr);
  env.set_snap_hook(nullptr);

  // Fail a run that did not reach the case
  const FramerStats& s = env.framer(0).stats();
  rep().info("port 0: %llu records of frames before a renumbering, %llu in the history window, %llu reports older "
             "than the stale limit, %llu maps compared, %llu differ from the model",
             static_cast<unsigned long long>(total_records), static_cast<unsigned long long>(total_slots),
             static_cast<unsigned long long>(total_stale), static_cast<unsigned long long>(s.maps),
             static_cast<unsigned long long>(s.mismatched_maps));
  if (total_slots == 0) rep().error("no record of a frame before a renumbering met a history slot");
  if (need_stale && total_stale == 0) {
    rep().error("no report of a frame before a renumbering was older than the stale limit");
  }
  final_checks(env, {0});
}

}  // namespace

// FRAME_NUM writes that renumber port 0 while the records and reports of the frames before are on
// their way, so that for the 8 frames after each renumbering records meet the history slots and
// reports are judged stale by the new numbers
TB_TEST(test_frame_num_history, "frame_num_history", 872) {
  (void)args;
  renumber_history(env, {4, 128, -4}, 8, true);
}

// Six renumberings of port 0 to the number of the current frame, of the frame closed by the last
// snapshot, or one or two below the current one, under overload of 128 ONUs with records one to
// two frames late, so that late records of the frames before each renumbering carry the numbers of the first
// new frames. Those records must see the history after the write-back of the new cycle's job, as
// the model applies it at the boundary snapshot.
TB_TEST(test_frame_num_recent, "frame_num_recent", 873) {
  (void)args;
  renumber_history(env, {-1, -2, -3, -4, -2, -3}, 128, false);
}

// Discovery windows at N = 1 that run exactly as many words into the next frame as the anchor of
// a calendar slot, and one word more, so that the due slot check of the spill meets its bound on
// both sides
TB_TEST(test_window_spill_bound, "window_spill_bound", 872) {
  const uint64_t frames = scaled(16, args);
  env.set_watchdog((4 * frames + 40) * 2 * kNominalPeriod);
  env.reset();
  CalAgent agent(env);
  PlanShape shape;
  shape.onus = 8;
  shape.allocs_per_onu = 2;
  shape.cycle_code = 0;
  shape.snapshot_offset = 20000;
  shape.load = 0.8;
  PortPlan plan = make_plan(env.rng(), shape);
  const CalPlan cal = spill_calendar(env, plan);
  apply_cal_plan(env, agent, 0, cal);

  // Lay out the slots as the calendar places them
  const gd::Profile& profile = plan.setup.profile[0];
  const uint32_t overhead = profile.guard + profile.preamble;
  uint32_t region = 0;
  const std::vector<uint32_t> anchors = spill_anchors(cal, profile, region);
  const auto first_due = [&](uint16_t frame) -> uint32_t {
    for (size_t i = 0; i < cal.entries.size(); ++i) {
      const gd::CalEntry& e = cal.entries[i].second;
      const bool low_latency = e.interval == 0 && e.fixed_size == 0;
      if (low_latency || (frame & ((1u << e.interval) - 1)) == e.phase) return anchors[i];
    }
    return 0xFFFF;
  };
  apply_plan(env, 0, plan);
  env.start_sync(0, 100, kNominalPeriod);
  run_frames(env, 3, "lock");
  settle_commit(env, 0);
  rep().info("port 0: N 1, calendar region %u words with slots at %u, %u, %u and %u", region, anchors[0], anchors[1],
             anchors[2], anchors[3]);

  // Follow the discovery grants of the design's maps and the words that each runs into the next frame
  uint32_t length = 0;
  std::map<uint16_t, uint32_t> spilled;
  std::set<uint16_t> headers;
  env.set_map_hook([&](int port, const std::vector<uint64_t>& beats) {
    if (port != 0 || beats.empty() || bits(beats[0], 63, 60) != kDescHeader) return;
    const uint16_t frame = static_cast<uint16_t>(bits(beats[0], 55, 40));
    headers.insert(frame);
    for (size_t i = 1; i < beats.size(); ++i) {
      if (bits(beats[i], 63, 60) != kDescGrant) continue;
      const GrantDesc g = decode_grant(beats[i]);
      if (g.kind != 3 || g.onu != 0xFF) continue;
      const uint32_t end = g.start - overhead + length;
      spilled[frame] = end > kFrameWords10G ? end - kFrameWords10G : 0;
    }
  });

  // Run each spill, the anchor of the third and the fourth slot and one word more. At N = 1 a
  // placed window covers the next frame, so windows start every second frame while they are
  // placed, and the slot of interval 2 decides which frames those are.
  uint64_t exact_placed = 0;
  uint64_t over_skipped = 0;
  for (const uint32_t bound : {anchors[2], anchors[3]}) {
    for (const uint32_t extra : {0u, 1u}) {
      const uint32_t spill = bound + extra;
      length = kFrameWords10G - region + spill;
      env.write(port_reg(0, kPortDiscovery), 1u | (length << 16));
      env.commit(0);
      settle_commit(env, 0);
      spilled.clear();
      headers.clear();
      run_frames(env, frames, "discovery windows");

      // A frame without a window start that no window ran into had its window skipped
      uint64_t placed_at_bound = 0;
      uint64_t skipped_at_bound = 0;
      std::map<uint32_t, uint64_t> placed_due;
      for (const uint16_t frame : headers) {
        const uint16_t next = static_cast<uint16_t>(frame + 1);
        const uint32_t due = first_due(next);
        const auto it = spilled.find(frame);
        if (it != spilled.end()) ++placed_due[due];
        const auto before = spilled.find(static_cast<uint16_t>(frame - 1));
        const bool covered = before != spilled.end() && before->second > 0;
        if (it != spilled.end() && it->second == spill && due == spill) ++placed_at_bound;
        if (it == spilled.end() && !covered && headers.count(static_cast<uint16_t>(frame - 1)) && due + 1 == spill) {
          ++skipped_at_bound;
        }
      }
      rep().info("windows of %u words running %u words into the next frame: %llu placed where the next frame's first "
                 "due slot starts at %u, %llu skipped where it starts at %u", length, spill,
                 static_cast<unsigned long long>(placed_at_bound), spill, static_cast<unsigned long long>(skipped_at_bound),
                 spill - 1);
      std::string line;
      for (const auto& entry : placed_due) {
        line += strf(" %u:%llu", entry.first, static_cast<unsigned long long>(entry.second));
      }
      rep().info("windows placed by the first due slot of the next frame:%s", line.empty() ? " none" : line.c_str());
      if (extra == 0) exact_placed += placed_at_bound;
      if (extra == 1) over_skipped += skipped_at_bound;
    }
  }
  env.set_map_hook(nullptr);
  const FramerStats& s = env.framer(0).stats();
  rep().info("port 0: %llu windows, %llu run into the next frame, %llu grant words inside a window, %llu of %llu "
             "low-latency grants missing, %llu maps differ from the model", static_cast<unsigned long long>(s.windows),
             static_cast<unsigned long long>(s.spilled_windows), static_cast<unsigned long long>(s.window_violations),
             static_cast<unsigned long long>(s.low_latency_missing),
             static_cast<unsigned long long>(s.low_latency_expected), static_cast<unsigned long long>(s.mismatched_maps));
  if (exact_placed == 0) rep().error("no window ran exactly up to the first due slot of the next frame");
  if (over_skipped == 0) rep().error("no window was skipped for running one word onto a due slot");
  final_checks(env, {0});
}

}  // namespace tb
