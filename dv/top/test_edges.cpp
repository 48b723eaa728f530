// Parked entries after a commit copy and ranging register edges

#include <algorithm>
#include <iterator>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb_cal.h"
#include "tb_plan.h"
#include "tb_power.h"
#include "tb_report.h"
#include "tb_test.h"

namespace tb {

namespace {

constexpr int kParkPort = 0;
constexpr int kAllocsPerOnu = 4;
constexpr double kReadTarget = 4.0;

// Table reads, parks, returns and list reads of one port, from the probe totals
struct ParkCounts {
  uint64_t reads = 0;
  uint64_t parked = 0;
  uint64_t returned = 0;
  uint64_t list_reads = 0;

  ParkCounts since(const ParkCounts& before) const {
    return {reads - before.reads, parked - before.parked, returned - before.returned,
            list_reads - before.list_reads};
  }
};

ParkCounts park_counts(Env& env, int port) {
  ParkCounts counts;
  std::map<std::string, int> seen;
  for (const ProbeValue& value : env.probes().values()) {
    // Take the probes of the port, listed in port order with two RAM halves a port for the reads
    const int index = seen[value.label]++;
    const bool halves = value.label == "est_read" || value.label == "list_read";
    if ((halves ? index / 2 : index) != port) continue;
    if (value.label == "est_read") counts.reads += value.total;
    if (value.label == "list_read") counts.list_reads += value.total;
    if (value.label == "park_push") counts.parked += value.total;
    if (value.label == "park_return") counts.returned += value.total;
  }
  return counts;
}

// Every eighth ONU awake with one active alloc, the others asleep with fixed words on every
// alloc, so that the gather parks all of their entries
PortPlan parked_plan(Env& env) {
  PortPlan plan;
  plan.setup.rate = 2;
  plan.setup.cycle_code = 0;
  plan.setup.snapshot_offset = 10000;
  plan.setup.poll_log2 = 7;
  plan.setup.poll_words = 4;
  for (int i = 0; i < 3; ++i) {
    plan.setup.profile[i].guard = static_cast<uint8_t>(6 + 2 * i);
    plan.setup.profile[i].preamble = static_cast<uint8_t>(10 + 3 * i);
    plan.setup.profile[i].fec = false;
  }
  for (int i = 0; i < kOnus; ++i) {
    OnuSpec onu;
    onu.onu = i;
    onu.profile = static_cast<uint8_t>(i % 3);
    onu.report_alloc = static_cast<uint16_t>(i * kAllocsPerOnu);
    onu.eqd = kNominalPeriod + env.rng().below(kNominalPeriod);
    onu.sleep_frames = 100;
    onu.aware_frames = 1;
    plan.onus.push_back(onu);
  }
  for (int i = 0; i < kOnus * kAllocsPerOnu; ++i) {
    AllocSpec a;
    a.index = i;
    a.onu = i / kAllocsPerOnu;
    a.alloc_id = static_cast<uint16_t>(i);
    a.elig = static_cast<uint8_t>(1 + (i & 1));
    a.weight = static_cast<uint8_t>(env.rng().range(1, 255));
    const bool active = i % 32 == 0;
    const bool sleeper = a.onu % 8 != 0;
    a.fixed = active || sleeper ? 4 : 0;
    a.assured = 20;
    a.maximum = a.fixed + 3 * a.assured + 64;
    a.rate = active ? 300 : 0;
    plan.allocs.push_back(a);
  }
  return plan;
}

bool busy(const AllocSpec& a) { return a.fixed != 0 || a.rate != 0; }

// Parked entries as *Active-alloc bitmap* in *Gerygone-DBA allocation and packing* gives them,
// kept from the plan and the model's power states at each gather
class ParkBook {
 public:
  explicit ParkBook(const PortPlan& plan) : allocs_(plan.allocs) {}

  // Apply one gather: the returns, then the parks of busy entries whose ONU sleeps in the job
  void gather(Env& env, bool return_all) {
    returned_ = 0;
    parked_ = 0;
    active_ = 0;
    if (return_all) {
      returned_ = lists_size();
      lists_.clear();
    } else {
      for (auto it = lists_.begin(); it != lists_.end();) {
        if (asleep_.count(it->first) && !env.model().power(kParkPort, it->first).sleeping()) {
          returned_ += it->second.size();
          it = lists_.erase(it);
        } else {
          ++it;
        }
      }
    }
    std::set<int> in_list;
    for (const auto& list : lists_) in_list.insert(list.second.begin(), list.second.end());
    for (const AllocSpec& a : allocs_) {
      if (!busy(a)) continue;
      if (!env.model().power(kParkPort, a.onu).sleeping()) {
        ++active_;
        continue;
      }
      if (in_list.count(a.index)) continue;
      lists_[a.onu].insert(a.index);
      ++parked_;
    }
    asleep_.clear();
    for (int onu = 0; onu < kOnus; ++onu) {
      if (env.model().power(kParkPort, onu).sleeping()) asleep_.insert(onu);
    }
  }

  AllocSpec& alloc(int index) { return allocs_[static_cast<size_t>(index)]; }
  uint64_t lists_size() const {
    uint64_t size = 0;
    for (const auto& list : lists_) size += list.second.size();
    return size;
  }
  bool parked(int index) const {
    for (const auto& list : lists_) {
      if (list.second.count(index)) return true;
    }
    return false;
  }
  uint64_t returned() const { return returned_; }
  uint64_t parked_now() const { return parked_; }
  uint64_t active() const { return active_; }

