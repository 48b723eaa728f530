// Work of a snapshot

#include <algorithm>
#include <array>
#include <deque>
#include <functional>

#include "tb_cal.h"
#include "tb_plan.h"
#include "tb_power.h"
#include "tb_report.h"
#include "tb_test.h"

namespace tb {

namespace {

// Bits of frame_evt_t and est_rec_t
constexpr int kSnapshotBit = 50;
constexpr int kBoundaryBit = 49;
constexpr int kMarkerBit = 59;

// Cycles between the reports sent at a short period
constexpr uint64_t kRecordGap = 64;

// Newer snapshots after which an unfinished snapshot is given up
constexpr size_t kOpenSnapshots = 4;

enum Work { kCopy, kSettle, kSweep, kRecords, kCalendar, kPlacement, kAllDone, kWorks };

const char* const kWorkNames[kWorks] = {
    "commit copy to copy_done", "settling to pwr_frame_ready", "sweep to gather_ready of gd_est",
    "sweep to the first held record", "calendar to dyn_ready of gd_cal", "window placement to place_done",
    "snapshot to all work done",
};

struct Snap {
  uint64_t cycle = 0;
  bool boundary = false;
  bool job = false;
  bool late = false;
  bool calendar = false;
  bool marker = false;
  bool judged = false;
  std::array<uint64_t, kWorks> done{};
};

struct WorkMax {
  uint64_t count = 0;
  uint64_t max = 0;
  uint64_t max_snapshot = 0;
};

// Reads one probe of one port
class Signal {
 public:
  void bind(Env& env, const char* label, int port) {
    for (const ProbeValue& value : env.probes().values()) {
      if (value.label == label && value.port == port) {
        value_ = &value;
        return;
      }
    }
    rep().fatal("no probe %s for port %d", label, port);
  }
  uint64_t read() const {
    if (value_->width <= 8) return *static_cast<const uint8_t*>(value_->data);
    if (value_->width <= 16) return *static_cast<const uint16_t*>(value_->data);
    if (value_->width <= 32) return *static_cast<const uint32_t*>(value_->data);
    return *static_cast<const uint64_t*>(value_->data);
  }

 private:
  const ProbeValue* value_ = nullptr;
};

// Follows every snapshot of every port to the end of each unit's work for it
class WorkTracker {
 public:
  explicit WorkTracker(Env& env) : env_(env) {
    std::string reason;
    if (!env.probes().resolve(env.context(), reason)) rep().fatal("probes cannot be read: %s", reason.c_str());
    copy_done_.bind(env, "copy_done", -1);
    job_late_.bind(env, "job_late", -1);
    for (int p = 0; p < kPorts; ++p) {
      Port& port = ports_[p];
      port.event.bind(env, "frame_event", p);
      port.settled.bind(env, "pwr_ready", p);
      port.gather.bind(env, "gather_ready", p);
      port.calendar.bind(env, "cal_ready", p);
      port.placed.bind(env, "place_done", p);
      port.job_open.bind(env, "job_open", p);
      port.record.bind(env, "est_record", p);
      port.record_valid.bind(env, "est_record_valid", p);
      port.record_ready.bind(env, "est_record_ready", p);
    }
    env.set_step_hook([this](uint64_t cycle) { on_cycle(cycle); });
  }
  ~WorkTracker() { env_.set_step_hook(nullptr); }

  // Judge and count every snapshot that a newer one has followed
  void finish() {
    env_.set_step_hook(nullptr);
    for (int p = 0; p < kPorts; ++p) {
      while (!ports_[p].open.empty() && ports_[p].open.front().judged) retire(p);
    }
  }

  // Run an action of the test in every cycle, ahead of the tracking
  void set_action(std::function<void(uint64_t)> action) { action_ = std::move(action); }

  // Whether the newest snapshot of every port has its work done
  bool settled() const {
    for (const Port& port : ports_) {
      if (port.open.empty() || !missing(port.open.back()).empty()) return false;
    }
    return true;
  }

