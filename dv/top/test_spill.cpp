// Wakes aimed at the frames that windows run into

#include <algorithm>
#include <array>
#include <map>
#include <vector>

#include "tb_cal.h"
#include "tb_plan.h"
#include "tb_power.h"
#include "tb_report.h"
#include "tb_tables.h"
#include "tb_test.h"

namespace tb {

namespace {

constexpr int kSpillPorts = 2;
constexpr int kSpillOnus = 40;
constexpr int kBlinkers = 6;
constexpr int kAwakeOnus = 6;
constexpr uint16_t kLongSleep = 300;
constexpr uint64_t kAimSpan = 4;
constexpr uint16_t kWakeBound = 2;

// Window settings of one port and phase, period 0 for ranging windows only
struct SpillCase {
  uint8_t rate;
  uint8_t cycle_code;
  uint16_t period;
  uint16_t length;
  bool next_cycle;
  bool short_spill;
};

struct SpillPhase {
  uint64_t frames;
  std::array<SpillCase, kSpillPorts> ports;
};

using SpillPhases = std::vector<SpillPhase>;

// Windows at 10G that leave room in the frame they run into. At N = 4 a discovery period of 3
// moves the due frames back by one each cycle, so any three cycles in a row place a window in the
// last frame, which runs into the next cycle. Port 0 has a calendar slot due every other frame,
// and its last windows end inside that slot's words of the next frame.
const SpillPhases kRoomPhases = {
    {12, {{{2, 0, 1, 45000, true, false}, {2, 2, 3, 50000, true, false}}}},
    {6, {{{2, 1, 2, 58000, false, false}, {2, 2, 0, 62000, false, false}}}},
    {6, {{{2, 0, 0, 37880, true, true}, {2, 1, 0, 40000, false, false}}}},
};
constexpr int kCalendarPort = 0;
constexpr uint16_t kCalendarWords = 1950;

// Windows at 2.5G of two frames less 10 words. Such a window is placed only in a frame without
// planned report slots, and it then leaves 10 words of the next frame, less than the smallest report
// slot of the plans (16 words).
constexpr uint16_t kFullLength = 2 * kFrameWords2G5 - 10;
const SpillPhases kFullPhases = {
    {12, {{{1, 0, 2, kFullLength, true, false}, {1, 1, 2, kFullLength, false, false}}}},
};

const uint16_t kSnapshotOffsets[kSpillPorts] = {20000, 3000};

enum Aim : int { kAfterWindow = 0, kBeforeSpill = 1, kAfterSpill = 2, kAims = 3 };

const char* const kAimNames[kAims] = {"just after the snapshot of the window frame",
                                      "just before the snapshot of the spill frame",
                                      "just after the snapshot of the spill frame"};

// What each case reached
struct CaseFigures {
  uint64_t spills = 0;
  uint64_t into_next_cycle = 0;
  std::array<uint64_t, kAims> offered{};
  std::array<uint64_t, kAims> on_aim{};
  std::array<uint64_t, kAims> served{};
  uint64_t spill_frames = 0;
  uint64_t planned_reports = 0;
  uint64_t extra_reports = 0;
  uint64_t competing_frames = 0;
  uint64_t refused_reports = 0;
  uint64_t missed = 0;
  uint64_t inside_calendar = 0;
  uint64_t largest_distance = 0;
};

// One aimed wake and what became of it
struct AimedWake {
  int port = 0;
  int onu = 0;
  int aim = 0;
  int case_index = 0;
  uint16_t window_frame = 0;
  uint64_t offered_cycle = 0;
  uint64_t accepted_cycle = 0;
  uint16_t accepted_frame = 0;
  bool accepted = false;
  bool woken_known = false;
  uint16_t woken_frame = 0;
  bool granted = false;
  bool missed = false;
};

uint32_t discovery_word(const SpillCase& c) { return c.period | (static_cast<uint32_t>(c.length) << 16); }

uint32_t ctrl_word(const SpillCase& c) { return c.rate | (static_cast<uint32_t>(c.cycle_code) << 4); }

// Wake aimer and first-grant tracker
class SpillWakes {
 public:
  SpillWakes(Env& env, const SpillPhases& phases, const std::array<std::vector<int>, kSpillPorts>& sleepers)
      : env_(env), phases_(phases), sleepers_(sleepers), figures_(phases.size()) {
    env_.set_snap_hook([this](int port, const FrameEvent& event, const gd::SnapInfo& info) {
      on_snapshot(port, event, info);
    });
    env_.set_frame_hook([this](const FrameEvent& event) { on_frame(event); });
    env_.set_wake_hook([this](uint64_t beat, uint64_t cycle) { on_wake(beat, cycle); });
    env_.set_map_hook([this](int port, const std::vector<uint64_t>& beats) { on_map(port, beats); });
    env_.set_step_hook([this](uint64_t cycle) {
      while (!offers_.empty() && offers_.begin()->first <= cycle) {
        const AimedWake& wake = wakes_[offers_.begin()->second];
        env_.wake().push(wake_beat(wake.port, wake.onu));
        offers_.erase(offers_.begin());
      }
    });
  }

