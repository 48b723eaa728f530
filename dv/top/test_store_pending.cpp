// Hint store across rate changes, the FRAME_NUM pending bit and late window placement

#include <algorithm>
#include <map>
#include <string>
#include <vector>

#include "tb_cal.h"
#include "tb_plan.h"
#include "tb_power.h"
#include "tb_report.h"
#include "tb_test.h"

namespace tb {

namespace {

// Frames of the hint store, whose words are kept by target epoch modulo 16
constexpr uint32_t kStoreFrames = 16;
constexpr uint16_t kLowDefault = 20;
constexpr uint16_t kLowMax = 400;
constexpr uint16_t kLowAllocId = 9000;

// Frame-sync period while the port is off, short enough that the epochs wrap in a few minutes
constexpr uint32_t kFastPeriod = 2000;

// Cycles per epoch at that period, whose snapshots the spacing holds apart
constexpr uint64_t kFastEpoch = kFastPeriod > kSnapshotSpacing ? kFastPeriod : kSnapshotSpacing + 1;

// A placement end this late after its boundary shows the report plan waiting for the copies
constexpr uint64_t kLatePlacement = 1000;

// One calendar ONU with a low-latency and a periodic entry on indices that a dynamic plan leaves free
struct StoreCalendar {
  int onu = 0;
  int low_index = 0;
  int periodic_index = 0;
};

StoreCalendar provision_store_calendar(Env& env, int port, const PortPlan& dynamic) {
  std::vector<int> onus;
  std::vector<int> allocs;
  free_plan_indices(dynamic, onus, allocs);
  StoreCalendar cal;
  cal.onu = onus.at(0);
  cal.low_index = allocs.at(0);
  cal.periodic_index = allocs.at(1);
  fast_axil(env);
  OnuSpec onu;
  onu.onu = cal.onu;
  onu.calendar = true;
  onu.report_alloc = static_cast<uint16_t>(cal.low_index);
  env.provision_onu(port, onu);
  AllocSpec low;
  low.index = cal.low_index;
  low.onu = cal.onu;
  low.alloc_id = kLowAllocId;
  low.maximum = 1;
  low.timing = 2;
  env.provision_alloc(port, low);
  AllocSpec periodic = low;
  periodic.index = cal.periodic_index;
  periodic.alloc_id = kLowAllocId + 1;
  periodic.timing = 1;
  env.provision_alloc(port, periodic);
  gd::CalEntry entry;
  entry.valid = true;
  entry.alloc = static_cast<uint16_t>(cal.low_index);
  entry.default_size = kLowDefault;
  entry.max_size = kLowMax;
  env.calendar_write(port, 0, entry);
  entry = gd::CalEntry();
  entry.valid = true;
  entry.alloc = static_cast<uint16_t>(cal.periodic_index);
  entry.interval = 1;
  entry.fixed_size = 30;
  env.calendar_write(port, 1, entry);
  normal_axil(env);
  return cal;
}

// Size of a stored hint for frame d after the map frame, never the default size
uint16_t hinted_size(uint32_t round, uint32_t d) { return static_cast<uint16_t>(100 + 16 * round + d); }

// Maps of port 0 by epoch, with the size of the low-latency grant in each
struct StoreMaps {
  std::map<uint16_t, uint32_t> epoch_of_frame;
  std::map<uint32_t, int> low_size;
};

// Residues of the stored frames that a map reached after the change, modulo a power of two
uint32_t residues_reached(const StoreMaps& maps, uint32_t stored_epoch, uint32_t after_epoch, uint32_t modulus,
                          std::string& line) {
  uint32_t reached = 0;
  line.clear();
  for (uint32_t d = 1; d < kStoreFrames; ++d) {
    uint32_t first = 0;
    for (const auto& map : maps.low_size) {
      if (map.first > after_epoch && (map.first - stored_epoch - d) % modulus == 0) {
        first = map.first;
        break;
      }
    }
    reached += first != 0;
    line += first ? strf(" %u:%u", d, first - stored_epoch) : strf(" %u:none", d);
  }
  return reached;
}

// Move the frame syncs of port 0 and its SYNC nominal period to a new period from the next edge on,
// after a frame start
void set_sync_period(Env& env, uint32_t from, uint32_t to, uint32_t tolerance) {
  const uint64_t frames = env.timer(0).frames();
  env.wait_until([&] { return env.timer(0).frames() > frames; }, 2 * kNominalPeriod, "a frame start");

  // Write the period early in the frame, so that the next edge comes within T of it
  env.write(port_reg(0, kPortSync), to | (tolerance << 24));
  env.sync(0).set_period(to);
  env.sync(0).jump(static_cast<double>(to) - static_cast<double>(from));
}

}  // namespace

// Hints stored for every frame that the store holds, then a rate change before their frames: off for
// one frame and on again, 10G to 2.5G, and on the EPOCH_BITS = 9 build off until the stored epochs
// wrap. No hint stored before a change is used after it, whichever frame or epoch residue comes.
TB_TEST(test_hint_rate_off_store, "hint_rate_off_store", 881) {
  (void)args;
  const bool wrap = GD_TB_EPOCH_BITS < 16;
  const uint32_t epoch_span = 1u << GD_TB_EPOCH_BITS;
  env.set_watchdog((wrap ? 140 : 80) * 2 * kNominalPeriod);
  env.reset();
  PlanShape shape;
  shape.onus = 4;
  shape.allocs_per_onu = 2;
  shape.snapshot_offset = 0;
  shape.load = 0.5;
  PortPlan plan = make_plan(env.rng(), shape);
  const StoreCalendar cal = provision_store_calendar(env, 0, plan);
  apply_plan(env, 0, plan);
  env.write(kRegIrqGlbEn, 0xFF);
  env.start_sync(0, 100, kNominalPeriod);
  run_frames(env, 3, "lock");
  settle_commit(env, 0);
  rep().info("port 0: 10G, N 1, snapshot offset 0, calendar ONU %d with low-latency alloc %d (alloc-ID %u, default "
             "%u words) and periodic alloc %d, %zu dynamic allocs, EPOCH_BITS %d", cal.onu, cal.low_index,
             kLowAllocId, kLowDefault, cal.periodic_index, plan.allocs.size(), GD_TB_EPOCH_BITS);

  // Follow the epoch of every map and the size of its low-latency grant
  StoreMaps maps;
  env.set_frame_hook([&](const FrameEvent& event) {
    if (event.port == 0 && event.snapshot) maps.epoch_of_frame[event.map_frame] = event.epoch;
  });
  env.set_map_hook([&](int port, const std::vector<uint64_t>& beats) {
    if (port != 0 || beats.empty() || bits(beats[0], 63, 60) != kDescHeader) return;
    const auto epoch = maps.epoch_of_frame.find(static_cast<uint16_t>(bits(beats[0], 55, 40)));
    if (epoch == maps.epoch_of_frame.end()) return;
    int size = 0;
    for (size_t i = 1; i < beats.size(); ++i) {
      if (bits(beats[i], 63, 60) != kDescGrant) continue;
      const GrantDesc g = decode_grant(beats[i]);
      if (g.kind == 1 && static_cast<int>(g.tag & 0x3FF) == cal.low_index) size = static_cast<int>(g.size);
    }
    maps.low_size[epoch->second] = size;
  });

  // Store a hint for every frame that the store holds, away from the snapshots, and return the epoch of M
  uint32_t round = 0;
  const auto store_hints = [&](uint32_t first, uint32_t last) {
    wait_quiet(env, 0);
    const uint32_t epoch = env.timer(0).epoch();
    const uint16_t m = env.model().map_frame(0);
    const uint64_t accepted = env.hint().accepted();
    for (uint32_t d = first; d <= last; ++d) {
      env.hint().push(gd::HintFields::encode(0, kLowAllocId, static_cast<uint16_t>(m + d), hinted_size(round, d)));
    }
    env.wait_until([&] { return env.hint().pending() == 0; }, 1000, "the hints to be accepted");
    env.run(10);
    if (env.hint().accepted() - accepted != last - first + 1) rep().error("round %u: hints not all accepted", round);
    if (env.timer(0).epoch() != epoch) rep().error("round %u: a snapshot came while the hints were sent", round);
    return epoch;
  };

  // Commit a rate of port 0 and wait for the boundary that applies it, returning its epoch
  const auto commit_rate = [&](uint8_t rate) {
    env.write(port_reg(0, kPortCtrl), rate);
    env.commit(0);
    settle_commit(env, 0);
    return env.timer(0).epoch();
  };

  // Fail a hinted size in any map of an epoch after a change, and count the maps and residues
  uint64_t hinted_after = 0;
  const auto check_round = [&](const char* what, uint32_t stored, uint32_t change, uint32_t modulus) {
    uint64_t checked = 0;
    uint64_t hinted = 0;
    for (const auto& map : maps.low_size) {
      if (map.first < change) continue;
      ++checked;
      if (map.second != kLowDefault) {
        ++hinted;
        rep().error("%s: the map of epoch M%+d has a low-latency grant of %d words, not the default %u", what,
                    static_cast<int>(map.first - stored), map.second, kLowDefault);
      }
    }
    std::string line;
    const uint32_t reached = residues_reached(maps, stored, change - 1, modulus, line);
    hinted_after += hinted;
    rep().info("%s: %llu maps from epoch M%+d on, %llu of them with a hinted size. First map of each stored frame's "
               "residue modulo %u (d:epoch after M):%s", what, static_cast<unsigned long long>(checked),
               static_cast<int>(change - stored), static_cast<unsigned long long>(hinted), modulus, line.c_str());
    if (reached != kStoreFrames - 1) {
      rep().error("%s: %u of %u residues of the stored frames reached", what, reached, kStoreFrames - 1);
    }
    maps.low_size.clear();
  };

  // Hints for the next frames are used while the rate stays
  const uint32_t control = store_hints(2, 4);
  run_frames(env, 5, "hints used");
  uint32_t used = 0;
  for (uint32_t d = 2; d <= 4; ++d) {
    const auto map = maps.low_size.find(control + d);
    used += map != maps.low_size.end() && map->second == hinted_size(round, d);
  }
  rep().info("control: %u of 3 hints for frames M+2 to M+4 used without a rate change", used);
  if (used != 3) rep().error("control: hints were not used while the rate stayed");
  maps.low_size.clear();

  // Off for one frame and on again, the stored frames coming once the port is on
  ++round;
  uint32_t stored = store_hints(1, kStoreFrames - 1);
  const uint32_t off = commit_rate(0);
  const uint32_t on = commit_rate(2);
  rep().info("off and on: hints stored at epoch M, rate off at M%+d and on at M%+d", static_cast<int>(off - stored),
             static_cast<int>(on - stored));
  run_frames(env, kStoreFrames + 2, "after off and on");
  check_round("off and on", stored, on, kStoreFrames);

  // 10G to 2.5G, every stored frame keeping its map
  ++round;
  stored = store_hints(1, kStoreFrames - 1);
  const uint32_t slower = commit_rate(1);
  rep().info("10G to 2.5G: hints stored at epoch M, rate changed at M%+d", static_cast<int>(slower - stored));
  run_frames(env, kStoreFrames + 2, "after the rate change");
  check_round("10G to 2.5G", stored, slower, kStoreFrames);

  // Off until the stored epochs wrap, with short frames of a short nominal period while the port is off
  if (wrap) {
    ++round;
    stored = store_hints(1, kStoreFrames - 1);
    const uint32_t wrap_off = commit_rate(0);
    set_sync_period(env, kNominalPeriod, kFastPeriod, plan.sync_tolerance);
    const uint32_t fast_until = stored + epoch_span - 4;
    rep().info("wrap: hints stored at epoch M, rate off at M%+d, frames of %u cycles until M%+d", static_cast<int>(wrap_off - stored),
               kFastPeriod, static_cast<int>(fast_until - stored));
    env.wait_until([&] { return env.timer(0).epoch() >= fast_until; }, (epoch_span + 64) * kFastEpoch,
                   "the short frames");
    set_sync_period(env, kFastPeriod, kNominalPeriod, plan.sync_tolerance);
    const uint32_t wrap_on = commit_rate(2);
    rep().info("wrap: rate on at M%+d, %llu re-locks so far", static_cast<int>(wrap_on - stored),
               static_cast<unsigned long long>(env.sync_relocks(0)));
    if (wrap_on > stored + epoch_span) rep().error("wrap: the rate came on after the first wrapped stored epoch");
    run_frames(env, kStoreFrames + 2, "after the wrap");
    check_round("wrap", stored, wrap_on, epoch_span);
  } else {
    rep().info("wrap: not run, this build keeps 16-bit epochs");
  }
  env.set_frame_hook(nullptr);
  env.set_map_hook(nullptr);

  // No stored hint was counted or raised an event
  const FramerStats& s = env.framer(0).stats();
  rep().info("port 0: %llu maps, %llu differ from the model, %llu with a hinted size after a change, HINT_STALE %u",
             static_cast<unsigned long long>(s.maps), static_cast<unsigned long long>(s.mismatched_maps),
             static_cast<unsigned long long>(hinted_after), env.read_checked(kRegHintStale));
  env.check_hint_registers();
  final_checks(env, {0});
}

namespace {

// Where a round aims its FRAME_NUM write: cycles from the boundary, at a boundary that a window of the
// last cycle runs into or not, with a first write before it, or on a port that is off, and the cycle
// after the response's first pending cycle at which it aims a read
struct PendingRound {
  int64_t aim = 0;
  bool hold = false;
  bool twice = false;
  bool off = false;
  uint64_t phase = 0;
};

// Reads of STATUS [17] in one round, relative to the write's response and the boundary that took it
struct PendingTally {
  uint64_t reads = 0;
  uint64_t hit_targets = 0;
  uint64_t missed_targets = 0;
  std::string aimed;
  uint64_t ones = 0;
  uint64_t mismatches = 0;
  int64_t first_one = 0;
  int64_t last_one = 0;
  bool seen_one = false;
};

constexpr uint64_t kDenseCycles = 200;
constexpr uint64_t kSparseGap = 500;
constexpr uint64_t kReadSpacing = 3;

// Read cycles in priority order, each kept when it is far enough from the ones kept before it for one
// read to end before the next
std::vector<uint64_t> spaced_reads(const std::vector<uint64_t>& wanted) {
  std::vector<uint64_t> kept;
  for (const uint64_t cycle : wanted) {
    const bool near = std::any_of(kept.begin(), kept.end(), [&](uint64_t k) {
      return (cycle > k ? cycle - k : k - cycle) < kReadSpacing;
    });
    if (!near) kept.push_back(cycle);
  }
  return kept;
}

// Read STATUS of port 0 back to back near the write and the boundaries, and now and then between,
// until the model has taken the write and a few cycles more, each read against the model. A read is
// aimed at each reachable cycle of targets, and the others fill the time between.
PendingTally follow_pending(Env& env, uint64_t post, uint16_t value, uint64_t boundary, std::vector<uint64_t> targets,
                            AxilOpPtr& write, uint64_t& take) {
  PendingTally tally;
  AxilOpPtr read;
  uint64_t posted = 0;
  uint64_t aimed_at = 0;
  uint64_t accept_delay = 1;
  uint64_t duration = 4;
  uint64_t next_read = post > kDenseCycles ? post - kDenseCycles / 4 : 0;
  uint64_t taken_at = 0;
  std::sort(targets.begin(), targets.end());
  std::vector<std::pair<uint64_t, bool>> seen;
  for (;;) {
    const uint64_t now = env.cycle();
    if (!write && now >= post) write = env.axil().post_write(port_reg(0, kPortFrameNum), value);

    // Post at the cycle that puts the read cycle on the next target, and between targets only when
    // the read ends before that cycle
    while (!targets.empty() && targets.front() < now + 1 + accept_delay) {
      targets.erase(targets.begin());
      ++tally.missed_targets;
    }
    const uint64_t aimed = targets.empty() ? ~0ULL : targets.front() - 1 - accept_delay;
    const bool free = aimed == ~0ULL || now + duration <= aimed;
    if (!read && (now == aimed || (free && now >= next_read))) {
      read = env.axil().post_read(port_reg(0, kPortStatus));
      posted = now;
      aimed_at = now == aimed ? targets.front() : 0;
      if (now == aimed) targets.erase(targets.begin());
    }
    env.step();
    if (read && (read->done || read->aborted)) {
      const uint64_t read_cycle = read->addr_cycle + 1;
      accept_delay = read->addr_cycle - posted;
      duration = std::max<uint64_t>(env.cycle() - posted, duration);
      const bool bit = ((read->rdata >> kStFramePending) & 1) != 0;
      if (aimed_at != 0) {
        tally.hit_targets += read_cycle == aimed_at;
        tally.missed_targets += read_cycle != aimed_at;
        tally.aimed += strf(" S%+lld:%d", static_cast<long long>(read_cycle) - static_cast<long long>(boundary), bit);
      }
      const bool expected = env.frame_pending(0, read->addr_cycle);
      ++tally.reads;
      tally.ones += bit;
      seen.push_back({read_cycle, bit});
      if (bit != expected) {
        if (tally.mismatches < 4) {
          rep().error("STATUS read in cycle %llu: [17] is %d, the model gives %d", static_cast<unsigned long long>(read_cycle),
                      bit, expected);
        }
        ++tally.mismatches;
      }
      read = nullptr;
      const FrameTimer& timer = env.timer(0);
      const uint64_t to_next = timer.next_snapshot_estimate() > env.cycle() ? timer.next_snapshot_estimate() - env.cycle() : 0;
      const bool near = env.cycle() < post + kDenseCycles || to_next < kDenseCycles ||
                        env.cycle() < timer.last_snapshot() + kDenseCycles;
      next_read = env.cycle() + (near ? 0 : kSparseGap);
    }
    if (write && write->done && taken_at == 0) {
      env.model().advance(env.cycle());
      if (!env.model().frame_load_pending(0) && env.cycle() > write->resp_cycle + 1) {
        taken_at = env.cycle();
        take = env.timer(0).last_boundary();
      }
    }
    if (taken_at && env.cycle() >= take + kDenseCycles / 4 && !read) break;
  }
  tally.missed_targets += targets.size();
  for (const auto& sample : seen) {
    if (!sample.second) continue;
    const int64_t from_write = static_cast<int64_t>(sample.first) - static_cast<int64_t>(write->resp_cycle);
    const int64_t to_take = static_cast<int64_t>(sample.first) - static_cast<int64_t>(take);
    if (!tally.seen_one) tally.first_one = from_write;
    tally.last_one = to_take;
    tally.seen_one = true;
  }
  return tally;
}

}  // namespace

// FRAME_NUM writes answered a few cycles before a boundary, in it and after it, at boundaries that a
// window of the last cycle runs into and at others, and on a port that is off, with STATUS read back
// to back around the write and the boundary that takes it. Bit 17 must follow the model in every read.
TB_TEST(test_frame_num_pending, "frame_num_pending", 882) {
  std::vector<PendingRound> rounds = {
      {-6, false, false, false, 0}, {-3, false, false, false, 0}, {-3, false, false, false, 1},
      {-2, false, false, false, 0}, {-1, false, false, false, 0}, {0, false, false, false, 0},
      {1, false, false, false, 0},  {-2, false, true, false, 0},  {-4, true, false, false, 0},
      {-1, true, false, false, 0},  {0, true, false, false, 0},   {-1, false, false, true, 0},
  };
  (void)args;
  env.set_watchdog((rounds.size() * 6 + 20) * 2 * kNominalPeriod);
  env.reset();

  // 2.5G at N = 1 with a discovery window every other frame that runs 80 words into the next cycle
  PlanShape shape;
  shape.onus = 8;
  shape.allocs_per_onu = 2;
  shape.rate = 1;
  shape.snapshot_offset = 20000;
  shape.load = 0.8;
  PortPlan plan = make_plan(env.rng(), shape);
  const uint32_t length = kFrameWords2G5 + 80;
  env.write(port_reg(0, kPortDiscovery), 2u | (length << 16));
  apply_plan(env, 0, plan);

  // A write to the unlocked port loads at once and never shows as pending
  fast_axil(env);
  const uint64_t offered = env.cycle();
  AxilOpPtr unlocked = env.axil().post_write(port_reg(0, kPortFrameNum), 0x4000);
  env.wait_until([&] { return unlocked->done; }, 1000, "the FRAME_NUM write");
  uint64_t latency = unlocked->resp_cycle - offered;
  env.check_status(0);
  env.start_sync(0, 100, kNominalPeriod);
  run_frames(env, 3, "lock");
  settle_commit(env, 0);
  rep().info("port 0: 2.5G, N 1, discovery every other frame with windows of %u words, FRAME_NUM 0x4000 written "
             "while unlocked, writes answered %llu cycles after they are offered", length,
             static_cast<unsigned long long>(latency));

  std::map<std::string, uint64_t> landed;
  uint64_t total_reads = 0;
  uint64_t total_ones = 0;
  uint64_t total_mismatches = 0;
  for (size_t r = 0; r < rounds.size(); ++r) {
    const PendingRound& round = rounds[r];
    fast_axil(env);
    if (round.off && env.model().active_cfg(0).rate != 0) {
      env.write(port_reg(0, kPortCtrl), 0);
      env.commit(0);
      settle_commit(env, 0);
    }

    // Wait for a cycle after whose boundary the window of the last cycle runs into the next one, or not
    env.wait_until(
        [&] {
          const FrameTimer& timer = env.timer(0);
          const bool settled = env.cycle() > timer.last_snapshot() + 3000 && !env.model().frame_load_pending(0) &&
                               timer.next_snapshot_estimate() > env.cycle() + 5000;
          return settled && (env.model().window_carry(0) > 0) == round.hold;
        },
        12 * kNominalPeriod, round.hold ? "a window that runs into the next cycle" : "a cycle without one");
    const uint64_t boundary = env.timer(0).next_snapshot_estimate();
    const uint16_t value = static_cast<uint16_t>(env.rng().next());
    if (round.twice) {
      const uint64_t first_post = boundary - 40 - latency;
      env.wait_until([&] { return env.cycle() >= first_post; }, 2 * kNominalPeriod, "the first write");
      env.axil().post_write(port_reg(0, kPortFrameNum), static_cast<uint16_t>(value ^ 0x5555));
    }
    const uint64_t post = static_cast<uint64_t>(static_cast<int64_t>(boundary) + round.aim) - latency;
    const uint64_t next = boundary + kNominalPeriod;
    const std::vector<uint64_t> targets =
        spaced_reads({post + latency + 1 + round.phase, boundary, boundary - 1, next - 1, next, boundary + 1, next + 1});
    AxilOpPtr write;
    uint64_t take = 0;
    const PendingTally tally = follow_pending(env, post, value, boundary, targets, write, take);
    if (write->resp != kRespOkay) rep().error("round %zu: FRAME_NUM write answered %u", r, write->resp);
    const int64_t at = static_cast<int64_t>(write->resp_cycle) - static_cast<int64_t>(boundary);
    latency = write->resp_cycle - post;
    const std::string kind = round.off ? "off" : round.hold ? "held" : "taken";
    ++landed[strf("%s S%+lld", kind.c_str(), static_cast<long long>(at))];
    total_reads += tally.reads;
    total_ones += tally.ones;
    total_mismatches += tally.mismatches;
    const std::string span = tally.seen_one ? strf("1 from W%+lld to T%+lld", static_cast<long long>(tally.first_one),
                                                   static_cast<long long>(tally.last_one))
                                            : std::string("never 1");
    rep().info("round %zu: FRAME_NUM %u%s answered at S%+lld of a boundary %s, taken %lld cycles after S; %llu STATUS "
               "reads, %llu of %llu aimed cycles read (%s), [17] %s, %llu differ from the model", r, value,
               round.twice ? " after a first write" : "", static_cast<long long>(at),
               round.off ? "of a port that is off" : round.hold ? "that a window runs into" : "without a window into it",
               static_cast<long long>(take) - static_cast<long long>(boundary),
               static_cast<unsigned long long>(tally.reads), static_cast<unsigned long long>(tally.hit_targets),
               static_cast<unsigned long long>(tally.hit_targets + tally.missed_targets),
               tally.aimed.empty() ? "none" : tally.aimed.substr(1).c_str(), span.c_str(),
               static_cast<unsigned long long>(tally.mismatches));

    // FRAME_NUM reads the written number once the frame that takes it has started
    normal_axil(env);
    const uint16_t before = env.timer(0).frame();
    env.wait_until([&] { return env.timer(0).frame() != before; }, 2 * kNominalPeriod, "the next frame start");
    env.wait_until([&] { return env.timer(0).count() >= 1000; }, kNominalPeriod, "the early part of the frame");
    const uint32_t number = env.read(port_reg(0, kPortFrameNum)) & 0xFFFF;
    if (number != env.timer(0).frame()) {
      rep().error("round %zu: FRAME_NUM reads %u, the reference frame is %u", r, number, env.timer(0).frame());
    }
  }

  // Fail a run that did not reach the cases
  std::string line;
  for (const auto& entry : landed) line += strf(" %s:%llu", entry.first.c_str(), static_cast<unsigned long long>(entry.second));
  const FramerStats& s = env.framer(0).stats();
  rep().info("writes answered at%s; %llu STATUS reads, %llu with [17] set, %llu differ from the model; %llu windows, "
             "%llu into the next frame, %llu maps differ from the model", line.c_str(),
             static_cast<unsigned long long>(total_reads), static_cast<unsigned long long>(total_ones),
             static_cast<unsigned long long>(total_mismatches), static_cast<unsigned long long>(s.windows),
             static_cast<unsigned long long>(s.spilled_windows), static_cast<unsigned long long>(s.mismatched_maps));
  for (const char* needed : {"taken S-1", "taken S+0", "held S-1", "held S+0"}) {
    if (!landed.count(needed)) rep().error("no write was answered at %s", needed);
  }
  if (total_mismatches) rep().error("%llu STATUS reads differ from the model in bit 17", static_cast<unsigned long long>(total_mismatches));
  final_checks(env, {0});
}

namespace {

// End of each window placement of a port, from the rise of dyn_ready_o after its boundary
struct PlaceEnds {
  int port = 0;
  uint64_t boundary = 0;
  bool commit = false;
  bool low = false;
  bool ended = true;
  bool last = false;
  std::vector<uint64_t> commit_ends;
  std::vector<uint64_t> plain_ends;
  uint64_t no_end = 0;

