// Table reads and writes after renumberings and in the poll sweep

#include <algorithm>
#include <string>
#include <vector>

#include "tb_cal.h"
#include "tb_plan.h"
#include "tb_power.h"
#include "tb_report.h"
#include "tb_test.h"

namespace tb {

namespace {

constexpr int kReadPort = 0;
constexpr int kAllocsPerOnu = 4;
constexpr int kActiveStride = 32;
constexpr double kReadTarget = 4.0;

// Table reads, writes and requests of one port, from the probe totals
struct TableCounts {
  uint64_t reads = 0;
  uint64_t writes = 0;
  uint64_t requests = 0;

  TableCounts since(const TableCounts& before) const {
    return {reads - before.reads, writes - before.writes, requests - before.requests};
  }
};

TableCounts table_counts(Env& env, int port) {
  TableCounts counts;
  for (const ProbeValue& value : env.probes().values()) {
    if (value.port != port) continue;
    if (value.label == "est_read") counts.reads += value.total;
    if (value.label == "est_write") counts.writes += value.total;
    if (value.label == "est_request") counts.requests += value.total;
  }
  return counts;
}

void start_probes(Env& env) {
  std::string reason;
  if (!env.probes().resolve(env.context(), reason)) rep().fatal("probes cannot be read: %s", reason.c_str());
  env.probes().clear();
  env.enable_probes(true);
}

// One port at N = 1 whose active allocs hold fixed words and traffic, every 32nd alloc with four
// allocs an ONU and every alloc with one, and whose other allocs are idle and status-reported
PortPlan read_plan(Env& env, int onus, int allocs_per_onu) {
  PortPlan plan;
  plan.setup.rate = 2;
  plan.setup.cycle_code = 0;
  plan.setup.snapshot_offset = 10000;
  plan.setup.poll_log2 = 7;
  plan.setup.poll_words = 4;
  plan.setup.stale = 6;
  for (int i = 0; i < 3; ++i) {
    plan.setup.profile[i].guard = static_cast<uint8_t>(6 + 2 * i);
    plan.setup.profile[i].preamble = static_cast<uint8_t>(10 + 3 * i);
    plan.setup.profile[i].fec = false;
  }
  for (int i = 0; i < onus; ++i) {
    OnuSpec onu;
    onu.onu = i;
    onu.profile = static_cast<uint8_t>(i % 3);
    onu.report_alloc = static_cast<uint16_t>(i * kAllocsPerOnu);
    onu.eqd = kNominalPeriod + env.rng().below(kNominalPeriod);
    plan.onus.push_back(onu);
  }
  for (int i = 0; i < onus; ++i) {
    for (int k = 0; k < allocs_per_onu; ++k) {
      AllocSpec a;
      a.index = i * kAllocsPerOnu + k;
      a.onu = i;
      a.alloc_id = static_cast<uint16_t>(a.index);
      a.elig = static_cast<uint8_t>(1 + (a.index & 1));
      a.weight = static_cast<uint8_t>(env.rng().range(1, 255));
      const bool active = allocs_per_onu == 1 || a.index % kActiveStride == 0;
      a.fixed = active ? 4 : 0;
      a.assured = 20;
      a.maximum = a.fixed + 3 * a.assured + 64;
      a.rate = active ? 300 : 0;
      plan.allocs.push_back(a);
    }
  }
  return plan;
}

uint64_t active_count(const PortPlan& plan) {
  uint64_t count = 0;
  for (const AllocSpec& a : plan.allocs) count += a.rate != 0;
  return count;
}

// Valid entries whose live report is ahead of the map frame, by the model's est entries
uint64_t ahead_count(Env& env, const PortPlan& plan, uint16_t map_frame) {
  uint64_t count = 0;
  for (const AllocSpec& a : plan.allocs) {
    const gd::DemandState& live = env.model().est(kReadPort, a.index).live;
    count += live.rep_valid && static_cast<uint8_t>(map_frame - live.rep_frame) >= 128;
  }
  return count;
}

// One frame of the port, from its snapshot to the next
struct FrameSample {
  uint16_t frame = 0;
  bool follows = true;
  bool commit = false;
  bool read_all = false;
  uint64_t ahead = 0;
  TableCounts at;
};

// Probe totals at every snapshot of the port. The first boundary at or after a snapshot whose map
// frame is not one more, modulo 256, than that of the snapshot before it sets every active bit, so
// its gather reads every entry. The design sets them there whether or not a commit applies at that
// boundary, which keeps a stale report that counts again in the allocation. The first snapshot
// after reset has none before it, so it follows on.
class FrameBook {
 public:
  FrameBook(Env& env, const PortPlan& plan) : env_(env), plan_(plan) {
    env_.set_snap_hook([this](int port, const FrameEvent& event, const gd::SnapInfo& info) {
      if (port != kReadPort) return;
      FrameSample sample;
      sample.frame = event.map_frame;
      sample.follows = !seen_ || static_cast<uint8_t>(event.map_frame - last_frame_) == 1;
      jumped_ = jumped_ || !sample.follows;
      sample.commit = info.commit_applied;
      if (info.boundary) {
        sample.read_all = jumped_;
        jumped_ = false;
      }
      sample.ahead = ahead_count(env_, plan_, event.map_frame);
      sample.at = table_counts(env_, kReadPort);
      samples_.push_back(sample);
      seen_ = true;
      last_frame_ = event.map_frame;
    });
  }
  ~FrameBook() { env_.set_snap_hook(nullptr); }