  ~SpillWakes() {
    env_.set_snap_hook(nullptr);
    env_.set_frame_hook(nullptr);
    env_.set_wake_hook(nullptr);
    env_.set_map_hook(nullptr);
    env_.set_step_hook(nullptr);
  }

  void aim(bool on) { aiming_ = on; }
  size_t offered() const { return wakes_.size(); }
  size_t granted() const {
    return static_cast<size_t>(
        std::count_if(wakes_.begin(), wakes_.end(), [](const AimedWake& wake) { return wake.granted; }));
  }
  bool busy(int port, int onu) const { return busy_[port].count(onu) != 0; }
  const CaseFigures& figures(int phase, int port) const { return figures_[phase][port]; }

  // Flag wakes never granted
  void check_granted() const {
    for (const AimedWake& wake : wakes_) {
      if (wake.granted) continue;
      rep().error("port %d: wake of ONU %d offered in cycle %llu (%s of frame %u) %s", wake.port, wake.onu,
                  static_cast<unsigned long long>(wake.offered_cycle), kAimNames[wake.aim], wake.window_frame,
                  wake.accepted ? "was accepted and never granted" : "was never accepted");
    }
  }

 private:
  // Case of the active settings
  int case_of(int port) const {
    const gd::PortCfg& cfg = env_.model().active_cfg(port);
    for (size_t phase = 0; phase < phases_.size(); ++phase) {
      const SpillCase& c = phases_[phase].ports[port];
      if (cfg.rate == c.rate && cfg.frames() == cycle_frames_of(c.cycle_code) && cfg.discovery_period == c.period &&
          cfg.discovery_words == c.length) {
        return static_cast<int>(phase);
      }
    }
    return -1;
  }

  uint16_t frame_at(int port, uint64_t cycle) const {
    uint16_t frame = env_.timer(port).frame();
    for (const auto& start : starts_[port]) {
      if (start.first <= cycle) frame = start.second;
    }
    return frame;
  }

  void on_frame(const FrameEvent& event) {
    if (event.port >= kSpillPorts || !event.frame_start) return;
    starts_[event.port].emplace_back(event.cycle, event.frame);
    if (starts_[event.port].size() > 16) starts_[event.port].erase(starts_[event.port].begin());
  }

  void on_wake(uint64_t beat, uint64_t cycle) {
    const int port = static_cast<int>(bits(beat, 59, 58));
    const int onu = static_cast<int>(bits(beat, 55, 48));
    auto it = busy_[port].find(onu);
    if (it == busy_[port].end()) return;
    AimedWake& wake = wakes_[it->second];
    if (wake.accepted) return;
    wake.accepted = true;
    wake.accepted_cycle = cycle;
    wake.accepted_frame = frame_at(port, cycle);
  }