  void on_boundary(uint64_t cycle, bool applied) {
    if (!ended) ++no_end;
    boundary = cycle;
    commit = applied;
    low = false;
    ended = false;
  }
  void on_cycle(uint64_t cycle, bool ready) {
    if (!ready) low = true;
    if (!ended && low && ready) {
      ended = true;
      (commit ? commit_ends : plain_ends).push_back(cycle - boundary);
    }
    last = ready;
  }
};

std::string spread(std::vector<uint64_t> ends) {
  if (ends.empty()) return "none";
  std::sort(ends.begin(), ends.end());
  return strf("%zu, %llu to %llu cycles, median %llu", ends.size(), static_cast<unsigned long long>(ends.front()),
              static_cast<unsigned long long>(ends.back()), static_cast<unsigned long long>(ends[ends.size() / 2]));
}

}  // namespace

// Window placements that end late: port 0 at N = 4 with a commit at every boundary that copies every
// provisioned entry, discovery windows of about a frame that move and run into the next frame and the
// next cycle, and a full ranging queue, while port 1 keeps the allocator busy around port 0's
// boundaries. Every map is compared with the model.
TB_TEST(test_placement_end_late, "placement_end_late", 883) {
  const uint64_t cycles = scaled(6, args);
  env.set_watchdog((4 * cycles + 30) * 2 * kNominalPeriod);
  env.reset();

  // Port 0: dynamic ONUs and the calendar whose first two slots decide whether a window may run on
  PlanShape shape;
  shape.onus = 48;
  shape.allocs_per_onu = 4;
  shape.cycle_code = 2;
  shape.snapshot_offset = 20000;
  shape.load = 1.3;
  PortPlan plan = make_plan(env.rng(), shape);
  const CalPlan cal = spill_calendar(env, plan);
  uint32_t region = 0;
  const std::vector<uint32_t> anchors = spill_anchors(cal, plan.setup.profile[0], region);
  const uint32_t spill = (anchors[1] + anchors[2]) / 2;
  const uint32_t length = kFrameWords10G - region + spill;
  fast_axil(env);
  for (const OnuSpec& onu : cal.onus) env.provision_onu(0, onu);
  for (const AllocSpec& alloc : cal.allocs) env.provision_alloc(0, alloc);
  for (const auto& entry : cal.entries) env.calendar_write(0, entry.first, entry.second);
  env.write(port_reg(0, kPortDiscovery), 3u | (length << 16));
  apply_plan(env, 0, plan);

  // Port 1: 200 ONUs of 4 allocs overloaded at N = 1, its snapshots 600 cycles ahead of port 0's
  PlanShape busy_shape;
  busy_shape.onus = 200;
  busy_shape.allocs_per_onu = 4;
  busy_shape.snapshot_offset = 20000;
  busy_shape.load = 1.6;
  const PortPlan busy = make_plan(env.rng(), busy_shape);
  apply_plan(env, 1, busy);
  env.start_sync(0, 1000, kNominalPeriod);
  env.start_sync(1, 400, kNominalPeriod);
  run_frames(env, 3, "lock");
  settle_commit(env, 0);
  settle_commit(env, 1);
  rep().info("port 0: %zu dynamic allocs, calendar region %u words, N 4, discovery every 3 frames with windows of %u "
             "words that run %u words into the next frame; port 1: %zu allocs at N 1", plan.allocs.size(), region,
             length, spill, busy.allocs.size());

  // Follow the end of each placement of port 0
  std::string reason;
  if (!env.probes().resolve(env.context(), reason)) rep().fatal("probes cannot be read: %s", reason.c_str());
  PlaceEnds ends;
  uint64_t carried = 0;
  env.set_snap_hook([&](int port, const FrameEvent& event, const gd::SnapInfo& info) {
    if (port != 0 || !info.boundary) return;
    ends.on_boundary(event.cycle, info.commit_applied);
    carried += env.model().window_carry(0) > 0;
  });
  env.set_step_hook([&](uint64_t cycle) { ends.on_cycle(cycle, env.probes().now("place_ready", 0) != 0); });

  // Every cycle: a full ranging queue, every provisioned entry written again and a commit
  std::vector<int> ranged;
  for (size_t i = 0; i < plan.onus.size(); i += 4) ranged.push_back(plan.onus[i].onu);
  size_t next_range = 0;
  uint64_t commits = 0;
  for (uint64_t c = 0; c < cycles; ++c) {
    const uint64_t id = env.cycle_id(0);
    env.wait_until([&] { return env.cycle_id(0) > id; }, 5 * kNominalPeriod, "a boundary of port 0");
    wait_quiet(env, 0);
    fast_axil(env);
    while (env.model().range_queue(0) < gd::kRangeQueueDepth) {
      env.write(port_reg(0, kPortRangeCmd), static_cast<uint32_t>(ranged[next_range++ % ranged.size()]));
    }
    for (const AllocSpec& alloc : plan.allocs) env.provision_alloc(0, alloc);
    for (const OnuSpec& onu : plan.onus) env.provision_onu(0, onu);
    for (const AllocSpec& alloc : cal.allocs) env.provision_alloc(0, alloc);
    for (const auto& entry : cal.entries) env.calendar_write(0, entry.first, entry.second);
    env.commit(0);
    ++commits;
    normal_axil(env);
    rep().info("cycle %llu of %llu: ranging queue %zu, commit requested, placements ended so far after commits: %s",
               static_cast<unsigned long long>(c + 1), static_cast<unsigned long long>(cycles),
               env.model().range_queue(0), spread(ends.commit_ends).c_str());
  }
  run_frames(env, 8, "the last cycles");
  env.set_step_hook(nullptr);
  env.set_snap_hook(nullptr);

  // Fail a run whose placements did not end late, or that did not reach the windows
  const uint32_t opened = env.read_checked(port_reg(0, kPortCntWinOpen));
  const uint32_t moved = env.read_checked(port_reg(0, kPortCntWinMoved));
  const uint32_t skipped = env.read_checked(port_reg(0, kPortCntWinSkip));
  env.drain_eqd(0);
  const FramerStats& s = env.framer(0).stats();
  const uint64_t latest = ends.commit_ends.empty() ? 0 : *std::max_element(ends.commit_ends.begin(), ends.commit_ends.end());
  rep().info("port 0: placements ended after boundaries with a commit: %s; without: %s; %llu boundaries without an "
             "end seen", spread(ends.commit_ends).c_str(), spread(ends.plain_ends).c_str(),
             static_cast<unsigned long long>(ends.no_end));
  rep().info("port 0: %llu commits requested, windows opened %u, moved %u, skipped %u; %llu windows seen, %llu into "
             "the next frame, %llu boundaries after a window into the next cycle, %llu ranging grants answered; %llu "
             "maps, %llu differ from the model", static_cast<unsigned long long>(commits), opened, moved, skipped,
             static_cast<unsigned long long>(s.windows), static_cast<unsigned long long>(s.spilled_windows),
             static_cast<unsigned long long>(carried), static_cast<unsigned long long>(env.onus(0).ranging().grants),
             static_cast<unsigned long long>(s.maps), static_cast<unsigned long long>(s.mismatched_maps));
  if (latest < kLatePlacement) rep().error("no placement ended %llu cycles or more after its boundary", static_cast<unsigned long long>(kLatePlacement));
  if (carried == 0) rep().error("no window ran into the next cycle");
  if (env.onus(0).ranging().grants == 0) rep().error("no ranging window was placed");
  final_checks(env, {0, 1});
}

}  // namespace tb
