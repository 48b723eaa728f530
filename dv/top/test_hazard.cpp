// Framer backpressure, epoch wrap and record history window

#include <algorithm>
#include <map>

#include "tb_plan.h"
#include "tb_report.h"
#include "tb_test.h"

namespace tb {

namespace {

constexpr uint64_t kHoldFrames = 8;
constexpr uint64_t kMinMissed = 7;
constexpr int kHeldPort = 1;

// Profiles with small overheads and no FEC
void plain_profiles(PortSetup& setup) {
  for (int i = 0; i < 3; ++i) {
    setup.profile[i].guard = static_cast<uint8_t>(6 + 2 * i);
    setup.profile[i].preamble = static_cast<uint8_t>(10 + 3 * i);
    setup.profile[i].fec = false;
  }
}

// Words granted to one alloc in each map of a port
class GrantLog {
 public:
  GrantLog(Env& env, int port, int index) {
    env.set_map_hook([this, port, index](int p, const std::vector<uint64_t>& beats) {
      if (p != port || bits(beats[0], 63, 60) != kDescHeader) return;
      const uint16_t frame = static_cast<uint16_t>(bits(beats[0], 55, 40));
      uint32_t words = 0;
      for (size_t i = 1; i < beats.size(); ++i) {
        if (bits(beats[i], 63, 60) != kDescGrant) continue;
        const GrantDesc g = decode_grant(beats[i]);
        if (static_cast<int>(g.tag & 0x3FF) == index) words += g.size;
      }
      words_[frame] = words;
    });
  }

  bool has(uint16_t frame) const { return words_.count(frame) != 0; }
  int granted_maps() const {
    int count = 0;
    for (const auto& entry : words_) count += entry.second != 0;
    return count;
  }
  uint32_t words(uint16_t frame) const {
    const auto it = words_.find(frame);
    return it == words_.end() ? 0 : it->second;
  }