 private:
  std::vector<AllocSpec> allocs_;
  std::map<int, std::set<int>> lists_;
  std::set<int> asleep_;
  uint64_t returned_ = 0;
  uint64_t parked_ = 0;
  uint64_t active_ = 0;
};

// One frame of the parking port, from its snapshot to the next
struct FrameSample {
  uint16_t frame = 0;
  bool commit = false;
  ParkCounts at;
  uint64_t active = 0;
  uint64_t expect_parked = 0;
  uint64_t expect_returned = 0;
};

}  // namespace

// A commit copy that writes an entry of a sleeping ONU whose entries are parked, then wakes, with
// the table reads per active alloc counted in every frame of the port
TB_TEST(test_commit_parked_reads, "commit_parked_reads", 901) {
  const uint64_t rounds = std::min<uint64_t>(4, std::max<uint64_t>(3, scaled(4, args)));
  env.set_watchdog((rounds * 4 + 20) * 2 * kNominalPeriod);
  env.reset();
  PortPlan plan = parked_plan(env);
  apply_plan(env, kParkPort, plan);
  fast_axil(env);
  for (const OnuSpec& onu : plan.onus) {
    if (onu.onu % 8 != 0) power_command(env, kParkPort, onu.onu, 2);
  }
  normal_axil(env);

  std::string reason;
  if (!env.probes().resolve(env.context(), reason)) rep().fatal("probes cannot be read: %s", reason.c_str());
  env.probes().clear();
  env.enable_probes(true);

  // Sample the probes at every snapshot of the port and follow the parked lists of the bitmap rules
  ParkBook book(plan);
  std::vector<FrameSample> samples;
  std::vector<std::pair<int, AllocSpec>> staged;
  bool copy_of_parked = false;
  env.set_snap_hook([&](int port, const FrameEvent& event, const gd::SnapInfo& info) {
    if (port != kParkPort) return;
    FrameSample sample;
    sample.frame = event.map_frame;
    sample.at = park_counts(env, kParkPort);
    sample.commit = info.commit_applied && copy_of_parked;
    if (info.commit_applied) {
      for (const auto& change : staged) book.alloc(change.first) = change.second;
      staged.clear();
      copy_of_parked = false;
    }
    book.gather(env, sample.commit);
    sample.active = book.active();
    sample.expect_parked = book.parked_now();
    sample.expect_returned = book.returned();
    samples.push_back(sample);
  });
  env.start_sync(kParkPort, 100, kNominalPeriod);
  run_frames(env, 3, "park the entries of the sleeping ONUs");
  const uint64_t parked_all = static_cast<uint64_t>(kOnus - kOnus / 8) * kAllocsPerOnu;
  rep().info("port %d: %llu of %d ONUs asleep, %llu entries parked by the bitmap rules", kParkPort,
             static_cast<unsigned long long>(env.model().sleeping_count(kParkPort)), kOnus,
             static_cast<unsigned long long>(book.lists_size()));
  if (book.lists_size() != parked_all) {
    rep().error("%llu of %llu entries parked before the first commit, so the case is not reached",
                static_cast<unsigned long long>(book.lists_size()), static_cast<unsigned long long>(parked_all));
  }
  const size_t first_measured = samples.size();

  // Each round writes one parked entry through a commit and wakes ONUs after it, or at its boundary
  static const char* const kKinds[] = {"fixed words of a parked entry changed",
                                       "parked entry moved to another sleeping ONU",
                                       "parked entry changed with wakes at the commit's boundary",
                                       "parked entry moved to an awake ONU"};
  WakeTracker tracker(env);
  for (uint64_t round = 0; round < rounds; ++round) {
    const int kind = static_cast<int>(round);
    const int owner = 8 * static_cast<int>(round) + 9;
    const int index = owner * kAllocsPerOnu + 1 + kind % 3;
    AllocSpec change = book.alloc(index);
    if (!book.parked(index) || !env.model().power(kParkPort, owner).sleeping()) {
      rep().error("round %llu: alloc %d of ONU %d is not parked, so the case is not reached",
                  static_cast<unsigned long long>(round), index, owner);
    }
    std::vector<int> woken = {owner};
    if (kind == 0 || kind == 2) {
      change.fixed = 9;
      change.maximum = change.fixed + 3 * change.assured + 64;
      woken.push_back(owner + 2);
    } else if (kind == 1) {
      change.onu = owner + 1;
      woken.push_back(owner + 1);
    } else {
      change.onu = owner - 1;
    }

    // Write the entry and request the commit away from the snapshot
    wait_quiet(env, kParkPort);
    fast_axil(env);
    env.provision_alloc(kParkPort, change);
    staged.emplace_back(index, change);
    copy_of_parked = true;
    env.commit(kParkPort);
    if (kind == 2) {
      for (int onu : woken) tracker.offer(kParkPort, onu, env.cycle());
    }
    normal_axil(env);
    rep().info("round %llu: %s, alloc %d of ONU %d%s", static_cast<unsigned long long>(round), kKinds[kind], index,
               owner, change.onu != owner ? strf(" to ONU %d", change.onu).c_str() : "");

    // Wake the ONUs after the commit's boundary, then send them back to sleep a frame later
    const uint64_t previous = env.timer(kParkPort).last_snapshot();
    env.wait_until([&] { return env.timer(kParkPort).last_snapshot() != previous; }, 2 * kNominalPeriod,
                   "the commit's boundary");
    wait_quiet(env, kParkPort);
    if (kind != 2) {
      for (int onu : woken) tracker.offer(kParkPort, onu, env.cycle());
    }
    run_frames(env, 1, "woken ONUs");
    fast_axil(env);
    for (int onu : woken) power_command(env, kParkPort, onu, 2);
    normal_axil(env);
    run_frames(env, 1, "woken ONUs back to sleep");
  }
  run_frames(env, 1, "parked again");
  env.set_snap_hook(nullptr);
  env.enable_probes(false);

  // Check every frame against the parked lists of the bitmap rules, and the frames after the warm-up
  // against the read target
  uint64_t commit_frames = 0;
  double worst_other = 0.0;
  double worst_commit = 0.0;
  uint64_t reads_other = 0;
  uint64_t active_other = 0;
  uint64_t returned_all = 0;
  for (size_t k = 0; k + 1 < samples.size(); ++k) {
    const FrameSample& s = samples[k];
    const ParkCounts seen = samples[k + 1].at.since(s.at);
    const double per_alloc = s.active ? static_cast<double>(seen.reads) / static_cast<double>(s.active) : 0.0;
    rep().info("frame %u%s: %llu table reads for %llu active allocs, %.2f per active alloc, %llu parked "
               "(expected %llu), %llu returned by the return walk (%llu by the bitmap rules), %llu list reads",
               s.frame, s.commit ? " after a commit copy of a parked entry" : "",
               static_cast<unsigned long long>(seen.reads), static_cast<unsigned long long>(s.active), per_alloc,
               static_cast<unsigned long long>(seen.parked), static_cast<unsigned long long>(s.expect_parked),
               static_cast<unsigned long long>(seen.returned), static_cast<unsigned long long>(s.expect_returned),
               static_cast<unsigned long long>(seen.list_reads));
    if (seen.parked != s.expect_parked) {
      rep().error("frame %u: %llu entries parked, the bitmap rules give %llu", s.frame,
                  static_cast<unsigned long long>(seen.parked), static_cast<unsigned long long>(s.expect_parked));
    }
    if (!s.commit && seen.returned != s.expect_returned) {
      rep().error("frame %u: %llu entries returned by wakes, the lists of the woken ONUs hold %llu", s.frame,
                  static_cast<unsigned long long>(seen.returned),
                  static_cast<unsigned long long>(s.expect_returned));
    }
    if (k < first_measured) continue;
    if (s.commit) {
      ++commit_frames;
      returned_all += s.expect_returned;
      worst_commit = std::max(worst_commit, per_alloc);
      if (per_alloc > kReadTarget) {
        rep().info("frame %u: %.2f table reads per active alloc, above the target of at most 4, because the "
                   "gather after a commit copy of a parked entry returns and reads every parked entry of the "
                   "port", s.frame, per_alloc);
      }
      continue;
    }
    reads_other += seen.reads;
    active_other += s.active;
    worst_other = std::max(worst_other, per_alloc);
    if (per_alloc > kReadTarget) {
      rep().error("frame %u: %.2f table reads per active alloc, above 4", s.frame, per_alloc);
    }
  }
  rep().info("%llu frames after a commit copy of a parked entry, %llu parked entries returned by them, worst "
             "%.2f table reads per active alloc there (target at most 4)",
             static_cast<unsigned long long>(commit_frames), static_cast<unsigned long long>(returned_all),
             worst_commit);
  rep().info("other frames: %.2f table reads per active alloc, worst frame %.2f (target at most 4)",
             active_other ? static_cast<double>(reads_other) / static_cast<double>(active_other) : 0.0,
             worst_other);
  if (commit_frames != rounds) {
    rep().error("%llu of %llu commits with a parked entry were applied", static_cast<unsigned long long>(commit_frames),
                static_cast<unsigned long long>(rounds));
  }
  tracker.check_overdue(2);
  tracker.report("wakes after a commit copy of a parked entry");
  final_checks(env, {kParkPort});
}

namespace {

constexpr int kRangePort = 0;

// Dynamic port at N = 2 with a ranging window of 1,500 words for each request and no discovery
// window, locked with its first commit applied
PortPlan start_ranging_port(Env& env) {
  PlanShape shape;
  shape.onus = 16;
  shape.allocs_per_onu = 2;
  shape.cycle_code = 1;
  shape.snapshot_offset = 20000;
  shape.load = 1.2;
  PortPlan plan = make_plan(env.rng(), shape);
  env.write(port_reg(kRangePort, kPortDiscovery), 1500u << 16);
  env.onus(kRangePort).set_ranging_errors(false);
  apply_plan(env, kRangePort, plan);
  env.start_sync(kRangePort, 100, kNominalPeriod);
  run_frames(env, 3, "lock");
  settle_commit(env, kRangePort);
  return plan;
}

// Snapshots of the ranging port, each marked as a boundary or not. Build it before the port locks,
// so that it sees every snapshot.
class SnapshotBook {
 public:
  explicit SnapshotBook(Env& env) : env_(env) {
    env_.set_frame_hook([this](const FrameEvent& event) {
      if (event.port != kRangePort || !event.snapshot) return;
      boundary_ = event.boundary;
      kinds_[event.cycle] = event.boundary;
    });
  }
  ~SnapshotBook() { env_.set_frame_hook(nullptr); }