  void on_snapshot(int port, const FrameEvent& event, const gd::SnapInfo& info) {
    if (port >= kSpillPorts) return;
    snapshots_[port][event.map_frame] = event.cycle;

    // Settle woken frames. A wake of the snapshot cycle itself belongs to the next snapshot.
    for (const auto& entry : busy_[port]) {
      AimedWake& wake = wakes_[entry.second];
      if (!wake.accepted || wake.woken_known || wake.accepted_cycle >= event.cycle) continue;
      wake.woken_known = true;
      wake.woken_frame = event.map_frame;
      judge_aim(wake);
    }
    if (!aiming_ || !info.map) return;

    // Aim wakes at a spilling window
    const gd::WindowPlace& window = env_.model().window(port, info.frame_index);
    const int case_index = case_of(port);
    if (!window.valid || window.spill == 0 || case_index < 0) return;
    CaseFigures& fig = figures_[case_index][port];
    ++fig.spills;
    fig.into_next_cycle += info.frame_index + 1 == env_.model().active_cfg(port).frames();
    spill_frames_[port][static_cast<uint16_t>(event.map_frame + 1)] = case_index;
    const uint64_t next = event.cycle + env_.timer(port).period();
    const std::array<uint64_t, 5> cycles = {event.cycle + 1, event.cycle + 2, next - 2, next - 1, next};
    const std::array<int, 5> aims = {kAfterWindow, kAfterWindow, kBeforeSpill, kBeforeSpill, kAfterSpill};
    std::vector<int> free;
    for (int onu : sleepers_[port]) {
      if (env_.model().power(port, onu).sleeping() && !busy(port, onu)) free.push_back(onu);
    }
    for (size_t i = 0; i < cycles.size() && !free.empty(); ++i) {
      const size_t pick = env_.rng().below(static_cast<uint32_t>(free.size()));
      AimedWake wake;
      wake.port = port;
      wake.onu = free[pick];
      wake.aim = aims[i];
      wake.case_index = case_index;
      wake.window_frame = event.map_frame;
      wake.offered_cycle = cycles[i];
      free.erase(free.begin() + static_cast<long>(pick));
      busy_[port][wake.onu] = wakes_.size();
      offers_.emplace(cycles[i], wakes_.size());
      wakes_.push_back(wake);
      ++fig.offered[wake.aim];
    }
  }

  // Judge a wake against its aim
  void judge_aim(const AimedWake& wake) {
    const uint16_t spill = static_cast<uint16_t>(wake.window_frame + 1);
    const uint16_t target = wake.aim == kAfterSpill ? static_cast<uint16_t>(spill + 1) : spill;
    const uint16_t near_frame = wake.aim == kAfterWindow ? wake.window_frame : spill;
    const auto near = snapshots_[wake.port].find(near_frame);
    const bool before = wake.aim == kBeforeSpill;
    bool on_aim = wake.woken_frame == target && near != snapshots_[wake.port].end();
    if (on_aim) {
      const uint64_t snap = near->second;
      on_aim = before ? wake.accepted_cycle < snap && snap - wake.accepted_cycle <= kAimSpan
                      : wake.accepted_cycle >= snap && wake.accepted_cycle - snap <= kAimSpan;
    }
    if (!on_aim) {
      rep().error("port %d: wake of ONU %d aimed %s of frame %u was accepted in cycle %llu and woke it from "
                  "frame %u, not frame %u", wake.port, wake.onu, kAimNames[wake.aim], wake.window_frame,
                  static_cast<unsigned long long>(wake.accepted_cycle), wake.woken_frame, target);
      return;
    }
    ++figures_[wake.case_index][wake.port].on_aim[wake.aim];
  }