  const std::vector<FrameSample>& samples() const { return samples_; }
  size_t size() const { return samples_.size(); }
  uint16_t last_frame() const { return last_frame_; }

 private:
  Env& env_;
  const PortPlan& plan_;
  std::vector<FrameSample> samples_;
  bool seen_ = false;
  bool jumped_ = false;
  uint16_t last_frame_ = 0;
};

// Figures of the frames from one sample on
struct ReadSummary {
  uint64_t frames = 0;
  uint64_t jumps = 0;
  uint64_t read_all = 0;
  uint64_t over = 0;
  uint64_t most_ahead = 0;
  double worst_other = 0.0;
  double worst_read_all = 0.0;
  double total_other = 0.0;
};

// Print every frame's reads per active alloc, and fail each frame above the target other than
// the gathers after a renumbering
ReadSummary check_frames(const FrameBook& book, size_t first, uint64_t active, const char* what) {
  ReadSummary summary;
  const std::vector<FrameSample>& samples = book.samples();
  for (size_t k = first; k + 1 < samples.size(); ++k) {
    const FrameSample& s = samples[k];
    const TableCounts seen = samples[k + 1].at.since(s.at);
    const double per_alloc = static_cast<double>(seen.reads) / static_cast<double>(active);
    ++summary.frames;
    summary.jumps += !s.follows;
    summary.most_ahead = std::max(summary.most_ahead, s.ahead);
    rep().info("%s: frame %u%s%s%s: %llu table reads for %llu active allocs, %.2f per active alloc, %llu writes, "
               "%llu entries with a report ahead", what, s.frame, s.follows ? "" : " after a renumbering",
               s.read_all ? ", gather after a renumbering" : "", s.commit ? ", commit copy" : "",
               static_cast<unsigned long long>(seen.reads), static_cast<unsigned long long>(active), per_alloc,
               static_cast<unsigned long long>(seen.writes), static_cast<unsigned long long>(s.ahead));
    if (seen.reads + seen.writes != seen.requests) {
      rep().error("%s: frame %u: %llu reads and %llu writes for %llu table requests", what, s.frame,
                  static_cast<unsigned long long>(seen.reads), static_cast<unsigned long long>(seen.writes),
                  static_cast<unsigned long long>(seen.requests));
    }
    if (s.read_all) {
      ++summary.read_all;
      summary.worst_read_all = std::max(summary.worst_read_all, per_alloc);
      continue;
    }
    summary.worst_other = std::max(summary.worst_other, per_alloc);
    summary.total_other += per_alloc;
    if (per_alloc > kReadTarget) {
      ++summary.over;
      rep().error("%s: frame %u: %.2f table reads per active alloc, above 4", what, s.frame, per_alloc);
    }
  }
  const uint64_t others = summary.frames - summary.read_all;
  rep().info("%s: %llu frames, %llu renumberings, %llu gathers after a renumbering (worst %.2f table reads "
             "per active alloc there), other frames %.2f per active alloc on average and %.2f at worst, %llu of "
             "them above 4", what, static_cast<unsigned long long>(summary.frames),
             static_cast<unsigned long long>(summary.jumps), static_cast<unsigned long long>(summary.read_all),
             summary.worst_read_all, others ? summary.total_other / static_cast<double>(others) : 0.0,
             summary.worst_other, static_cast<unsigned long long>(summary.over));
  return summary;
}

// Write FRAME_NUM away from the snapshot and wait for the boundary that takes it
void renumber(Env& env, const FrameBook& book, int jump) {
  wait_quiet(env, kReadPort);
  const uint16_t value = static_cast<uint16_t>(book.last_frame() + 1 + jump);
  if (env.write(port_reg(kReadPort, kPortFrameNum), value) != kRespOkay) rep().error("FRAME_NUM %u refused", value);
  env.model().advance(env.cycle());
  env.wait_until([&] { return !env.model().frame_load_pending(kReadPort); }, 3 * kNominalPeriod,
                 "the boundary that takes the FRAME_NUM write");
  rep().info("port %d: FRAME_NUM %u taken, map %u follows map %u", kReadPort, value, book.last_frame(),
             book.samples()[book.size() - 2].frame);
}

// Commit a new weight for one active alloc away from the snapshot and wait for its boundary
void commit_one(Env& env, PortPlan& plan, size_t which) {
  wait_quiet(env, kReadPort);
  AllocSpec& a = plan.allocs[which];
  a.weight = static_cast<uint8_t>(a.weight % 250 + 1);
  fast_axil(env);
  env.provision_alloc(kReadPort, a);
  env.commit(kReadPort);
  normal_axil(env);
  settle_commit(env, kReadPort);
  rep().info("port %d: commit of alloc %d applied", kReadPort, a.index);
}

size_t first_active(const PortPlan& plan) {
  for (size_t i = 0; i < plan.allocs.size(); ++i) {
    if (plan.allocs[i].rate != 0) return i;
  }
  rep().fatal("the plan has no active alloc");
}

}  // namespace

// FRAME_NUM renumberings up and down on a locked port, each followed by a commit, with the table
// reads per active alloc counted in every frame. No idle alloc holds a report, so only the gather
// of the boundary that takes each write reads every entry again.
TB_TEST(test_renumber_reads, "renumber_reads", 911) {
  (void)args;
  const std::vector<int> jumps = {40, -40};
  env.set_watchdog((jumps.size() * 8 + 20) * 2 * kNominalPeriod);
  env.reset();
  PortPlan plan = read_plan(env, kOnus, kAllocsPerOnu);
  const uint64_t active = active_count(plan);
  apply_plan(env, kReadPort, plan);
  start_probes(env);
  FrameBook book(env, plan);
  env.start_sync(kReadPort, 100, kNominalPeriod);
  run_frames(env, 4, "warm-up");
  const size_t first = book.size();

  // Commit without a renumbering, then renumber and commit in each round
  commit_one(env, plan, first_active(plan));
  run_frames(env, 1, "after a commit");
  for (size_t round = 0; round < jumps.size(); ++round) {
    renumber(env, book, jumps[round]);
    run_frames(env, 1, "after the renumbering");
    commit_one(env, plan, first_active(plan));
    run_frames(env, 2, "after the commit");
  }
  env.enable_probes(false);

  // Check every frame, and that both renumberings and their gathers were seen
  const ReadSummary summary = check_frames(book, first, active, "renumber_reads");
  if (summary.jumps != jumps.size()) {
    rep().error("%llu renumberings seen of %zu, so the case is not reached",
                static_cast<unsigned long long>(summary.jumps), jumps.size());
  }
  if (summary.read_all != jumps.size()) {
    rep().error("%llu gathers after a renumbering of %zu, so the case is not reached",
                static_cast<unsigned long long>(summary.read_all), jumps.size());
  }
  final_checks(env, {kReadPort});
}

// Two resets of one port with 32 allocs, one whose first map frame is 1 and one whose first
// frame is loaded through FRAME_NUM before lock, each followed by a commit. The first snapshot
// after reset has no snapshot before it, and the first commit copy sets the active bits of the
// 32 valid entries alone, so every frame is held to the target.
TB_TEST(test_reset_frame_reads, "reset_frame_reads", 912) {
  (void)args;
  constexpr uint16_t kLoadedFrame = 100;
  env.set_watchdog(40 * 2 * kNominalPeriod);
  uint64_t over = 0;
  for (int phase = 0; phase < 2; ++phase) {
    const bool loaded = phase == 1;
    env.reset();
    PortPlan plan = read_plan(env, kActiveStride, 1);
    const uint64_t active = active_count(plan);
    if (loaded) {
      if (env.write(port_reg(kReadPort, kPortFrameNum), kLoadedFrame) != kRespOkay) rep().error("FRAME_NUM refused");
    }
    apply_plan(env, kReadPort, plan);
    start_probes(env);
    FrameBook book(env, plan);
    env.start_sync(kReadPort, 100, kNominalPeriod);
    run_frames(env, 3, loaded ? "first frame loaded" : "first map frame 1");
    commit_one(env, plan, first_active(plan));
    run_frames(env, 2, "after the commit");
    env.enable_probes(false);

    // Check the first map frame and every frame from the first snapshot on
    const char* what = loaded ? "loaded first frame" : "first map frame 1";
    if (book.size() == 0) rep().fatal("%s: no snapshot of port %d", what, kReadPort);
    const uint16_t first_map = book.samples()[0].frame;
    rep().info("%s: first map frame %u after reset, %llu allocs valid and active", what, first_map,
               static_cast<unsigned long long>(active));
    if (loaded && static_cast<uint8_t>(first_map) == 1) {
      rep().error("%s: the first map frame is 1, so the case is not reached", what);
    }
    if (!loaded && first_map != 1) rep().error("%s: the first map frame is %u", what, first_map);
    over += check_frames(book, 0, active, what).over;
    final_checks(env, {kReadPort});
  }
  rep().info("%llu frames above the target after both resets", static_cast<unsigned long long>(over));
}

// Empty-queue reports for every idle alloc, then a renumbering 24 frames down, whose boundary sets
// every active bit, so that the idle entries whose reports are now ahead of the map frame stay
// active until the reports count again or the sweep clears them
TB_TEST(test_report_ahead_reads, "report_ahead_reads", 913) {
  const int jump = -static_cast<int>(std::min<uint64_t>(60, std::max<uint64_t>(8, scaled(24, args))));
  const uint64_t after = static_cast<uint64_t>(-jump) + 4;
  env.set_watchdog((after + 20) * 2 * kNominalPeriod);
  env.reset();
  PortPlan plan = read_plan(env, kOnus, kAllocsPerOnu);
  const uint64_t active = active_count(plan);
  apply_plan(env, kReadPort, plan);
  start_probes(env);
  FrameBook book(env, plan);
  env.start_sync(kReadPort, 100, kNominalPeriod);
  run_frames(env, 3, "warm-up");

  // Report an empty queue for every idle alloc in the current frame
  wait_quiet(env, kReadPort);
  const uint32_t frame = env.timer(kReadPort).frame();
  uint64_t reports = 0;
  for (const AllocSpec& a : plan.allocs) {
    if (a.rate != 0) continue;
    RecordDesc r;
    r.report_valid = true;
    r.tag = (static_cast<uint32_t>(env.model().est(kReadPort, a.index).gen) << 10) | static_cast<uint32_t>(a.index);
    r.frame = frame & 0xFF;
    env.rpt(kReadPort).push(encode_record(r));
    ++reports;
  }
  rep().info("port %d: %llu empty-queue reports for frame %u sent", kReadPort, static_cast<unsigned long long>(reports),
             frame);
  run_frames(env, 2, "reports applied");

  // Renumber down and follow the frames until the reports count again
  renumber(env, book, jump);
  const size_t first = book.size() - 1;
  run_frames(env, after, "reports ahead");
  env.enable_probes(false);

  // Check every frame, and that the reports were ahead after the renumbering
  const ReadSummary summary = check_frames(book, first, active, "report_ahead_reads");
  uint64_t cleared = 0;
  const std::vector<FrameSample>& samples = book.samples();
  for (size_t k = first; k < samples.size() && samples[k].ahead != 0; ++k) ++cleared;
  rep().info("report_ahead_reads: at most %llu entries with a report ahead, none after %llu frames",
             static_cast<unsigned long long>(summary.most_ahead), static_cast<unsigned long long>(cleared));
  if (summary.jumps != 1 || summary.read_all != 1) {
    rep().error("%llu renumberings and %llu gathers after one, so the case is not reached",
                static_cast<unsigned long long>(summary.jumps), static_cast<unsigned long long>(summary.read_all));
  }
  if (summary.most_ahead == 0) rep().error("no entry had a report ahead of the map frame, so the case is not reached");
  final_checks(env, {kReadPort});
}

namespace {

// Table accesses of one sweep, from the snapshot to the gather ready of its boundary
struct SweepWindow {
  uint16_t frame = 0;
  uint64_t start = 0;
  uint64_t end = 0;
  uint64_t tail = 0;
  bool clean = true;
  TableCounts at_start;
  TableCounts at_end;
  TableCounts at_tail;
};

// The poll sweep at a poll interval of 2^poll_log2 frames, which visits 1,024 >> poll_log2 entries
// at every snapshot, with the table reads and writes of every frame and of every sweep counted. A
// sweep's reads are counted from the snapshot to the gather ready of its boundary, and its writes
// up to the first read of the gather, because its last writes land after the ready, the gather
// writes no entry and the write-backs of the job come after its packing. A sweep is counted when
// no record was accepted from 64 cycles before the snapshot to that first read, as records after
// the snapshot wait for the sweep.
void measure_sweep(Env& env, const TestArgs& args, uint8_t poll_log2, const char* what) {
  constexpr uint64_t kRecordGuard = 64;
  constexpr uint64_t kGatherLimit = 400;
  const uint64_t frames = std::max<uint64_t>(6, scaled(12, args));
  env.set_watchdog((frames + 20) * 2 * kNominalPeriod);
  env.reset();
  PortPlan plan = read_plan(env, kOnus, kAllocsPerOnu);
  plan.setup.poll_log2 = poll_log2;
  const uint64_t active = active_count(plan);
  const uint64_t visits = std::max<uint64_t>(1, static_cast<uint64_t>(kAllocs) >> plan.setup.poll_log2);
  apply_plan(env, kReadPort, plan);
  start_probes(env);
  FrameBook book(env, plan);
  env.start_sync(kReadPort, 100, kNominalPeriod);
  run_frames(env, 4, "warm-up");
  const size_t first = book.size();

  // Open a window at each snapshot, mark its gather ready and close it at the gather's first read
  std::vector<SweepWindow> windows;
  std::vector<uint64_t> records;
  bool open = false;
  env.set_record_hook([&](int port, uint64_t beat, uint64_t cycle) {
    if (port != kReadPort || bits(beat, 63, 60) != kDescRecord) return;
    records.push_back(cycle);
    if (open) windows.back().clean = false;
  });
  const size_t hook_start = book.size();
  env.set_step_hook([&](uint64_t cycle) {
    if (book.size() > hook_start + windows.size()) {
      SweepWindow window;
      window.frame = book.samples().back().frame;
      window.start = cycle;
      window.at_start = book.samples().back().at;
      for (uint64_t at : records) window.clean = window.clean && at + kRecordGuard < cycle;
      records.clear();
      windows.push_back(window);
      open = true;
    }
    if (!open) return;
    SweepWindow& window = windows.back();
    if (window.end == 0 && env.probes().now("gather_ready", kReadPort) != 0) {
      window.end = cycle;
      window.at_end = table_counts(env, kReadPort);
    }
    if (window.end == 0) return;
    const TableCounts now = table_counts(env, kReadPort);
    if (now.reads != window.at_end.reads || cycle >= window.end + kGatherLimit) {
      window.tail = cycle;
      window.at_tail = now;
      window.clean = window.clean && now.reads != window.at_end.reads;
      open = false;
    }
  });
  run_frames(env, frames, "measure");
  env.set_step_hook(nullptr);
  env.set_record_hook(nullptr);
  env.enable_probes(false);

  // Hold every frame to the read target, and every clean sweep to its visits
  check_frames(book, first, active, what);
  uint64_t clean = 0;
  uint64_t read = 0;
  uint64_t written = 0;
  for (const SweepWindow& w : windows) {
    if (w.tail == 0) continue;
    TableCounts seen = w.at_end.since(w.at_start);
    const uint64_t early = seen.writes;
    seen.writes = w.at_tail.since(w.at_start).writes;
    rep().info("%s: sweep of frame %u%s: %llu reads in %llu cycles to the gather ready, %llu writes, %llu "
               "of them before it, %llu entries visited", what, w.frame, w.clean ? "" : ", not counted",
               static_cast<unsigned long long>(seen.reads), static_cast<unsigned long long>(w.end - w.start),
               static_cast<unsigned long long>(seen.writes), static_cast<unsigned long long>(early),
               static_cast<unsigned long long>(visits));
    if (!w.clean) continue;
    ++clean;
    read += seen.reads;
    written += seen.writes;
    if (seen.reads != visits || seen.writes > visits) {
      rep().error("%s: sweep of frame %u read %llu and wrote %llu entries, it visits %llu", what, w.frame,
                  static_cast<unsigned long long>(seen.reads), static_cast<unsigned long long>(seen.writes),
                  static_cast<unsigned long long>(visits));
    }
  }
  const double per_frame = clean ? static_cast<double>(written) / static_cast<double>(clean) : 0.0;
  rep().info("%s: %llu of %zu sweeps counted, %llu reads and %llu writes, %.2f writes a sweep "
             "(%.3f per active alloc per frame, %.0f%% of the entries visited)", what,
             static_cast<unsigned long long>(clean), windows.size(), static_cast<unsigned long long>(read),
             static_cast<unsigned long long>(written), per_frame, per_frame / static_cast<double>(active),
             clean ? 100.0 * per_frame / static_cast<double>(visits) : 0.0);
  if (clean * 2 < frames) {
    rep().error("%s: %llu sweeps of %llu frames counted, so the case is not reached", what,
                static_cast<unsigned long long>(clean), static_cast<unsigned long long>(frames));
  }
  if (written == 0) rep().error("%s: no sweep wrote an entry, so the case is not reached", what);
  final_checks(env, {kReadPort});
}

}  // namespace

// The sweep at the reset poll interval of 128 frames, 8 entries a snapshot
TB_TEST(test_sweep_writes, "sweep_writes", 914) { measure_sweep(env, args, 7, "sweep_writes"); }

// The sweep at the shortest poll interval of 8 frames, 128 entries a snapshot, where the idle
// allocs are polled from the ninth frame after their commit on
TB_TEST(test_sweep_writes_poll8, "sweep_writes_poll8", 915) { measure_sweep(env, args, 3, "sweep_writes_poll8"); }

}  // namespace tb