  const WorkMax& max(int port, Work work) const { return ports_[port].max[work]; }
  uint64_t snapshots(int port) const { return ports_[port].snapshots; }
  uint64_t boundaries(int port) const { return ports_[port].boundaries; }
  uint64_t unfinished(int port) const { return ports_[port].unfinished; }
  uint64_t no_sweep_end(int port) const { return ports_[port].no_sweep_end; }

 private:
  struct Port {
    Signal event, settled, gather, calendar, placed, job_open, record, record_valid, record_ready;
    bool settled_before = true;
    bool gather_before = true;
    bool calendar_before = true;
    bool record_waited = false;
    bool armed = false;
    std::deque<Snap> open;
    std::array<WorkMax, kWorks> max{};
    uint64_t snapshots = 0;
    uint64_t boundaries = 0;
    uint64_t unfinished = 0;
    uint64_t no_sweep_end = 0;
  };

  // Oldest open snapshot that waits for a result, or none
  template <typename Wants>
  static Snap* oldest(Port& port, Wants wants) {
    for (Snap& snap : port.open) {
      if (wants(snap)) return &snap;
    }
    return nullptr;
  }

  static bool required(const Snap& snap, Work work) {
    switch (work) {
      case kSettle: return true;
      case kCopy:
      case kPlacement: return snap.boundary;
      case kSweep: return snap.boundary && snap.job && !snap.late;
      case kCalendar: return snap.calendar;
      default: return false;
    }
  }

  static std::string missing(const Snap& snap) {
    std::string text;
    for (int w = 0; w < kAllDone; ++w) {
      const Work work = static_cast<Work>(w);
      if (required(snap, work) && snap.done[w] == 0) text += std::string(text.empty() ? "" : ", ") + kWorkNames[w];
    }
    return text;
  }

  void on_cycle(uint64_t cycle) {
    if (action_) action_(cycle);
    const uint64_t copy_done = copy_done_.read();
    const uint64_t job_late = job_late_.read();
    for (int p = 0; p < kPorts; ++p) on_port(p, cycle, (copy_done >> p) & 1, (job_late >> p) & 1);
  }