  // Fail an aim whose snapshot did not come in its cycle or was of the other kind
  void check(uint64_t snap, bool boundary) {
    env_.wait_until([&] { return env_.timer(kRangePort).last_snapshot() >= snap; }, 2 * kNominalPeriod,
                    "the aimed snapshot");
    const auto it = kinds_.find(snap);
    if (it == kinds_.end()) {
      rep().error("no snapshot of port %d came in the aimed cycle %llu", kRangePort, static_cast<unsigned long long>(snap));
    } else if (it->second != boundary) {
      rep().error("the snapshot in cycle %llu is %sa boundary, the aim wanted %s",
                  static_cast<unsigned long long>(snap), it->second ? "" : "not ", boundary ? "one" : "none");
    }
  }

  // Wait until the port is away from its snapshots and the next one is of the wanted kind, which
  // at N = 2 is the other kind than the last, and give its cycle
  uint64_t next(bool boundary) {
    for (;;) {
      wait_quiet(env_, kRangePort);
      if (boundary_ != boundary) return env_.timer(kRangePort).next_snapshot_estimate();
      const uint64_t last = env_.timer(kRangePort).last_snapshot();
      env_.wait_until([&] { return env_.timer(kRangePort).last_snapshot() != last; }, 2 * kNominalPeriod,
                      "the next snapshot");
    }
  }