  void on_map(int port, const std::vector<uint64_t>& beats) {
    if (port >= kSpillPorts || beats.empty() || bits(beats[0], 63, 60) != kDescHeader) return;
    const uint16_t frame = static_cast<uint16_t>(bits(beats[0], 55, 40));
    const gd::PortCfg& cfg = env_.model().active_cfg(port);
    const gd::MapInfo info = env_.model().map_info(port, frame);

    // Take the spill from the window grant
    const uint32_t frame_words = cfg.frame_words();
    const uint32_t length = std::max<uint32_t>(cfg.discovery_words, cfg.overhead(0) +
                                                   wire_words(cfg.window_grant_words, cfg.profile[0].fec));
    const auto spill_it = spill_words_[port].find(frame);
    const int64_t spill = spill_it == spill_words_[port].end() ? -1 : spill_it->second;
    if (spill_it != spill_words_[port].end()) spill_words_[port].erase(spill_it);
    const auto case_it = spill_frames_[port].find(frame);
    const int case_index = case_it == spill_frames_[port].end() ? -1 : case_it->second;
    if (case_it != spill_frames_[port].end()) spill_frames_[port].erase(case_it);
    if (case_index >= 0 && spill < 0) {
      rep().error("port %d frame %u: the model's window runs into this frame, the design's last map had none",
                  port, frame);
    }

    uint64_t woken_granted = 0;
    for (size_t i = 1; i < beats.size(); ++i) {
      if (bits(beats[i], 63, 60) != kDescGrant) continue;
      const GrantDesc g = decode_grant(beats[i]);
      if (g.kind == 3) {
        const int64_t end = static_cast<int64_t>(g.start) - cfg.overhead(0) + length;
        if (end > frame_words) spill_words_[port][static_cast<uint16_t>(frame + 1)] = end - frame_words;
        if ((g.tag & kWindowRangingBit) == 0) continue;
      }

      // Check report slots after the spill
      const int64_t slot = static_cast<int64_t>(g.start) - cfg.overhead(static_cast<int>(g.profile & 3));
      if (g.kind == 2 && spill >= 0) {
        const int64_t region = std::max<int64_t>(spill, info.cal_region);
        if (slot < region) {
          rep().error("port %d frame %u: report slot of ONU %u starts at %lld, before the end of the window's "
                      "spill at %lld", port, frame, g.onu, static_cast<long long>(slot),
                      static_cast<long long>(region));
        }
        if (case_index >= 0) {
          CaseFigures& fig = figures_[case_index][port];
          if (slot < static_cast<int64_t>(info.dyn_start)) {
            ++fig.planned_reports;
          } else {
            ++fig.extra_reports;
          }
        }
      }
      take_grant(port, frame, g, woken_granted);
    }
    if (case_index >= 0) {
      CaseFigures& fig = figures_[case_index][port];
      ++fig.spill_frames;
      fig.inside_calendar += spill >= 0 && spill < static_cast<int64_t>(info.cal_region);
      fig.competing_frames += woken_granted >= 2;
      fig.refused_reports += info.refused_reports;
    }

    // A wake that woke its ONU in this frame must have given it a grant here, unless the model
    // refused an extra report slot of this frame
    for (const auto& entry : busy_[port]) {
      AimedWake& wake = wakes_[entry.second];
      if (!wake.woken_known || wake.woken_frame != frame || wake.missed) continue;
      wake.missed = true;
      ++figures_[wake.case_index][port].missed;
      if (info.refused_reports == 0) {
        rep().error("port %d frame %u: ONU %d, woken from this frame by a wake %s of frame %u, got no grant "
                    "here, and the model refused no report slot", port, frame, wake.onu, kAimNames[wake.aim],
                    wake.window_frame);
      } else {
        rep().info("port %d frame %u: ONU %d woken from this frame got no grant here, where the model refused "
                   "%u extra report slots", port, frame, wake.onu, info.refused_reports);
      }
    }
  }

  // Take a woken ONU's first grant
  void take_grant(int port, uint16_t frame, const GrantDesc& g, uint64_t& woken_granted) {
    auto it = busy_[port].find(static_cast<int>(g.onu));
    if (it == busy_[port].end()) return;
    AimedWake& wake = wakes_[it->second];
    if (!wake.woken_known) return;
    const uint16_t late = static_cast<uint16_t>(frame - wake.woken_frame);
    if (late >= 0x8000) return;
    wake.granted = true;
    busy_[port].erase(it);

    const uint16_t distance = static_cast<uint16_t>(frame - wake.accepted_frame);
    CaseFigures& fig = figures_[wake.case_index][port];
    fig.largest_distance = std::max<uint64_t>(fig.largest_distance, distance);
    if (distance > kWakeBound) {
      rep().error("port %d: ONU %d woken by a request accepted in frame %u (cycle %llu, %s of frame %u) first "
                  "granted in frame %u, %u frames later", port, wake.onu, wake.accepted_frame,
                  static_cast<unsigned long long>(wake.accepted_cycle), kAimNames[wake.aim], wake.window_frame,
                  frame, distance);
    }
    if (late == 0) {
      ++fig.served[wake.aim];
      ++woken_granted;
    }
  }