  void on_port(int p, uint64_t cycle, bool copy_done, bool job_late) {
    Port& port = ports_[p];

    // Take the ends of work seen in this cycle
    if (copy_done) {
      if (Snap* snap = oldest(port, [](const Snap& s) { return s.boundary && s.done[kCopy] == 0; })) {
        snap->done[kCopy] = cycle;
      }
    }
    const bool settled = port.settled.read() != 0;
    if (settled && !port.settled_before) {
      if (Snap* snap = oldest(port, [](const Snap& s) { return s.done[kSettle] == 0; })) snap->done[kSettle] = cycle;
    }
    port.settled_before = settled;
    const bool gather = port.gather.read() != 0;
    if (gather && !port.gather_before) {
      if (Snap* snap = oldest(port, [](const Snap& s) { return s.boundary && s.job && s.done[kSweep] == 0; })) {
        snap->done[kSweep] = cycle;
      }
    }
    port.gather_before = gather;
    if (job_late) {
      for (auto it = port.open.rbegin(); it != port.open.rend(); ++it) {
        if (it->boundary && it->cycle < cycle) {
          it->late = true;
          break;
        }
      }
    }
    const bool calendar = port.calendar.read() != 0;
    if (!calendar && port.calendar_before) {
      for (auto it = port.open.rbegin(); it != port.open.rend(); ++it) {
        if (it->boundary && it->cycle < cycle) {
          it->calendar = true;
          break;
        }
      }
    }
    if (calendar && !port.calendar_before) {
      if (Snap* snap = oldest(port, [](const Snap& s) { return s.calendar && s.done[kCalendar] == 0; })) {
        snap->done[kCalendar] = cycle;
      }
    }
    port.calendar_before = calendar;
    if (port.placed.read() != 0) {
      if (Snap* snap = oldest(port, [](const Snap& s) { return s.boundary && s.done[kPlacement] == 0; })) {
        snap->done[kPlacement] = cycle;
      }
    }

    // Follow the marker into gd_est, and time the first record behind it when that record had to wait.
    // Records are held after a boundary until the write-back of its job, so only the markers of
    // the other snapshots are timed.
    const bool valid = port.record_valid.read() != 0;
    const bool ready = port.record_ready.read() != 0;
    if (valid && ready) {
      if (bits(port.record.read(), kMarkerBit, kMarkerBit)) {
        Snap* snap = oldest(port, [](const Snap& s) { return !s.marker; });
        if (snap) snap->marker = true;
        port.armed = snap && !snap->boundary;
      } else if (port.armed) {
        if (port.record_waited) {
          if (Snap* snap = oldest(port, [](const Snap& s) { return s.marker && !s.boundary && s.done[kRecords] == 0; })) {
            snap->done[kRecords] = cycle;
          }
        }
        port.armed = false;
      }
    }
    port.record_waited = valid && !ready;

    // A new snapshot judges the ones before it
    const uint64_t event = port.event.read();
    if (!bits(event, kSnapshotBit, kSnapshotBit)) return;
    for (Snap& snap : port.open) {
      if (snap.judged) continue;
      snap.judged = true;
      const std::string left = missing(snap);
      if (left.empty()) continue;
      ++port.unfinished;
      rep().error("port %d: the snapshot in cycle %llu found the work of the snapshot in cycle %llu not done: %s", p,
                  static_cast<unsigned long long>(cycle), static_cast<unsigned long long>(snap.cycle), left.c_str());
    }
    while (!port.open.empty() && (missing(port.open.front()).empty() || port.open.size() >= kOpenSnapshots)) {
      if (!port.open.front().judged) break;
      retire(p);
    }
    Snap snap;
    snap.cycle = cycle;
    snap.boundary = bits(event, kBoundaryBit, kBoundaryBit) != 0;
    snap.job = snap.boundary && port.job_open.read() != 0;
    port.open.push_back(snap);
    ++port.snapshots;
    port.boundaries += snap.boundary;
  }

  // Count the intervals of the oldest snapshot
  void retire(int p) {
    Port& port = ports_[p];
    Snap& snap = port.open.front();
    if (snap.boundary && snap.job && !snap.late && snap.done[kSweep] == 0) ++port.no_sweep_end;
    if (snap.boundary && (!snap.job || snap.late)) ++port.no_sweep_end;
    uint64_t all = 0;
    for (int w = 0; w < kAllDone; ++w) {
      if (snap.done[w] == 0) continue;
      const uint64_t interval = snap.done[w] - snap.cycle;
      WorkMax& m = port.max[w];
      ++m.count;
      if (interval > m.max) {
        m.max = interval;
        m.max_snapshot = snap.cycle;
      }
      all = std::max(all, interval);
    }
    if (missing(snap).empty()) {
      WorkMax& m = port.max[kAllDone];
      ++m.count;
      if (all > m.max) {
        m.max = all;
        m.max_snapshot = snap.cycle;
      }
    }
    port.open.pop_front();
  }