 private:
  std::map<uint16_t, uint32_t> words_;
};

}  // namespace

// One framer holds tready low for eight frames under overload on all four ports
TB_TEST(test_backpressure_hold, "backpressure_hold", 541) {
  const uint64_t after = scaled(8, args);
  env.set_watchdog((kHoldFrames + after + 40) * 2 * kNominalPeriod);
  env.reset();
  static const uint8_t kCycleCodes[kMaxPorts] = {0, 1, 2, 2};
  for (int p = 0; p < kPorts; ++p) {
    PlanShape shape;
    shape.onus = 256;
    shape.allocs_per_onu = 4;
    shape.cycle_code = kCycleCodes[p];
    shape.snapshot_offset = static_cast<uint16_t>(22000 - 5000 * p);
    shape.fec = p == 3;
    shape.load = 2.5;
    apply_plan(env, p, make_plan(env.rng(), shape));
  }
  for (int p = 0; p < kPorts; ++p) env.start_sync(p, 100 + 13001 * p, kNominalPeriod);
  run_frames(env, 6, "warm-up");
  env.read(port_reg(kHeldPort, kPortCntMiss));
  for (int p = 0; p < kPorts; ++p) env.framer(p).set_allow_truncation(p == kHeldPort);

  // Hold the framer from inside a map, so that the output buffer keeps part of it
  Framer& framer = env.framer(kHeldPort);
  env.wait_until([&] { return framer.in_map(); }, 2 * kNominalPeriod, "a map in flight on the held port");
  const uint64_t missed_before = framer.stats().missed_maps;
  env.gnt(kHeldPort).hold(true);
  rep().info("port %d: tready held low from cycle %llu for %llu frames", kHeldPort,
             static_cast<unsigned long long>(env.cycle()), static_cast<unsigned long long>(kHoldFrames));
  run_frames(env, kHoldFrames, "hold");
  env.gnt(kHeldPort).hold(false);

  // After the release at most two buffered beats come before the first marker
  const uint64_t beats_at_release = framer.stats().beats;
  const uint64_t markers_at_release = framer.stats().markers;
  env.wait_until([&] { return framer.stats().markers > markers_at_release; }, 2 * kNominalPeriod,
                 "the first marker after the hold");
  const uint64_t before_marker = framer.stats().beats - beats_at_release - 1;
  rep().info("port %d: %llu beats before the first marker after the release", kHeldPort,
             static_cast<unsigned long long>(before_marker));
  if (before_marker > 2) {
    rep().error("port %d: %llu beats came before the first marker after the hold, at most two were "
                "buffered", kHeldPort, static_cast<unsigned long long>(before_marker));
  }
  run_frames(env, after, "after the hold");

  // Markers cover every missed map once and add up to CNT_MISS
  const uint64_t missed = framer.stats().missed_maps - missed_before;
  const uint32_t counted = env.read(port_reg(kHeldPort, kPortCntMiss));
  rep().info("port %d: %llu maps missed in %llu markers, largest marker covers %llu maps, CNT_MISS %u",
             kHeldPort, static_cast<unsigned long long>(missed),
             static_cast<unsigned long long>(framer.stats().markers),
             static_cast<unsigned long long>(framer.stats().largest_merge), counted);
  if (counted != missed) {
    rep().error("port %d: CNT_MISS rose by %u, the markers cover %llu maps", kHeldPort, counted,
                static_cast<unsigned long long>(missed));
  }
  if (missed < kMinMissed) {
    rep().error("port %d: only %llu maps missed in a hold of %llu frames", kHeldPort,
                static_cast<unsigned long long>(missed), static_cast<unsigned long long>(kHoldFrames));
  }
  for (int p = 0; p < kPorts; ++p) {
    if (p != kHeldPort && env.framer(p).stats().missed_maps) {
      rep().error("port %d: %llu maps missed while only port %d was held", p,
                  static_cast<unsigned long long>(env.framer(p).stats().missed_maps), kHeldPort);
    }
  }
  final_checks(env, {0, 1, 2, 3});
}

// Stored epochs of EPOCH_BITS = 9 wrap while a snapshot copy and a poll distance stay old
TB_TEST(test_epoch_wrap, "epoch_wrap", 542) {
  if (GD_TB_EPOCH_BITS != 9) {
    rep().fatal("epoch_wrap needs the harness build with EPOCH_BITS = 9, this one has %d",
                GD_TB_EPOCH_BITS);
  }
  const uint64_t frames = scaled(600, args);
  const uint64_t onu_valid_frame = 520;
  env.set_watchdog((frames + 20) * 2 * kNominalPeriod);
  env.reset();

  PortPlan plan;
  plan.setup.rate = 2;
  plan.setup.cycle_code = 0;
  plan.setup.snapshot_offset = 20000;
  plan.setup.poll_log2 = 7;
  plain_profiles(plan.setup);
  OnuSpec monitored_onu;
  monitored_onu.onu = 5;
  monitored_onu.report_alloc = 0;
  monitored_onu.eqd = kNominalPeriod;
  plan.onus.push_back(monitored_onu);
  AllocSpec monitored;
  monitored.index = 0;
  monitored.onu = 5;
  monitored.alloc_id = 100;
  monitored.assured = 200;
  monitored.maximum = 200;
  monitored.est_mode = 1;
  plan.allocs.push_back(monitored);
  AllocSpec polled;
  polled.index = 700;
  polled.onu = 9;
  polled.alloc_id = 101;
  polled.maximum = 64;
  plan.allocs.push_back(polled);
  apply_plan(env, 0, plan);

  // The monitored alloc gets one record, its later allocations are not reported
  env.onus(0).set_filter([](UpstreamAlloc& alloc) { return (alloc.record.tag & 0x3FF) != 0; });
  env.start_sync(0, 100, kNominalPeriod);
  env.wait_until([&] { return env.timer(0).frames() >= 1; }, 3 * kNominalPeriod, "the first frame");
  RecordDesc record;
  record.tag = static_cast<uint32_t>(env.model().est(0, 0).gen) << 10;
  record.frame = env.timer(0).frame();
  record.used = 400;
  env.onus(0).schedule(env.cycle() + 10, encode_record(record));

  // The polled alloc's ONU becomes valid late, by a commit
  GrantLog polls(env, 0, 700);
  run_frames(env, onu_valid_frame, "epoch wrap");
  OnuSpec late_onu;
  late_onu.onu = 9;
  late_onu.report_alloc = 700;
  late_onu.eqd = kNominalPeriod;
  env.provision_onu(0, late_onu);
  env.commit(0);
  rep().info("ONU 9 made valid at frame %u, epoch %u of the model", env.timer(0).frame(),
             env.model().epoch(0));
  run_frames(env, frames - onu_valid_frame, "epoch wrap");
  const int polled_maps = polls.granted_maps();
  rep().info("alloc 700 was granted in %d maps, model epoch %u", polled_maps, env.model().epoch(0));
  if (polled_maps == 0) rep().error("alloc 700 was never polled after its ONU became valid");
  final_checks(env, {0});
}

// A record for frame F - 6 at N = 4, before and after the write-back of its alloc
TB_TEST(test_record_history_window, "record_history_window", 543) {
  const uint64_t rounds = scaled(4, args);
  env.set_watchdog((8 * rounds + 30) * 2 * kNominalPeriod);
  env.reset();

  PortPlan plan;
  plan.setup.rate = 2;
  plan.setup.cycle_code = 2;
  plan.setup.snapshot_offset = 20000;
  plain_profiles(plan.setup);
  OnuSpec onu;
  onu.onu = 3;
  onu.report_alloc = 0;
  onu.eqd = kNominalPeriod;
  plan.onus.push_back(onu);
  AllocSpec big;
  big.index = 0;
  big.onu = 3;
  big.alloc_id = 200;
  big.elig = 1;
  big.weight = 50;
  big.maximum = 150000;
  big.est_mode = 1;
  big.rate = 40000;
  plan.allocs.push_back(big);

  // Lengthen the job with many allocs of fixed words, so that a record right after the
  // boundary snapshot is applied before the write-back
  for (int i = 0; i < 200; ++i) {
    OnuSpec filler_onu;
    filler_onu.onu = 10 + i;
    filler_onu.profile = static_cast<uint8_t>(i % 3);
    filler_onu.report_alloc = static_cast<uint16_t>(5 * i + 1);
    filler_onu.eqd = kNominalPeriod;
    plan.onus.push_back(filler_onu);
    for (int j = 0; j < 5; ++j) {
      AllocSpec filler;
      filler.index = 5 * i + 1 + j;
      filler.onu = filler_onu.onu;
      filler.alloc_id = static_cast<uint16_t>(300 + 5 * i + j);
      filler.fixed = 2;
      filler.maximum = 2;
      plan.allocs.push_back(filler);
    }
  }
  apply_plan(env, 0, plan);

  // Hold the traffic estimate at 30,000 words a frame with one record a frame for a frame
  // outside the history window, which is never boosted, in place of the ONU's own records
  GrantLog granted(env, 0, 0);
  std::vector<std::pair<uint64_t, uint16_t>> boundaries;
  env.onus(0).set_filter([](UpstreamAlloc& alloc) { return (alloc.record.tag & 0x3FF) != 0; });
  env.set_frame_hook([&](const FrameEvent& event) {
    if (event.port != 0) return;
    if (event.snapshot && event.boundary) boundaries.push_back({event.cycle, event.map_frame});
    if (event.frame_start && env.model().active_cfg(0).rate != 0) {
      RecordDesc steady;
      steady.tag = static_cast<uint32_t>(env.model().est(0, 0).gen) << 10;
      steady.frame = static_cast<uint16_t>(event.frame - 20) & 0xFF;
      steady.used = 30000;
      env.onus(0).schedule(event.cycle + 1000, encode_record(steady));
    }
  });
  env.start_sync(0, 100, kNominalPeriod);

  // Wait for grants in four frames in a row
  env.wait_until(
      [&] {
        const uint16_t frame = env.timer(0).frame();
        for (uint16_t back = 2; back < 6; ++back) {
          if (granted.words(static_cast<uint16_t>(frame - back)) == 0) return false;
        }
        return true;
      },
      60 * kNominalPeriod, "grants in four frames in a row");
  run_frames(env, 8, "warm-up");

  // Send the record right after a boundary snapshot, then just before the next snapshot
  for (uint64_t round = 0; round < 2 * rounds; ++round) {
    const bool early = round % 2 == 0;
    const size_t seen = boundaries.size();
    env.wait_until([&] { return boundaries.size() > seen; }, 6 * kNominalPeriod, "a boundary snapshot");
    const uint64_t snapshot = boundaries.back().first;
    const uint16_t first = boundaries.back().second;
    const uint16_t old_frame = static_cast<uint16_t>(first - 6);
    if (!granted.has(old_frame) || granted.words(old_frame) == 0) {
      rep().error("round %llu: alloc 0 has no grant in frame %u to report", static_cast<unsigned long long>(round),
                  old_frame);
    }
    RecordDesc record;
    record.tag = static_cast<uint32_t>(env.model().est(0, 0).gen) << 10;
    record.frame = old_frame & 0xFF;
    record.used = granted.words(old_frame);
    const uint64_t at = early ? snapshot + 2 : snapshot + kNominalPeriod - 400;
    env.onus(0).schedule(at, encode_record(record));
    uint32_t demand = 0;
    for (const gd::GatherItem& item : env.model().last_job(0).lane0) {
      if (item.index == 0) demand = item.demand;
    }
    rep().info("round %llu: record for frame %u (%u words used) at S%+lld of the cycle of frame %u, "
               "whose job saw a demand of %u words", static_cast<unsigned long long>(round), old_frame,
               record.used, static_cast<long long>(at - snapshot), first, demand);
    run_frames(env, 5, "next cycle");
  }
  final_checks(env, {0});
}

}  // namespace tb