 private:
  Env& env_;
  bool boundary_ = false;
  std::map<uint64_t, bool> kinds_;
};

// Queue ranging requests away from the snapshots, each expected to be taken
void fill_queue(Env& env, const std::vector<int>& onus, size_t& next, size_t depth) {
  wait_quiet(env, kRangePort);
  env.model().advance(env.cycle());
  fast_axil(env);
  for (size_t queued = env.model().range_queue(kRangePort); queued < depth; ++queued) {
    const int onu = onus[next++ % onus.size()];
    const uint8_t resp = env.write(port_reg(kRangePort, kPortRangeCmd), static_cast<uint32_t>(onu));
    if (resp != kRespOkay) rep().error("RANGE_CMD for ONU %d with %zu queued answered %u", onu, queued, resp);
  }
  normal_axil(env);
}

// Write a RANGE_CMD whose response comes aim cycles from a snapshot, given the write latency
AxilOpPtr aimed_range_cmd(Env& env, uint64_t snap, int64_t aim, uint64_t latency, int onu) {
  const uint64_t post = static_cast<uint64_t>(static_cast<int64_t>(snap) + aim) - latency;
  env.wait_until([&] { return env.cycle() >= post; }, 2 * kNominalPeriod, "the aimed cycle");
  fast_axil(env);
  AxilOpPtr op = env.axil().post_write(port_reg(kRangePort, kPortRangeCmd), static_cast<uint32_t>(onu));
  env.wait_until([&] { return op->done; }, kNominalPeriod, "the aimed RANGE_CMD write");
  normal_axil(env);
  return op;
}

std::string offsets_line(const std::map<int64_t, uint64_t>& landed) {
  std::string line;
  for (const auto& entry : landed) {
    line += strf(" S%+lld:%llu", static_cast<long long>(entry.first), static_cast<unsigned long long>(entry.second));
  }
  return line.empty() ? " none" : line;
}

// Snapshot kinds that a RANGE_CMD is aimed at
enum RangeAimKind { kAimSnapshot = 0, kAimBoundary = 1, kAimCommit = 2 };
const char* const kRangeAimNames[] = {"snapshot that is not a boundary", "boundary", "boundary with a commit"};

struct RangeAim {
  RangeAimKind kind;
  int64_t offset;
};

// RANGE_CMD written with 8 requests queued, away from the snapshots and answered at chosen
// offsets from a snapshot. A round queues the ONU of the last aimed request first, so that an
// aimed request that the design and the model judge apart leaves both queues with the same ONUs
// after the next round's requests.
void range_full(Env& env, const std::vector<RangeAim>& aims) {
  constexpr int kAttempts = 3;
  env.set_watchdog((aims.size() * kAttempts * 3 + 20) * 2 * kNominalPeriod);
  env.reset();
  SnapshotBook snapshots(env);
  const PortPlan plan = start_ranging_port(env);
  std::vector<int> onus;
  for (const OnuSpec& onu : plan.onus) onus.push_back(onu.onu);

  // Time a RANGE_CMD write with a free place away from the snapshots
  wait_quiet(env, kRangePort);
  fast_axil(env);
  const uint64_t posted = env.cycle();
  AxilOpPtr timed = env.axil().post_write(port_reg(kRangePort, kPortRangeCmd), static_cast<uint32_t>(onus[0]));
  env.wait_until([&] { return timed->done; }, 10000, "the timed RANGE_CMD write");
  normal_axil(env);
  uint64_t latency = timed->resp_cycle - posted;
  uint64_t lead = std::max(timed->addr_cycle, timed->data_cycle) - posted;
  rep().info("RANGE_CMD write answered %u, %llu cycles after it was posted and accepted after %llu", timed->resp,
             static_cast<unsigned long long>(latency), static_cast<unsigned long long>(lead));
  if (timed->resp != kRespOkay) rep().error("RANGE_CMD with an empty queue answered %u", timed->resp);
  size_t next = 1;

  uint64_t refused_quiet = 0;
  std::map<int64_t, uint64_t> refused_at[3];
  std::map<int64_t, uint64_t> taken_at[3];
  size_t round = 0;
  for (size_t index = 0, attempt = 0; index < aims.size(); ++round) {
    // Fill the queue in the frame before the aimed snapshot, with a commit request for its
    // boundary when asked, and check that a ninth request is refused away from the snapshots
    const RangeAim& aim = aims[index];
    const bool boundary = aim.kind != kAimSnapshot;
    const uint64_t snap = snapshots.next(boundary);
    fill_queue(env, onus, next, gd::kRangeQueueDepth);
    if (aim.kind == kAimCommit) env.commit(kRangePort);
    fast_axil(env);
    const int onu = onus[next % onus.size()];
    const uint8_t full = env.write(port_reg(kRangePort, kPortRangeCmd), static_cast<uint32_t>(onu));
    normal_axil(env);
    refused_quiet += full == kRespSlverr;
    if (full != kRespSlverr) {
      rep().error("round %zu: RANGE_CMD for ONU %d with 8 queued answered %u, SLVERR expected", round, onu, full);
    }

    // Aim the same request at a cycle around the snapshot. A write accepted after a boundary is
    // held until the window placement has ended, so those aims are at the cycle of acceptance.
    env.model().advance(env.cycle());
    const size_t queued = env.model().range_queue(kRangePort);
    const bool held = boundary && aim.offset > 0;
    const uint64_t post = static_cast<uint64_t>(static_cast<int64_t>(snap) + aim.offset) - (held ? lead : latency);
    env.wait_until([&] { return env.cycle() >= post; }, 2 * kNominalPeriod, "the aimed cycle");
    fast_axil(env);
    AxilOpPtr op = env.axil().post_write(port_reg(kRangePort, kPortRangeCmd), static_cast<uint32_t>(onu));
    env.wait_until([&] { return op->done; }, kNominalPeriod, "the aimed RANGE_CMD write");
    normal_axil(env);
    const int64_t answered = static_cast<int64_t>(op->resp_cycle) - static_cast<int64_t>(snap);
    const int64_t accepted = static_cast<int64_t>(std::max(op->addr_cycle, op->data_cycle)) - static_cast<int64_t>(snap);
    const int64_t at = held ? accepted : answered;
    ++(op->resp == kRespOkay ? taken_at : refused_at)[aim.kind][at];
    rep().info("round %zu: RANGE_CMD for ONU %d with %zu queued in the model, aimed at S%+lld of a %s, accepted at "
               "S%+lld and answered %u at S%+lld", round, onu, queued, static_cast<long long>(aim.offset),
               kRangeAimNames[aim.kind], static_cast<long long>(accepted), op->resp, static_cast<long long>(answered));
    snapshots.check(snap, boundary);
    if (queued != gd::kRangeQueueDepth) {
      rep().error("round %zu: the model holds %zu requests before the aimed write, not 8", round, queued);
    }
    if ((answered <= 0 || !boundary) && op->resp != kRespSlverr) {
      rep().error("round %zu: RANGE_CMD answered %u at S%+lld with 8 queued and none taken off, SLVERR expected",
                  round, op->resp, static_cast<long long>(answered));
    }
    if (aim.kind == kAimCommit) settle_commit(env, kRangePort);
    env.drain_eqd(kRangePort);

    // Try an aim again when the write came in another cycle
    uint64_t& timing = held ? lead : latency;
    if (at != aim.offset) timing = static_cast<uint64_t>(static_cast<int64_t>(timing) + at - aim.offset);
    if (at == aim.offset || ++attempt == kAttempts) {
      ++index;
      attempt = 0;
    }
  }

  // Print where the aimed requests were answered, or accepted when held, and fail an aim that no request reached
  rep().info("%llu ninth requests refused away from the snapshots", static_cast<unsigned long long>(refused_quiet));
  for (int kind = 0; kind < 3; ++kind) {
    rep().info("aimed requests of a %s refused at%s and taken at%s", kRangeAimNames[kind],
               offsets_line(refused_at[kind]).c_str(), offsets_line(taken_at[kind]).c_str());
  }
  for (const RangeAim& aim : aims) {
    if (!refused_at[aim.kind].count(aim.offset) && !taken_at[aim.kind].count(aim.offset)) {
      rep().error("no aimed RANGE_CMD was answered at S%+lld of a %s", static_cast<long long>(aim.offset),
                  kRangeAimNames[aim.kind]);
    }
  }
  env.drain_eqd(kRangePort);
  final_checks(env, {kRangePort});
}

}  // namespace

// A full ranging queue away from the snapshots, and in the boundary cycle, the cycle before it and
// the cycles around a snapshot that is not a boundary
TB_TEST(test_range_full_edges, "range_full_edges", 902) {
  (void)args;
  range_full(env, {{kAimBoundary, 0}, {kAimBoundary, -1}, {kAimSnapshot, 0}, {kAimSnapshot, -1}, {kAimSnapshot, 1}});
}

// A full ranging queue written in the cycles after a boundary, while the window placement takes
// the head off the queue and after it, at boundaries without and with a commit
TB_TEST(test_range_full_after_boundary, "range_full_after_boundary", 904) {
  (void)args;
  range_full(env, {{kAimBoundary, 1},
                   {kAimBoundary, 2},
                   {kAimBoundary, 8},
                   {kAimBoundary, 12},
                   {kAimBoundary, 16},
                   {kAimBoundary, 30},
                   {kAimBoundary, 1000},
                   {kAimCommit, 30},
                   {kAimCommit, 300},
                   {kAimCommit, 1000},
                   {kAimCommit, 3000}});
}

// EQD_FIFO reads accepted in the cycles around a boundary and a snapshot that is not a boundary,
// with entries in the FIFO and with the FIFO empty, every read compared with the model
TB_TEST(test_eqd_read_edges, "eqd_read_edges", 903) {
  struct Aim {
    bool boundary;
    int64_t offset;
    bool empty;
  };
  static const Aim kAims[] = {{false, 0, true}, {true, 0, true}, {false, 0, false}, {true, 0, false}, {true, 1, false}};
  constexpr int kAttempts = 3;
  (void)args;
  env.set_watchdog((std::size(kAims) * kAttempts * 3 + 30) * 2 * kNominalPeriod);
  env.reset();
  SnapshotBook snapshots(env);
  const PortPlan plan = start_ranging_port(env);
  std::vector<int> onus;
  for (const OnuSpec& onu : plan.onus) onus.push_back(onu.onu);
  size_t next = 0;

  // Time a register read away from the snapshots
  wait_quiet(env, kRangePort);
  fast_axil(env);
  const uint64_t posted = env.cycle();
  AxilOpPtr timed = env.axil().post_read(kRegId);
  env.wait_until([&] { return timed->done; }, 10000, "the timed read");
  normal_axil(env);
  uint64_t lead = timed->addr_cycle - posted;
  rep().info("register read address accepted %llu cycles after it was posted", static_cast<unsigned long long>(lead));

  // Aim each read at its kind of snapshot and offset, the empty reads before any ranging result can
  // be posted and the others once the FIFO holds an entry
  std::map<int64_t, uint64_t> landed[2][2];
  uint64_t round = 0;
  for (size_t index = 0, attempt = 0; index < std::size(kAims); ++round) {
    const Aim& aim = kAims[index];
    if (!aim.empty && env.model().range_queue(kRangePort) < 2) fill_queue(env, onus, next, 6);
    if (aim.empty) {
      env.drain_eqd(kRangePort);
    } else {
      const uint64_t end = env.cycle() + 8 * kNominalPeriod;
      for (env.model().advance(env.cycle()); env.model().eqd_fifo(kRangePort) == 0; env.model().advance(env.cycle())) {
        if (env.cycle() >= end) rep().fatal("round %llu: no ranging result was posted", static_cast<unsigned long long>(round));
        env.run(1000);
      }
    }
    const uint64_t snap = snapshots.next(aim.boundary);
    env.model().advance(env.cycle());
    const size_t held = env.model().eqd_fifo(kRangePort);
    const uint64_t post = static_cast<uint64_t>(static_cast<int64_t>(snap) + aim.offset) - lead;
    env.wait_until([&] { return env.cycle() >= post; }, 2 * kNominalPeriod, "the aimed cycle");
    fast_axil(env);
    AxilOpPtr op = env.axil().post_read(port_reg(kRangePort, kPortEqdFifo));
    const uint32_t data = env.check_eqd_read(kRangePort, op);
    normal_axil(env);
    const int64_t at = static_cast<int64_t>(op->addr_cycle) - static_cast<int64_t>(snap);
    const bool valid = (data >> 31) != 0;
    ++landed[aim.boundary][valid][at];
    snapshots.check(snap, aim.boundary);
    rep().info("round %llu: EQD_FIFO read with %zu entries in the model, aimed at S%+lld of a %s, accepted at "
               "S%+lld, read 0x%08x", static_cast<unsigned long long>(round), held, static_cast<long long>(aim.offset),
               aim.boundary ? "boundary" : "snapshot that is not a boundary", static_cast<long long>(at), data);

    // Queue the ranging requests after the first read, so that no result is posted before the second
    if (round == 0) fill_queue(env, onus, next, 6);

    // Try an aim again when the read was accepted in another cycle or found the FIFO otherwise
    if (at != aim.offset) lead = static_cast<uint64_t>(static_cast<int64_t>(lead) + at - aim.offset);
    if ((at == aim.offset && valid != aim.empty) || ++attempt == kAttempts) {
      ++index;
      attempt = 0;
    }
  }

  // Print where the reads landed, and fail a case that no read reached
  for (int boundary = 0; boundary < 2; ++boundary) {
    for (int valid = 0; valid < 2; ++valid) {
      const char* kind = boundary ? "boundary" : "snapshot that is not a boundary";
      rep().info("%s reads of a %s accepted at%s", valid ? "valid" : "empty", kind,
                 offsets_line(landed[boundary][valid]).c_str());
      if (!landed[boundary][valid].count(0)) {
        rep().error("no %s EQD_FIFO read was accepted in the cycle of a %s", valid ? "valid" : "empty", kind);
      }
    }
  }
  env.drain_eqd(kRangePort);
  final_checks(env, {kRangePort});
}

// A RANGE_CMD write accepted in the cycle after the boundary of a commit that copies every SLA and
// ONU entry and the whole calendar of port 0 at N = 4 with discovery windows every other frame, so
// that its hold is the longest that the port allows
TB_TEST(test_range_hold_longest, "range_hold_longest", 905) {
  constexpr int kCalOnus = kCalEntries / 4;
  constexpr int64_t kAim = 1;
  constexpr int kAttempts = 3;
  (void)args;
  env.set_watchdog((kAttempts * 20 + 30) * 2 * kNominalPeriod);
  env.reset();
  SnapshotBook snapshots(env);

  // Fill every ONU and alloc entry and every calendar entry of the port, with light traffic
  PlanShape shape;
  shape.onus = kOnus - kCalOnus;
  shape.allocs_per_onu = kAllocs / kOnus;
  shape.cycle_code = 2;
  shape.snapshot_offset = 20000;
  shape.load = 0.3;
  const PortPlan plan = make_plan(env.rng(), shape);
  const int frames = cycle_frames_of(shape.cycle_code);
  CalShape cal_shape;
  cal_shape.onus = kCalOnus;
  cal_shape.entries_per_onu = 4;
  cal_shape.max_low_latency = 100;
  const CalPlan cal = make_cal_plan(env.rng(), kRangePort, plan, cal_shape);
  fast_axil(env);
  for (const OnuSpec& onu : cal.onus) env.provision_onu(kRangePort, onu);
  for (const AllocSpec& alloc : cal.allocs) env.provision_alloc(kRangePort, alloc);
  for (const auto& entry : cal.entries) env.calendar_write(kRangePort, entry.first, entry.second);
  env.write(port_reg(kRangePort, kPortDiscovery), 2u | (1500u << 16));
  env.onus(kRangePort).set_ranging_errors(false);
  apply_plan(env, kRangePort, plan);
  env.start_sync(kRangePort, 100, kNominalPeriod);
  run_frames(env, 3, "lock");
  settle_commit(env, kRangePort);
  rep().info("port %d: %zu ONUs and %zu allocs, %zu calendar entries, N 4, discovery every other frame", kRangePort,
             plan.onus.size() + cal.onus.size(), plan.allocs.size() + cal.allocs.size(), cal.entries.size());
  if (plan.onus.size() + cal.onus.size() != static_cast<size_t>(kOnus) ||
      plan.allocs.size() + cal.allocs.size() != static_cast<size_t>(kAllocs) ||
      cal.entries.size() != static_cast<size_t>(kCalEntries)) {
    rep().error("the tables of port %d are not full, so the longest copy is not reached", kRangePort);
  }

  // Time a RANGE_CMD write away from the snapshots, and take it off the queue at the next boundary
  const int ranged = plan.onus[0].onu;
  wait_quiet(env, kRangePort);
  fast_axil(env);
  const uint64_t posted = env.cycle();
  AxilOpPtr timed = env.axil().post_write(port_reg(kRangePort, kPortRangeCmd), static_cast<uint32_t>(ranged));
  env.wait_until([&] { return timed->done; }, 10000, "the timed RANGE_CMD write");
  normal_axil(env);
  uint64_t lead = std::max(timed->addr_cycle, timed->data_cycle) - posted;
  rep().info("RANGE_CMD write answered %u, %llu cycles after it was posted and accepted after %llu", timed->resp,
             static_cast<unsigned long long>(timed->resp_cycle - posted), static_cast<unsigned long long>(lead));

  // Mark every entry of the port for a commit, then aim the write at the cycle after its boundary
  std::map<uint64_t, int> ranged_at;
  int frame_index = 0;
  env.set_snap_hook([&](int port, const FrameEvent& event, const gd::SnapInfo& info) {
    if (port != kRangePort) return;
    frame_index = info.frame_index;
    if (info.boundary) ranged_at[event.cycle] = env.model().ranged_onu(kRangePort);
  });
  uint64_t longest = 0;
  bool reached = false;
  for (int attempt = 0; attempt < kAttempts && !reached; ++attempt) {
    wait_quiet(env, kRangePort);
    fast_axil(env);
    const uint64_t marked = env.cycle();
    for (const OnuSpec& onu : plan.onus) env.provision_onu(kRangePort, onu);
    for (const OnuSpec& onu : cal.onus) env.provision_onu(kRangePort, onu);
    for (const AllocSpec& alloc : plan.allocs) env.provision_alloc(kRangePort, alloc);
    for (const AllocSpec& alloc : cal.allocs) env.provision_alloc(kRangePort, alloc);
    for (const auto& entry : cal.entries) env.calendar_write(kRangePort, entry.first, entry.second);
    const uint64_t written = env.cycle();
    for (;;) {
      wait_quiet(env, kRangePort);
      if (frame_index == frames - 1) break;
      const uint64_t last = env.timer(kRangePort).last_snapshot();
      env.wait_until([&] { return env.timer(kRangePort).last_snapshot() != last; }, 2 * kNominalPeriod,
                     "the next snapshot");
    }
    env.commit(kRangePort);
    const uint64_t snap = env.timer(kRangePort).next_snapshot_estimate();
    rep().info("attempt %d: every entry of port %d written in %llu cycles, commit requested %llu cycles before "
               "the boundary", attempt, kRangePort, static_cast<unsigned long long>(written - marked),
               static_cast<unsigned long long>(snap - env.cycle()));
    const uint64_t post = static_cast<uint64_t>(static_cast<int64_t>(snap) + kAim) - lead;
    if (env.cycle() >= post) rep().fatal("attempt %d: the entries were written too late for the aim", attempt);
    env.wait_until([&] { return env.cycle() >= post; }, 5 * kNominalPeriod, "the aimed cycle");
    AxilOpPtr op = env.axil().post_write(port_reg(kRangePort, kPortRangeCmd), static_cast<uint32_t>(ranged));
    env.wait_until([&] { return op->done; }, kNominalPeriod, "the aimed RANGE_CMD write");
    normal_axil(env);
    snapshots.check(snap, true);
    const int64_t accepted = static_cast<int64_t>(std::max(op->addr_cycle, op->data_cycle)) - static_cast<int64_t>(snap);
    const int64_t answered = static_cast<int64_t>(op->resp_cycle) - static_cast<int64_t>(snap);
    const bool applied = (env.read_checked(port_reg(kRangePort, kPortCommit)) & 1) == 0;
    rep().info("attempt %d: RANGE_CMD for ONU %d accepted at S%+lld and answered %u at S%+lld, held %lld cycles, "
               "commit %s", attempt, ranged, static_cast<long long>(accepted), op->resp,
               static_cast<long long>(answered), static_cast<long long>(answered - accepted),
               applied ? "applied" : "still pending");
    if (op->resp != kRespOkay) rep().error("attempt %d: RANGE_CMD for dynamic ONU %d answered %u", attempt, ranged,
                                           op->resp);
    if (!applied) rep().error("attempt %d: the commit of every entry was not applied at its boundary", attempt);
    longest = std::max<uint64_t>(longest, static_cast<uint64_t>(std::max<int64_t>(0, answered)));
    reached = accepted == kAim;
    if (!reached) lead = static_cast<uint64_t>(static_cast<int64_t>(lead) + accepted - kAim);

    // Follow the request to its window at the next boundary and read back its result
    const uint64_t results = env.model().counters(kRangePort).eqd_posted;
    const uint64_t id = env.cycle_id(kRangePort);
    env.wait_until([&] { return env.cycle_id(kRangePort) > id; }, 5 * kNominalPeriod, "the next boundary");
    const uint64_t boundary = env.timer(kRangePort).last_snapshot();
    rep().info("attempt %d: the boundary after the write ranges ONU %d", attempt,
               ranged_at.count(boundary) ? ranged_at[boundary] : -2);
    if (!ranged_at.count(boundary) || ranged_at[boundary] != ranged) {
      rep().error("attempt %d: the boundary after the write does not range ONU %d in the model", attempt, ranged);
    }
    env.wait_until(
        [&] {
          env.model().advance(env.cycle());
          return env.model().counters(kRangePort).eqd_posted > results;
        },
        8 * kNominalPeriod, "the ranging result");
    env.drain_eqd(kRangePort);
  }
  env.set_snap_hook(nullptr);
  rep().info("longest RANGE_CMD hold: answered %llu cycles after the boundary of a commit of %d ONU entries, %d "
             "SLA entries and %d calendar entries", static_cast<unsigned long long>(longest), kOnus, kAllocs,
             kCalEntries);
  if (!reached) rep().error("no aimed RANGE_CMD write was accepted at S%+lld", static_cast<long long>(kAim));
  final_checks(env, {kRangePort});
}

namespace {

constexpr unsigned kEventEqdLost = 7;
constexpr unsigned kEventEqdPosted = 8;

// Ranging results accepted on rpt, delay events and EQD_FIFO pops of the ranging port, by cycle.
// The window unit's events and pops come from its probes, read at the start of each cycle.
class DelayWatch {
 public:
  explicit DelayWatch(Env& env) : env_(env) {
    std::string reason;
    if (!env.probes().resolve(env.context(), reason)) rep().fatal("probes cannot be read: %s", reason.c_str());
    event_ = find("qwin_event");
    pop_ = find("eqd_pop");
    env.set_step_hook([this](uint64_t cycle) {
      const uint64_t event = read(event_);
      if ((event >> kEventEqdPosted) & 1) posts.push_back(cycle);
      if ((event >> kEventEqdLost) & 1) losses.push_back(cycle);
      if (read(pop_)) pops.push_back(cycle);
    });
    env.set_record_hook([this](int port, uint64_t beat, uint64_t cycle) {
      if (port == kRangePort && bits(beat, 63, 60) == kDescRanging) results.push_back(cycle);
    });
  }
  ~DelayWatch() {
    env_.set_step_hook(nullptr);
    env_.set_record_hook(nullptr);
  }
  DelayWatch(const DelayWatch&) = delete;
  DelayWatch& operator=(const DelayWatch&) = delete;