  Env& env_;
  const SpillPhases& phases_;
  std::array<std::vector<int>, kSpillPorts> sleepers_;
  bool aiming_ = false;
  std::vector<AimedWake> wakes_;
  std::multimap<uint64_t, size_t> offers_;
  std::array<std::map<int, size_t>, kSpillPorts> busy_;
  std::array<std::map<uint16_t, uint64_t>, kSpillPorts> snapshots_;
  std::array<std::vector<std::pair<uint64_t, uint16_t>>, kSpillPorts> starts_;
  std::array<std::map<uint16_t, int64_t>, kSpillPorts> spill_words_;
  std::array<std::map<uint16_t, int>, kSpillPorts> spill_frames_;
  std::vector<std::array<CaseFigures, kSpillPorts>> figures_;
};

// Send granted sleepers back to sleep
void resleep(Env& env, const SpillWakes& wakes, int port, const std::vector<int>& sleepers) {
  fast_axil(env);
  for (int onu : sleepers) {
    const gd::PwrOnu& pwr = env.model().power(port, onu);
    if (pwr.sleeping() || pwr.woken || pwr.cmd >= 0 || wakes.busy(port, onu)) continue;
    power_command(env, port, onu, 2);
  }
  normal_axil(env);
}

// Provision one calendar ONU whose fixed-interval entry is due in frames of even number
void provision_calendar(Env& env, int port, const PortPlan& plan) {
  std::vector<int> onus;
  std::vector<int> allocs;
  free_plan_indices(plan, onus, allocs);
  OnuSpec onu;
  onu.onu = onus.front();
  onu.calendar = true;
  onu.report_alloc = static_cast<uint16_t>(allocs.front());
  AllocSpec alloc;
  alloc.index = allocs.front();
  alloc.onu = onu.onu;
  alloc.alloc_id = kAllocIdBase;
  alloc.maximum = 1;
  alloc.timing = 1;
  gd::CalEntry entry;
  entry.valid = true;
  entry.alloc = static_cast<uint16_t>(alloc.index);
  entry.interval = 1;
  entry.phase = 0;
  entry.fixed_size = kCalendarWords;
  fast_axil(env);
  env.provision_onu(port, onu);
  env.provision_alloc(port, alloc);
  if (env.calendar_write(port, 0, entry) != kRespOkay) rep().error("port %d: calendar entry refused", port);
  normal_axil(env);
  rep().info("port %d: calendar ONU %d with a slot of %u payload words due in even frames", port, onu.onu,
             kCalendarWords);
}

// Keep the ranging queue filled
void queue_ranging(Env& env, int port, const std::vector<int>& awake) {
  if (env.model().range_queue(port) >= 3) return;
  wait_quiet(env, port);
  fast_axil(env);
  for (int i = 0; i < 3; ++i) {
    const int onu = awake[env.rng().below(static_cast<uint32_t>(awake.size()))];
    env.write(port_reg(port, kPortRangeCmd), static_cast<uint32_t>(onu));
  }
  normal_axil(env);
}

void print_case(const SpillPhases& phases, int phase, int port, const CaseFigures& fig) {
  const SpillCase& c = phases[phase].ports[port];
  rep().info("phase %d port %d (%s, N %d, %s windows of %u words): %llu spills (%llu into the next cycle), "
             "%llu spill frames (%llu whose spill ends inside the calendar region), report grants there %llu "
             "planned and %llu extra, %llu frames with the first grants of 2 or more woken ONUs, %llu extra slots refused, %llu woken ONUs without a grant in their "
             "frame, largest wake-to-grant distance %llu frames", phase, port, c.rate == 2 ? "10G" : "2.5G",
             cycle_frames_of(c.cycle_code), c.period ? "discovery" : "ranging", c.length,
             static_cast<unsigned long long>(fig.spills), static_cast<unsigned long long>(fig.into_next_cycle),
             static_cast<unsigned long long>(fig.spill_frames), static_cast<unsigned long long>(fig.inside_calendar),
             static_cast<unsigned long long>(fig.planned_reports),
             static_cast<unsigned long long>(fig.extra_reports), static_cast<unsigned long long>(fig.competing_frames),
             static_cast<unsigned long long>(fig.refused_reports), static_cast<unsigned long long>(fig.missed),
             static_cast<unsigned long long>(fig.largest_distance));
  for (int aim = 0; aim < kAims; ++aim) {
    rep().info("phase %d port %d: wakes %s: %llu offered, %llu on their aim, %llu granted in the frame they "
               "woke in", phase, port, kAimNames[aim], static_cast<unsigned long long>(fig.offered[aim]),
               static_cast<unsigned long long>(fig.on_aim[aim]), static_cast<unsigned long long>(fig.served[aim]));
  }
}

// Fail a case that did not reach a spill, a wake on each aim, competing first grants or a spill into
// the next cycle that it names. Where the window leaves no room, a wake aimed at the spill frame
// must find its report slot refused there.
void check_case(int phase, int port, const CaseFigures& fig, bool room, const SpillCase& c) {
  const char* what = nullptr;
  if (fig.spills == 0) {
    what = "no window ran into the next frame";
  } else if (fig.on_aim[kAfterWindow] == 0 || fig.on_aim[kBeforeSpill] == 0 || fig.on_aim[kAfterSpill] == 0) {
    what = "a wake aim was never met";
  } else if (!room && fig.missed == 0) {
    what = "no wake aimed at a full spill frame met a refused report slot there";
  } else if (room && (fig.served[kAfterWindow] == 0 || fig.served[kBeforeSpill] == 0)) {
    what = "no wake aimed at a spill frame was granted there";
  } else if (room && fig.served[kAfterSpill] == 0) {
    what = "no wake just after the snapshot of a spill frame was granted in the frame after it";
  } else if (room && fig.competing_frames == 0) {
    what = "no spill frame carried the first grants of two woken ONUs";
  } else if (c.next_cycle && fig.into_next_cycle == 0) {
    what = "no window ran into the next cycle";
  } else if (c.short_spill && fig.inside_calendar == 0) {
    what = "no window ended inside the calendar region of the next frame";
  }
  if (what) rep().error("phase %d port %d: %s", phase, port, what);
}

// Phases on ports 0 and 1
void spill_wakes(Env& env, const SpillPhases& phases, const TestArgs& args, bool room) {
  const uint64_t phase_count = phases.size();
  uint64_t all_frames = 0;
  for (const SpillPhase& phase : phases) all_frames += scaled(phase.frames, args) + 10;
  env.set_watchdog((all_frames + 20) * 2 * kNominalPeriod);
  env.reset();

  // Provision blinkers, awake ONUs and long sleepers
  const int blinker_count = room ? kBlinkers : 0;
  std::array<std::vector<int>, kSpillPorts> sleepers;
  std::array<std::vector<int>, kSpillPorts> blinkers;
  std::array<std::vector<int>, kSpillPorts> awake;
  for (int p = 0; p < kSpillPorts; ++p) {
    const SpillCase& c = phases[0].ports[p];
    PowerShape shape;
    shape.rate = c.rate;
    shape.cycle_code = c.cycle_code;
    shape.snapshot_offset = kSnapshotOffsets[p];
    shape.onus = kSpillOnus;
    shape.load = 1.4;
    PortPlan plan = power_plan(env, shape);
    for (size_t i = 0; i < plan.onus.size(); ++i) {
      OnuSpec& onu = plan.onus[i];
      const bool blinker = static_cast<int>(i) < blinker_count;
      onu.sleep_frames = blinker ? 1 : kLongSleep;
      onu.aware_frames = 1;
      if (blinker) {
        blinkers[p].push_back(onu.onu);
      } else if (static_cast<int>(i) < blinker_count + kAwakeOnus) {
        awake[p].push_back(onu.onu);
      } else {
        sleepers[p].push_back(onu.onu);
      }
    }
    if (room && p == kCalendarPort) provision_calendar(env, p, plan);
    env.write(port_reg(p, kPortDiscovery), discovery_word(c));
    apply_plan(env, p, plan);
    rep().info("port %d: %zu ONUs (%zu blinking, %zu awake, %zu asleep), %zu allocs, snapshot offset %u", p,
               plan.onus.size(), blinkers[p].size(), awake[p].size(), sleepers[p].size(), plan.allocs.size(),
               kSnapshotOffsets[p]);
  }
  env.start_sync(0, 100, kNominalPeriod);
  env.start_sync(1, 100 + 17011, kNominalPeriod);
  run_frames(env, 3, "lock");
  for (int p = 0; p < kSpillPorts; ++p) settle_commit(env, p);
  fast_axil(env);
  for (int p = 0; p < kSpillPorts; ++p) {
    for (int onu : blinkers[p]) power_command(env, p, onu, 2);
    for (int onu : sleepers[p]) power_command(env, p, onu, 2);
  }
  normal_axil(env);
  run_frames(env, 1, "sleep commands");

  // Commit and run each phase
  SpillWakes wakes(env, phases, sleepers);
  wakes.aim(true);
  for (size_t phase = 0; phase < phase_count; ++phase) {
    if (phase > 0) {
      for (int p = 0; p < kSpillPorts; ++p) {
        const SpillCase& c = phases[phase].ports[p];
        if (c.period == 0) queue_ranging(env, p, awake[p]);
        env.write(port_reg(p, kPortDiscovery), discovery_word(c));
        env.write(port_reg(p, kPortCtrl), ctrl_word(c));
        env.commit(p);
      }
      for (int p = 0; p < kSpillPorts; ++p) settle_commit(env, p);
    }
    const uint64_t frames = scaled(phases[phase].frames, args);
    for (uint64_t f = 1; f <= frames; ++f) {
      env.run(kNominalPeriod);
      rep().info("phase %zu: frame %llu of %llu, %zu wakes aimed, %zu granted, %llu and %llu windows into the next "
                 "frame", phase, static_cast<unsigned long long>(f), static_cast<unsigned long long>(frames),
                 wakes.offered(), wakes.granted(),
                 static_cast<unsigned long long>(env.framer(0).stats().spilled_windows),
                 static_cast<unsigned long long>(env.framer(1).stats().spilled_windows));
      for (int p = 0; p < kSpillPorts; ++p) {
        resleep(env, wakes, p, sleepers[p]);
        if (phases[phase].ports[p].period == 0) queue_ranging(env, p, awake[p]);
      }
    }
  }
  wakes.aim(false);
  run_frames(env, 3, "last grants");
  wakes.check_granted();

  // Print and check each case
  for (size_t phase = 0; phase < phase_count; ++phase) {
    for (int p = 0; p < kSpillPorts; ++p) {
      print_case(phases, static_cast<int>(phase), p, wakes.figures(static_cast<int>(phase), p));
      check_case(static_cast<int>(phase), p, wakes.figures(static_cast<int>(phase), p), room,
                 phases[phase].ports[p]);
    }
  }
  for (int p = 0; p < kSpillPorts; ++p) {
    const FramerStats& s = env.framer(p).stats();
    rep().info("port %d: %llu windows seen, %llu into the next frame, %llu grants inside a window, %llu report "
               "grants, CNT_WIN_OPEN %u, CNT_WIN_SKIP %u", p, static_cast<unsigned long long>(s.windows),
               static_cast<unsigned long long>(s.spilled_windows),
               static_cast<unsigned long long>(s.window_violations),
               static_cast<unsigned long long>(s.report_grants),
               env.read_checked(port_reg(p, kPortCntWinOpen)), env.read_checked(port_reg(p, kPortCntWinSkip)));
  }
  final_checks(env, {0, 1});
}

}  // namespace

// Windows that run into the next frame at N = 1, 2 and 4, with sleeping ONUs woken so that their
// first grant falls in the frame that the window runs into
TB_TEST(test_spill_wakes, "spill_wakes", 831) { spill_wakes(env, kRoomPhases, args, true); }

// Windows at 2.5G that fill the frame they run into, so that a wake aimed at it finds no report slot
TB_TEST(test_spill_wakes_full, "spill_wakes_full", 832) { spill_wakes(env, kFullPhases, args, false); }

}  // namespace tb