  Env& env_;
  std::function<void(uint64_t)> action_;
  Signal copy_done_;
  Signal job_late_;
  std::array<Port, kPorts> ports_;
};

// A port with every ONU and alloc entry provisioned, the calendar full and discovery windows
struct FullPort {
  PortPlan plan;
  CalPlan calendar;
};

FullPort full_port(Env& env, int port) {
  static const uint8_t kCycleCodes[kMaxPorts] = {0, 2, 1, 0};
  static const uint16_t kDiscoveryPeriods[kMaxPorts] = {1, 2, 3, 1};
  static const uint16_t kWindowWords[kMaxPorts] = {2000, 3000, 2500, 1500};
  FullPort result;
  PlanShape shape;
  shape.onus = 240;
  shape.allocs_per_onu = 4;
  shape.cycle_code = kCycleCodes[port];
  shape.snapshot_offset = 0;
  shape.load = 1.6;
  shape.fec = port == 3;
  shape.poll_log2 = 3;
  result.plan = make_plan(env.rng(), shape);
  for (OnuSpec& onu : result.plan.onus) {
    onu.doze_frames = static_cast<uint16_t>(env.rng().range(2, 6));
    onu.sleep_frames = static_cast<uint16_t>(env.rng().range(2, 6));
    onu.aware_frames = static_cast<uint16_t>(env.rng().range(0, 3));
  }
  CalShape cal_shape;
  cal_shape.onus = 16;
  cal_shape.entries_per_onu = 4;
  result.calendar = make_cal_plan(env.rng(), port, result.plan, cal_shape);

  // Write the calendar part, then the windows and the dynamic part with its commit
  fast_axil(env);
  for (const OnuSpec& onu : result.calendar.onus) env.provision_onu(port, onu);
  for (const AllocSpec& alloc : result.calendar.allocs) env.provision_alloc(port, alloc);
  for (const auto& entry : result.calendar.entries) env.calendar_write(port, entry.first, entry.second);
  env.write(port_reg(port, kPortDiscovery),
            kDiscoveryPeriods[port] | (static_cast<uint32_t>(kWindowWords[port]) << 16));
  normal_axil(env);
  apply_plan(env, port, result.plan);
  rep().info("port %d: %zu ONUs and %zu allocs, %zu calendar entries, N %d, SNAPSHOT 0, poll interval 8 frames, "
             "discovery every %u frames with windows of %u words", port,
             result.plan.onus.size() + result.calendar.onus.size(),
             result.plan.allocs.size() + result.calendar.allocs.size(), result.calendar.entries.size(),
             cycle_frames_of(shape.cycle_code), kDiscoveryPeriods[port], kWindowWords[port]);
  return result;
}

// Write every SLA and ONU entry of every port again
void rewrite_tables(Env& env, const std::vector<FullPort>& ports) {
  fast_axil(env);
  for (int p = 0; p < kPorts; ++p) {
    for (const OnuSpec& onu : ports[p].plan.onus) env.provision_onu(p, onu);
    for (const OnuSpec& onu : ports[p].calendar.onus) env.provision_onu(p, onu);
    for (const AllocSpec& alloc : ports[p].plan.allocs) env.provision_alloc(p, alloc);
    for (const AllocSpec& alloc : ports[p].calendar.allocs) env.provision_alloc(p, alloc);
  }
  normal_axil(env);
}

// Send every dynamic ONU into cyclic sleep
void sleep_all(Env& env, const std::vector<FullPort>& ports) {
  fast_axil(env);
  for (int p = 0; p < kPorts; ++p) {
    for (const OnuSpec& onu : ports[p].plan.onus) power_command(env, p, onu.onu, 2);
  }
  normal_axil(env);
}

// Wake every dynamic ONU, one beat a cycle on the wake stream
void wake_all(Env& env, const std::vector<FullPort>& ports) {
  for (int p = 0; p < kPorts; ++p) {
    for (const OnuSpec& onu : ports[p].plan.onus) env.wake().push(wake_beat(p, onu.onu));
  }
  env.wait_until([&] { return env.wake().pending() == 0; }, kNominalPeriod, "every wake taken");
}

// Wait for the snapshot of the longest cycle's port that comes last before a boundary
void wait_last_before_boundary(Env& env, int port, int frames) {
  FrameTimer& timer = env.timer(port);
  const uint64_t boundary = timer.last_boundary();
  env.wait_until([&] { return timer.last_boundary() != boundary; }, (frames + 2) * kNominalPeriod, "a boundary");
  const uint32_t epoch = timer.epoch();
  env.wait_until([&] { return timer.epoch() >= epoch + static_cast<uint32_t>(frames - 1); },
                 (frames + 2) * kNominalPeriod, "the last snapshot of the cycle");
}

// Every port with full tables, a full calendar, windows and the shortest poll interval, and commits that
// rewrite every SLA and ONU entry of every port at one boundary, at which every dynamic ONU, sent to cyclic
// sleep before, has a wake to settle. Each snapshot's commit copy, settling, calendar, placement and sweep
// must end less than SnapshotSpacing cycles after it, and before the next snapshot of the port. At the
// nominal period the records come from the ONUs' traffic at 1.6 times the frame. At a short period every
// map is missed, so reports enter the record stream every 64 cycles instead.
void snapshot_work(Env& env, const TestArgs& args, uint32_t period) {
  const uint64_t rounds = scaled(3, args);
  env.set_watchdog((rounds * (8 * kPorts + 12) + 30) * kNominalPeriod);
  env.reset();
  std::vector<FullPort> ports;
  for (int p = 0; p < kPorts; ++p) ports.push_back(full_port(env, p));
  const bool spaced = period < kSnapshotSpacing;
  for (int p = 0; p < kPorts; ++p) {
    if (spaced) {
      env.write(port_reg(p, kPortSync), period | (ports[p].plan.sync_tolerance << 24));
      env.framer(p).set_allow_truncation(true);
      env.framer(p).set_allow_skips(true);
    }
    env.start_sync(p, 100, period);
  }
  if (spaced) rep().info("every port: SYNC period %u before the lock, edges every %u cycles", period, period);
  run_frames(env, 3, "lock and commit");
  for (int p = 0; p < kPorts; ++p) {
    const uint32_t commit = settle_commit(env, p);
    if (commit & 2) rep().error("port %d: first commit refused with reason %u", p, (commit >> 4) & 0xF);
  }

  // Longest cycle of the build, whose boundaries every port shares
  int long_port = 0;
  for (int p = 0; p < kPorts; ++p) {
    if (cycle_frames_of(ports[p].plan.setup.cycle_code) > cycle_frames_of(ports[long_port].plan.setup.cycle_code)) {
      long_port = p;
    }
  }
  const int long_frames = cycle_frames_of(ports[long_port].plan.setup.cycle_code);

  WorkTracker tracker(env);
  if (spaced) {
    tracker.set_action([&](uint64_t cycle) {
      if (cycle % kRecordGap != 0) return;
      for (int p = 0; p < kPorts; ++p) {
        const std::vector<AllocSpec>& allocs = ports[p].plan.allocs;
        const int index = allocs[env.rng().below(static_cast<uint32_t>(allocs.size()))].index;
        RecordDesc record;
        record.report_valid = true;
        record.tag = (static_cast<uint32_t>(env.model().est(p, index).gen) << 10) | static_cast<uint32_t>(index);
        record.frame = env.timer(p).frame() & 0xFF;
        record.occupancy = env.rng().below(4000);
        env.rpt(p).push(encode_record(record));
      }
    });
  }
  run_frames(env, 4, "steady");

  // Rewrite every entry, then request every commit within the last frame before a shared boundary
  std::array<uint32_t, kPorts> applied{};
  for (int p = 0; p < kPorts; ++p) applied[p] = env.read(port_reg(p, kPortCommit)) >> 16;
  for (uint64_t round = 1; round <= rounds; ++round) {
    const uint64_t start = env.cycle();
    sleep_all(env, ports);
    rewrite_tables(env, ports);
    rep().info("round %llu: every dynamic ONU sent to sleep, every SLA and ONU entry of %d ports written in %llu cycles",
               static_cast<unsigned long long>(round), kPorts, static_cast<unsigned long long>(env.cycle() - start));
    wait_last_before_boundary(env, long_port, long_frames);
    env.run(2000);
    wake_all(env, ports);
    fast_axil(env);
    for (int p = 0; p < kPorts; ++p) env.commit(p);
    normal_axil(env);
    for (int p = 0; p < kPorts; ++p) {
      const uint32_t commit = settle_commit(env, p);
      const uint32_t count = commit >> 16;
      rep().info("round %llu: port %d COMMIT 0x%08x, %u applied since the start, %llu held so far",
                 static_cast<unsigned long long>(round), p, commit, count - applied[p],
                 static_cast<unsigned long long>(env.held_commits(p)));
      if (commit & 2) rep().error("port %d: commit refused with reason %u", p, (commit >> 4) & 0xF);
      if (count != applied[p] + round) rep().error("port %d: %u commits applied, expected %llu", p, count - applied[p],
                                                   static_cast<unsigned long long>(round));
    }
    run_frames(env, 2, "after the commit");
  }
  run_frames(env, long_frames + 1, "last frames");

  // Read the counters after the work of a fresh snapshot of every port is done, since a window is
  // counted at its placement
  std::array<uint64_t, kPorts> seen{};
  for (int p = 0; p < kPorts; ++p) seen[p] = tracker.snapshots(p);
  env.wait_until([&] {
    for (int p = 0; p < kPorts; ++p) {
      if (tracker.snapshots(p) == seen[p]) return false;
    }
    return tracker.settled();
  }, 2 * kNominalPeriod, "the work of a fresh snapshot of every port");
  tracker.finish();

  // Largest interval of each kind per port
  for (int p = 0; p < kPorts; ++p) {
    rep().info("port %d: %llu snapshots, %llu boundaries, %llu boundaries without a sweep end (no job, late job or no "
               "gather_ready), %llu snapshots that found the work before them not done", p,
               static_cast<unsigned long long>(tracker.snapshots(p)), static_cast<unsigned long long>(tracker.boundaries(p)),
               static_cast<unsigned long long>(tracker.no_sweep_end(p)),
               static_cast<unsigned long long>(tracker.unfinished(p)));
    for (int w = 0; w < kWorks; ++w) {
      const WorkMax& m = tracker.max(p, static_cast<Work>(w));
      rep().info("port %d: %-34s max %5llu cycles over %3llu snapshots, at the snapshot in cycle %llu (%d-port build)",
                 p, kWorkNames[w], static_cast<unsigned long long>(m.max), static_cast<unsigned long long>(m.count),
                 static_cast<unsigned long long>(m.max_snapshot), kPorts);
      if (m.max >= kSnapshotSpacing) {
        rep().error("port %d: %s took %llu cycles after the snapshot in cycle %llu, not below the snapshot spacing of %llu",
                    p, kWorkNames[w], static_cast<unsigned long long>(m.max),
                    static_cast<unsigned long long>(m.max_snapshot), static_cast<unsigned long long>(kSnapshotSpacing));
      }
    }

    // Fail a run that did not reach its case
    const bool cycles = cycle_frames_of(ports[p].plan.setup.cycle_code) > 1;
    for (Work work : {kCopy, kSettle, kSweep, kCalendar, kPlacement, kAllDone}) {
      if (spaced && work == kSweep) continue;
      if (tracker.max(p, work).count == 0) rep().error("port %d: no %s was measured", p, kWorkNames[work]);
    }
    if (!spaced && cycles && tracker.max(p, kRecords).count == 0) {
      rep().error("port %d: no %s was measured", p, kWorkNames[kRecords]);
    }
    if (tracker.max(p, kCalendar).count < rounds) {
      rep().error("port %d: %llu calendar copies measured for %llu commits", p,
                  static_cast<unsigned long long>(tracker.max(p, kCalendar).count),
                  static_cast<unsigned long long>(rounds));
    }
  }
  final_checks(env, [] {
    std::vector<int> all;
    for (int p = 0; p < kPorts; ++p) all.push_back(p);
    return all;
  }());
}

}  // namespace

TB_TEST(test_snapshot_work, "snapshot_work", 951) { snapshot_work(env, args, kNominalPeriod); }

// The same with edges and a SYNC period of 2,000 cycles from the lock, so that the snapshots come
// SnapshotSpacing apart
TB_TEST(test_snapshot_work_spaced, "snapshot_work_spaced", 952) { snapshot_work(env, args, 2000); }

}  // namespace tb