  // Cycle of the first delay event at or after a cycle, 0 when none has come
  uint64_t event_after(uint64_t cycle, bool& posted) const {
    uint64_t first = 0;
    for (uint64_t c : posts) {
      if (c >= cycle && (first == 0 || c < first)) {
        first = c;
        posted = true;
      }
    }
    for (uint64_t c : losses) {
      if (c >= cycle && (first == 0 || c < first)) {
        first = c;
        posted = false;
      }
    }
    return first;
  }

  // Cycle of the first pop at or after a cycle, 0 when none has come
  uint64_t pop_after(uint64_t cycle) const {
    for (uint64_t c : pops) {
      if (c >= cycle) return c;
    }
    return 0;
  }

  size_t events() const { return posts.size() + losses.size(); }

  std::vector<uint64_t> results;
  std::vector<uint64_t> posts;
  std::vector<uint64_t> losses;
  std::vector<uint64_t> pops;

 private:
  const ProbeValue* find(const char* label) const {
    int seen = 0;
    for (const ProbeValue& value : env_.probes().values()) {
      if (value.label == label && seen++ == kRangePort) return &value;
    }
    rep().fatal("no probe %s for port %d", label, kRangePort);
  }

  static uint64_t read(const ProbeValue* value) {
    if (value->width <= 8) return *static_cast<const uint8_t*>(value->data);
    if (value->width <= 16) return *static_cast<const uint16_t*>(value->data);
    if (value->width <= 32) return *static_cast<const uint32_t*>(value->data);
    return *static_cast<const uint64_t*>(value->data);
  }

  Env& env_;
  const ProbeValue* event_ = nullptr;
  const ProbeValue* pop_ = nullptr;
};

// Wait until no ranging result of the port is on its way
void results_quiet(Env& env) {
  env.wait_until(
      [&] {
        const uint64_t next = env.onus(kRangePort).next_ranging();
        return !env.rpt(kRangePort).carries(kDescRanging) && (next == ~0ULL || next > env.cycle() + kRangingSettle);
      },
      4 * kNominalPeriod, "a pause in the ranging results");
}

}  // namespace

// Ranging results posted in the cycle in which an EQD_FIFO read is taken, and one cycle before and
// after it, with the FIFO empty, holding one entry and full, every read compared with the model
TB_TEST(test_eqd_read_at_post, "eqd_read_at_post", 906) {
  struct Aim {
    size_t held;
    int64_t offset;
  };
  static const Aim kAims[] = {{0, -1}, {0, 0}, {0, 1}, {1, -1}, {1, 0}, {1, 1}, {8, -1}, {8, 0}, {8, 1}};
  constexpr int kAttempts = 3;
  constexpr uint64_t kAccessCycles = 200000;
  (void)args;
  env.set_watchdog((std::size(kAims) * kAttempts * 2 + 30) * 2 * kNominalPeriod);
  env.reset();

  // Range one ONU a frame at N = 1, with every result applied and no gaps on rpt
  PlanShape shape;
  shape.onus = 8;
  shape.allocs_per_onu = 2;
  shape.cycle_code = 0;
  shape.snapshot_offset = 20000;
  shape.load = 1.0;
  const PortPlan plan = make_plan(env.rng(), shape);
  env.write(port_reg(kRangePort, kPortDiscovery), 1500u << 16);
  env.onus(kRangePort).set_ranging_errors(false);
  apply_plan(env, kRangePort, plan);
  env.start_sync(kRangePort, 100, kNominalPeriod);
  run_frames(env, 3, "lock");
  settle_commit(env, kRangePort);
  std::vector<int> onus;
  for (const OnuSpec& onu : plan.onus) onus.push_back(onu.onu);
  size_t next = 0;
  DelayWatch watch(env);
  env.rpt(kRangePort).set_gap_prob(0.0);

  // Time a result from its acceptance to its post, and a read from its address to its pop
  fill_queue(env, onus, next, 6);
  const size_t events = watch.events();
  env.wait_until([&] { return watch.events() > events; }, 4 * kNominalPeriod, "the first post");
  bool posted = false;
  const uint64_t first_post = watch.event_after(watch.results.back(), posted);
  const int64_t latency = static_cast<int64_t>(first_post) - static_cast<int64_t>(watch.results.back());
  results_quiet(env);
  fast_axil(env);
  const uint64_t read_posted = env.cycle();
  AxilOpPtr timed = env.axil().post_read(port_reg(kRangePort, kPortEqdFifo));
  env.check_eqd_read(kRangePort, timed);
  int64_t lead = static_cast<int64_t>(timed->addr_cycle) - static_cast<int64_t>(read_posted);
  const int64_t pop = static_cast<int64_t>(watch.pop_after(timed->addr_cycle)) - static_cast<int64_t>(timed->addr_cycle);
  rep().info("a ranging result accepted on rpt was posted %lld cycles later, and an EQD_FIFO read was accepted %lld "
             "cycles after it was posted and popped %lld cycles after its address", static_cast<long long>(latency),
             static_cast<long long>(lead), static_cast<long long>(pop));
  if (!posted || latency <= 0 || pop < 0) rep().fatal("the post or the pop was not seen");

  // Bring the FIFO to its count while no result is on its way, then aim a read at the next result
  std::map<int64_t, uint64_t> landed[std::size(kAims)];
  uint64_t round = 0;
  for (size_t index = 0, attempt = 0; index < std::size(kAims); ++round) {
    const Aim& aim = kAims[index];
    for (;;) {
      if (env.model().range_queue(kRangePort) < 3) fill_queue(env, onus, next, 6);
      fast_axil(env);
      results_quiet(env);
      env.model().advance(env.cycle());
      const size_t held = env.model().eqd_fifo(kRangePort);
      if (held == aim.held) break;
      if (held > aim.held) {
        env.check_eqd_read(kRangePort, env.axil().post_read(port_reg(kRangePort, kPortEqdFifo)));
        continue;
      }
      const size_t count = watch.events();
      env.wait_until([&] { return watch.events() > count; }, 4 * kNominalPeriod, "a post");
    }
    // Post the read after the result's acceptance, or from its due cycle when the read must come first
    const size_t count = watch.results.size();
    const int64_t after = latency - aim.offset - pop - lead;
    int64_t post = 0;
    if (after > 0) {
      env.wait_until([&] { return watch.results.size() > count; }, 4 * kNominalPeriod, "the aimed result");
      post = static_cast<int64_t>(watch.results.back()) + after;
    } else {
      env.wait_until([&] { return env.onus(kRangePort).next_ranging() != ~0ULL; }, 4 * kNominalPeriod,
                     "the aimed result's due cycle");
      post = static_cast<int64_t>(env.onus(kRangePort).next_ranging()) + after;
    }
    env.wait_until([&] { return static_cast<int64_t>(env.cycle()) >= post; }, 2 * kNominalPeriod, "the aimed cycle");
    AxilOpPtr op = env.axil().post_read(port_reg(kRangePort, kPortEqdFifo));
    env.wait_until([&] { return op->done || op->aborted; }, kAccessCycles, "the aimed EQD_FIFO read");
    env.wait_until([&] { return watch.results.size() > count; }, 4 * kNominalPeriod, "the aimed result");
    const uint64_t accepted = watch.results.back();
    env.wait_until([&] { return watch.event_after(accepted, posted) != 0; }, kNominalPeriod, "the aimed post");
    const uint64_t event = watch.event_after(accepted, posted);
    const uint64_t popped = watch.pop_after(op->addr_cycle);
    const uint64_t read_at = popped ? popped : op->addr_cycle + static_cast<uint64_t>(pop);
    const int64_t at = static_cast<int64_t>(event) - static_cast<int64_t>(read_at);
    ++landed[index][at];
    uint32_t expected = 0;
    int resp = 0;
    env.model().reg_read(op->addr, op->addr_cycle, expected, resp);
    rep().info("round %llu: %zu held, result accepted in cycle %llu and %s in cycle %llu, read accepted in cycle "
               "%llu and taken in cycle %llu%s (post at read %+lld, aimed at %+lld), read 0x%08x, model 0x%08x",
               static_cast<unsigned long long>(round), aim.held, static_cast<unsigned long long>(accepted),
               posted ? "posted" : "lost", static_cast<unsigned long long>(event),
               static_cast<unsigned long long>(op->addr_cycle), static_cast<unsigned long long>(read_at),
               popped ? " with a pop" : " without a pop", static_cast<long long>(at), static_cast<long long>(aim.offset),
               op->rdata, expected);

    // A read that finds the FIFO empty where the model pops an entry leaves that entry in the FIFO,
    // so read it once more and compare it with the entry that the model gave
    if (op->rdata != expected || op->resp != resp) {
      rep().error("round %llu: EQD_FIFO read accepted %llu cycles after a ranging result with %zu held read 0x%08x "
                  "resp %u, model 0x%08x resp %d", static_cast<unsigned long long>(round),
                  static_cast<unsigned long long>(op->addr_cycle - accepted), aim.held, op->rdata, op->resp, expected,
                  resp);
      if ((op->rdata >> 31) == 0 && (expected >> 31) != 0) {
        results_quiet(env);
        AxilOpPtr again = env.axil().post_read(port_reg(kRangePort, kPortEqdFifo));
        env.wait_until([&] { return again->done || again->aborted; }, kAccessCycles, "the next EQD_FIFO read");
        rep().info("round %llu: the next read gives 0x%08x", static_cast<unsigned long long>(round), again->rdata);
        if (again->rdata != expected) {
          rep().error("round %llu: the next read gives 0x%08x, not the model's entry 0x%08x",
                      static_cast<unsigned long long>(round), again->rdata, expected);
        }
      }
    }
    env.read_checked(port_reg(kRangePort, kPortCntEqdLost));

    // Try an aim again when the post came in another cycle
    if (at != aim.offset) lead += aim.offset - at;
    if (at == aim.offset || ++attempt == kAttempts) {
      ++index;
      attempt = 0;
    }
  }
  normal_axil(env);

  // Print where the posts landed, and fail an aim that no round reached
  for (size_t index = 0; index < std::size(kAims); ++index) {
    std::string line;
    for (const auto& entry : landed[index]) {
      line += strf(" %+lld:%llu", static_cast<long long>(entry.first), static_cast<unsigned long long>(entry.second));
    }
    rep().info("%zu held, post aimed at pop %+lld: posts at%s", kAims[index].held,
               static_cast<long long>(kAims[index].offset), line.c_str());
    if (!landed[index].count(kAims[index].offset)) {
      rep().error("no post with %zu held came at pop %+lld", kAims[index].held,
                  static_cast<long long>(kAims[index].offset));
    }
  }
  env.drain_eqd(kRangePort);
  final_checks(env, {kRangePort});
}

// RANGE_CMD written with an empty queue and answered in the cycle before a boundary and in the
// boundary cycle. A request answered in the boundary cycle takes part at the next boundary, so
// the boundary at which the design sends its ranging grant is compared with the model's.
TB_TEST(test_range_cmd_at_boundary, "range_cmd_at_boundary", 905) {
  static const int64_t kAims[] = {-1, 0, -1, 0};
  constexpr int kAttempts = 3;
  constexpr uint64_t kSettleCycles = 10000;
  (void)args;
  env.set_watchdog((std::size(kAims) * kAttempts * 6 + 20) * 2 * kNominalPeriod);
  env.reset();
  SnapshotBook snapshots(env);
  const PortPlan plan = start_ranging_port(env);
  const int frames = 2;
  std::vector<int> onus;
  for (const OnuSpec& onu : plan.onus) onus.push_back(onu.onu);

  // Follow the first frame of every boundary, the ONU that the model ranges there, and the ranging
  // grants of the design's maps
  std::vector<uint16_t> boundaries;
  std::map<int, uint16_t> model_boundary;
  std::map<int, uint16_t> design_frame;
  env.set_snap_hook([&](int port, const FrameEvent& event, const gd::SnapInfo& info) {
    if (port != kRangePort || !info.boundary) return;
    boundaries.push_back(event.map_frame);
    const int onu = env.model().ranged_onu(kRangePort);
    if (onu >= 0 && !model_boundary.count(onu)) model_boundary[onu] = event.map_frame;
  });
  env.set_map_hook([&](int port, const std::vector<uint64_t>& beats) {
    if (port != kRangePort || beats.empty() || bits(beats[0], 63, 60) != kDescHeader) return;
    const uint16_t frame = static_cast<uint16_t>(bits(beats[0], 55, 40));
    for (size_t i = 1; i < beats.size(); ++i) {
      if (bits(beats[i], 63, 60) != kDescGrant) continue;
      const GrantDesc g = decode_grant(beats[i]);
      const int onu = static_cast<int>(g.onu);
      if (g.kind == 3 && ((g.tag >> 13) & 1) && !design_frame.count(onu)) design_frame[onu] = frame;
    }
  });
  const auto boundary_of = [&](uint16_t frame) -> int {
    for (auto it = boundaries.rbegin(); it != boundaries.rend(); ++it) {
      if (static_cast<uint16_t>(frame - *it) < frames) return *it;
    }
    return -1;
  };

  // Time a RANGE_CMD write away from the snapshots
  wait_quiet(env, kRangePort);
  fast_axil(env);
  size_t next = 0;
  const uint64_t posted = env.cycle();
  AxilOpPtr timed = env.axil().post_write(port_reg(kRangePort, kPortRangeCmd), static_cast<uint32_t>(onus[next++]));
  env.wait_until([&] { return timed->done; }, 10000, "the timed RANGE_CMD write");
  normal_axil(env);
  uint64_t latency = timed->resp_cycle - posted;
  rep().info("RANGE_CMD write answered %u, %llu cycles after it was posted", timed->resp,
             static_cast<unsigned long long>(latency));
  if (timed->resp != kRespOkay) rep().error("RANGE_CMD with an empty queue answered %u", timed->resp);

  struct Aimed {
    int onu = 0;
    int64_t at = 0;
    uint16_t boundary = 0;
  };
  std::vector<Aimed> aimed;
  std::map<int64_t, uint64_t> landed;
  for (size_t index = 0, attempt = 0, round = 0; index < std::size(kAims); ++round) {
    // Wait until both queues are empty, one boundary and its placement after the last request
    for (;;) {
      const uint64_t id = env.cycle_id(kRangePort) + 1;
      env.wait_until([&] { return env.cycle_id(kRangePort) >= id; }, 2 * frames * kNominalPeriod, "a boundary");
      env.run(kSettleCycles);
      env.model().advance(env.cycle());
      if (env.model().range_queue(kRangePort) == 0) break;
    }
    env.drain_eqd(kRangePort);

    // Aim a request for a new ONU at the cycle before the next boundary or at the boundary cycle
    const int64_t aim = kAims[index];
    const uint64_t snap = snapshots.next(true);
    const int onu = onus[next++ % onus.size()];
    AxilOpPtr op = aimed_range_cmd(env, snap, aim, latency, onu);
    snapshots.check(snap, true);
    const int64_t at = static_cast<int64_t>(op->resp_cycle) - static_cast<int64_t>(snap);
    ++landed[at];
    const uint16_t aimed_boundary = boundaries.empty() ? 0 : boundaries.back();
    rep().info("round %zu: RANGE_CMD for ONU %d with an empty queue, aimed at S%+lld of a boundary, answered %u at "
               "S%+lld", round, onu, static_cast<long long>(aim), op->resp, static_cast<long long>(at));
    if (op->resp != kRespOkay) rep().error("round %zu: RANGE_CMD for ONU %d answered %u", round, onu, op->resp);
    aimed.push_back({onu, at, aimed_boundary});

    // Try an aim again when the write was answered in another cycle
    if (at != aim) latency = static_cast<uint64_t>(static_cast<int64_t>(latency) + at - aim);
    if (at == aim || ++attempt == kAttempts) {
      ++index;
      attempt = 0;
    }
  }

  // Let the last request be ranged, then compare the boundary that ranged each aimed request
  for (int b = 0; b < 3; ++b) {
    const uint64_t id = env.cycle_id(kRangePort) + 1;
    env.wait_until([&] { return env.cycle_id(kRangePort) >= id; }, 2 * frames * kNominalPeriod, "a boundary");
  }
  run_frames(env, 2, "the last maps");
  env.set_snap_hook(nullptr);
  env.set_map_hook(nullptr);
  for (const Aimed& a : aimed) {
    const auto m = model_boundary.find(a.onu);
    const auto d = design_frame.find(a.onu);
    const int model = m == model_boundary.end() ? -1 : m->second;
    const int design = d == design_frame.end() ? -1 : boundary_of(d->second);
    rep().info("ONU %d, answered at S%+lld of the boundary of frame %u: the model ranges it at the boundary of frame "
               "%d, the design at the boundary of frame %d", a.onu, static_cast<long long>(a.at), a.boundary, model,
               design);
    if (model != design) {
      rep().error("ONU %d answered at S%+lld: ranged at the boundary of frame %d, the model ranges it at %d", a.onu,
                  static_cast<long long>(a.at), design, model);
    }
  }
  rep().info("aimed requests answered at%s", offsets_line(landed).c_str());
  for (const int64_t aim : kAims) {
    if (!landed.count(aim)) rep().error("no aimed RANGE_CMD was answered at S%+lld of a boundary", static_cast<long long>(aim));
  }
  env.drain_eqd(kRangePort);
  final_checks(env, {kRangePort});
}

// RANGE_CMD writes with an empty queue answered in the cycle before a boundary and in the boundary
// cycle. The request answered in the cycle before is ranged at that boundary, and the one answered
// in the boundary cycle at the next boundary, so its window is never in the map of that boundary's
// first frame.
TB_TEST(test_range_cmd_empty_boundary, "range_cmd_empty_boundary", 905) {
  constexpr int kAttempts = 3;
  static const int64_t kAims[] = {-1, 0};
  (void)args;
  env.set_watchdog((std::size(kAims) * kAttempts * 6 + 20) * 2 * kNominalPeriod);
  env.reset();
  SnapshotBook snapshots(env);
  const PortPlan plan = start_ranging_port(env);
  std::vector<int> onus;
  for (const OnuSpec& onu : plan.onus) onus.push_back(onu.onu);

  // Print the ONU that the model ranges at each boundary
  env.set_snap_hook([&](int port, const FrameEvent& event, const gd::SnapInfo& info) {
    if (port != kRangePort || !info.boundary) return;
    rep().info("boundary in cycle %llu: model ranges ONU %d in frame index %d, %zu requests queued",
               static_cast<unsigned long long>(event.cycle), env.model().ranged_onu(port),
               env.model().ranged_frame(port), env.model().range_queue(port));
  });

  // Time a RANGE_CMD write away from the snapshots
  wait_quiet(env, kRangePort);
  fast_axil(env);
  const uint64_t posted = env.cycle();
  AxilOpPtr timed = env.axil().post_write(port_reg(kRangePort, kPortRangeCmd), static_cast<uint32_t>(onus[0]));
  env.wait_until([&] { return timed->done; }, 10000, "the timed RANGE_CMD write");
  normal_axil(env);
  uint64_t latency = timed->resp_cycle - posted;
  rep().info("RANGE_CMD write answered %u, %llu cycles after it was posted", timed->resp,
             static_cast<unsigned long long>(latency));
  if (timed->resp != kRespOkay) rep().error("RANGE_CMD with an empty queue answered %u", timed->resp);

  std::map<int64_t, uint64_t> answered_at;
  size_t next = 1;
  for (size_t index = 0, attempt = 0; index < std::size(kAims);) {
    const int64_t aim = kAims[index];

    // Wait for an empty queue away from the snapshots, then aim the write at the next boundary
    for (int wait = 0; wait < 8; ++wait) {
      wait_quiet(env, kRangePort);
      env.model().advance(env.cycle());
      if (env.model().range_queue(kRangePort) == 0) break;
      run_frames(env, 1, "drain the ranging queue");
    }
    if (env.model().range_queue(kRangePort) != 0) rep().error("the model's ranging queue did not drain");
    const uint64_t snap = snapshots.next(true);
    const int onu = onus[next++ % onus.size()];
    AxilOpPtr op = aimed_range_cmd(env, snap, aim, latency, onu);
    const int64_t answered = static_cast<int64_t>(op->resp_cycle) - static_cast<int64_t>(snap);
    rep().info("RANGE_CMD for ONU %d with an empty queue aimed at S%+lld of a boundary, answered %u at S%+lld",
               onu, static_cast<long long>(aim), op->resp, static_cast<long long>(answered));
    snapshots.check(snap, true);
    if (op->resp != kRespOkay) rep().error("RANGE_CMD for ONU %d with an empty queue answered %u", onu, op->resp);
    ++answered_at[answered];

    // Let both boundaries that can take the request pass, every map checked against the model
    run_frames(env, 5, "the aimed request");
    if (answered != aim) latency = static_cast<uint64_t>(static_cast<int64_t>(latency) + answered - aim);
    if (answered == aim || ++attempt == kAttempts) {
      ++index;
      attempt = 0;
    }
  }
  env.set_snap_hook(nullptr);

  // Fail an aim that no write reached
  rep().info("aimed requests with an empty queue answered at%s", offsets_line(answered_at).c_str());
  for (int64_t aim : kAims) {
    if (!answered_at.count(aim)) {
      rep().error("no RANGE_CMD with an empty queue was answered at S%+lld of a boundary", static_cast<long long>(aim));
    }
  }
  env.drain_eqd(kRangePort);
  final_checks(env, {kRangePort});
}

}  // namespace tb
