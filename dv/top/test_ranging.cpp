// Ranging requests that a commit refuses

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

// Cycles after a boundary by which its window placement has updated the window counters
constexpr uint64_t kPlacementCycles = 10000;

// Calendar ONU that holds no used entry until a commit gives it one
struct Target {
  int onu = 0;
  int alloc = 0;
  int entry = 0;
  gd::CalEntry cal;
};

// One refusal at the head of the queue, with the ONU's calendar grants of that cycle
struct HeadRefusal {
  int onu = 0;
  uint16_t first = 0;
  uint64_t cycle_id = 0;
};

class CommitRanging {
 public:
  CommitRanging(Env& env, uint8_t cycle_code) : env_(env), frames_(cycle_frames_of(cycle_code)), agent_(env) {
    PlanShape shape;
    shape.onus = 8;
    shape.allocs_per_onu = 2;
    shape.cycle_code = cycle_code;
    shape.snapshot_offset = 20000;
    shape.load = 1.2;
    plan_ = make_plan(env.rng(), shape);
    CalShape cal_shape;
    cal_shape.onus = 2;
    cal_shape.entries_per_onu = 3;
    cal_ = make_cal_plan(env.rng(), 0, plan_, cal_shape);
  }

  // Provision the plans, the target ONUs and windows of 1,500 words, then lock port 0
  void start(int targets) {
    apply_cal_plan(env_, agent_, 0, cal_);
    std::set<int> onus_taken;
    std::set<int> allocs_taken;
    for (const OnuSpec& onu : plan_.onus) onus_taken.insert(onu.onu);
    for (const OnuSpec& onu : cal_.onus) onus_taken.insert(onu.onu);
    for (const AllocSpec& alloc : plan_.allocs) allocs_taken.insert(alloc.index);
    for (const AllocSpec& alloc : cal_.allocs) allocs_taken.insert(alloc.index);
    const std::vector<int> onus = free_indices(kOnus, onus_taken);
    const std::vector<int> allocs = free_indices(kAllocs, allocs_taken);
    fast_axil(env_);
    for (int t = 0; t < targets; ++t) {
      Target target;
      target.onu = onus[onus.size() - 1 - t];
      target.alloc = allocs[allocs.size() - 1 - t];
      target.entry = kCalEntries - 1 - t;
      OnuSpec onu;
      onu.onu = target.onu;
      onu.calendar = true;
      onu.report_alloc = static_cast<uint16_t>(target.alloc);
      env_.provision_onu(0, onu);
      AllocSpec alloc;
      alloc.index = target.alloc;
      alloc.onu = target.onu;
      alloc.alloc_id = static_cast<uint16_t>(kAllocIdBase + 200 + t);
      alloc.maximum = 1;
      alloc.timing = 2;
      env_.provision_alloc(0, alloc);
      target.cal.valid = true;
      target.cal.alloc = static_cast<uint16_t>(target.alloc);
      target.cal.default_size = static_cast<uint16_t>(env_.rng().range(8, 40));
      target.cal.max_size = 100;
      agent_.add_low_latency({0, target.alloc, alloc.alloc_id, target.cal.default_size, target.cal.max_size});
      targets_.push_back(target);
    }
    env_.write(port_reg(0, kPortDiscovery), 1500u << 16);
    normal_axil(env_);
    env_.onus(0).set_ranging_errors(false);
    apply_plan(env_, 0, plan_);
    rep().info("port 0: %zu dynamic ONUs, %zu calendar ONUs, %d calendar ONUs without an entry, N %d", plan_.onus.size(),
               cal_.onus.size(), targets, frames_);
    env_.start_sync(0, 100, kNominalPeriod);
    run_frames(env_, 3, "lock");
    settle_commit(env_, 0);
    follow();
  }

  // Follow every boundary and the calendar grants of the design's maps
  void follow() {
    env_.set_snap_hook([this](int port, const FrameEvent& event, const gd::SnapInfo& info) {
      if (port != 0) return;
      frame_index_ = info.frame_index;
      if (!info.boundary) return;
      first_ = event.map_frame;
      ranged_[env_.cycle_id(0) + 1] = env_.model().ranged_onu(0);
    });
    env_.set_map_hook([this](int port, const std::vector<uint64_t>& beats) {
      if (port != 0 || beats.empty() || bits(beats[0], 63, 60) != kDescHeader) return;
      const uint16_t frame = static_cast<uint16_t>(bits(beats[0], 55, 40));
      for (size_t i = 1; i < beats.size(); ++i) {
        if (bits(beats[i], 63, 60) != kDescGrant) continue;
        const GrantDesc g = decode_grant(beats[i]);
        if (g.kind == 1) calendar_frames_[static_cast<int>(g.onu)].insert(frame);
      }
    });
  }

  void stop() {
    env_.set_snap_hook(nullptr);
    env_.set_map_hook(nullptr);
  }

  // Wait for the last frame of a cycle, away from its snapshot
  void last_frame() {
    env_.wait_until([&] { return frame_index_ == frames_ - 1; }, 2 * frames_ * kNominalPeriod,
                    "the last frame of a cycle");
    wait_quiet(env_, 0);
  }

  // Wait for boundaries, then for the window placement of the last one to have been counted
  void wait_boundaries(uint64_t count) {
    const uint64_t id = env_.cycle_id(0) + count;
    env_.wait_until([&] { return env_.cycle_id(0) >= id; }, (count + 1) * frames_ * kNominalPeriod, "a boundary");
    env_.run(kPlacementCycles);
  }

  uint8_t range(int onu) { return env_.write(port_reg(0, kPortRangeCmd), static_cast<uint32_t>(onu)); }

  // Write a target's calendar entry and request a commit
  void give_entry(const Target& target) {
    fast_axil(env_);
    env_.calendar_write(0, target.entry, target.cal);
    env_.commit(0);
    normal_axil(env_);
  }

  uint32_t refused() { return env_.read_checked(port_reg(0, kPortCntRangeRefused)); }
  uint32_t skipped() { return env_.read_checked(port_reg(0, kPortCntWinSkip)); }

  // Check the ONU ranged at a boundary and the calendar bursts of a refused ONU in that cycle
  void expect_ranged(uint64_t id, int onu, const char* what) {
    const auto it = ranged_.find(id);
    const int seen = it == ranged_.end() ? -2 : it->second;
    rep().info("%s: boundary %llu ranged ONU %d", what, static_cast<unsigned long long>(id), seen);
    if (seen != onu) rep().error("%s: boundary %llu ranged ONU %d, expected %d", what, static_cast<unsigned long long>(id),
                                 seen, onu);
  }

  void expect_bursts(int onu, uint16_t first, const char* what) {
    int seen = 0;
    for (int k = 0; k < frames_; ++k) seen += calendar_frames_[onu].count(static_cast<uint16_t>(first + k)) ? 1 : 0;
    rep().info("%s: calendar ONU %d has calendar bursts in %d of the %d frames of the cycle of frame %u", what, onu,
               seen, frames_, first);
    if (seen != frames_) rep().error("%s: calendar ONU %d lost calendar grants in its refusal cycle", what, onu);
  }

  Env& env_;
  int frames_;
  CalAgent agent_;
  PortPlan plan_;
  CalPlan cal_;
  std::vector<Target> targets_;
  int frame_index_ = 0;
  uint16_t first_ = 0;
  std::map<uint64_t, int> ranged_;
  std::map<int, std::set<uint16_t>> calendar_frames_;
};

// Ranging requests queued before a commit gives their ONUs calendar entries, refused at the head
void ranged_commit(Env& env, uint8_t cycle_code) {
  const int frames = cycle_frames_of(cycle_code);
  env.set_watchdog((12 * frames + 40) * 2 * kNominalPeriod);
  env.reset();
  CommitRanging test(env, cycle_code);
  test.start(2);
  const Target& alone = test.targets_[0];
  const Target& behind = test.targets_[1];
  const int first_dynamic = test.plan_.onus[0].onu;
  const int second_dynamic = test.plan_.onus[1].onu;
  uint32_t refusals = test.refused();
  const uint32_t skips = test.skipped();

  // Queue a request and commit its ONU's entry before the same boundary
  test.last_frame();
  if (test.range(alone.onu) != kRespOkay) rep().error("request for ONU %d without an entry refused", alone.onu);
  test.give_entry(alone);
  const uint64_t id = env.cycle_id(0);
  test.wait_boundaries(1);
  const uint16_t alone_first = test.first_;
  if (env.read(port_reg(0, kPortCommit)) & 1) rep().error("the commit of ONU %d's entry was not applied", alone.onu);
  const uint32_t after_alone = test.refused();
  rep().info("ONU %d: request queued, then its entry committed at the same boundary, CNT_RANGE_REFUSED %u to %u",
             alone.onu, refusals, after_alone);
  if (after_alone != refusals + 1) rep().error("the request of ONU %d was not refused at the head", alone.onu);
  refusals = after_alone;

  // Queue a dynamic ONU, the next target and another dynamic ONU, and commit the target's entry
  test.last_frame();
  const uint8_t ahead = test.range(first_dynamic);
  const uint8_t target = test.range(behind.onu);
  const uint8_t after = test.range(second_dynamic);
  if (ahead != kRespOkay || target != kRespOkay || after != kRespOkay) {
    rep().error("requests for ONUs %d, %d and %d answered %u, %u and %u", first_dynamic, behind.onu, second_dynamic,
                ahead, target, after);
  }
  test.give_entry(behind);
  const uint64_t queued_id = env.cycle_id(0);
  test.wait_boundaries(1);
  test.wait_boundaries(1);
  const uint16_t behind_first = test.first_;
  test.wait_boundaries(1);
  run_frames(env, 2, "the last maps");
  env.drain_eqd(0);

  // Each refused ONU kept its calendar grants, and the next request waited for the next boundary
  test.expect_ranged(id + 1, -1, "alone");
  test.expect_ranged(queued_id + 1, first_dynamic, "queued ahead");
  test.expect_ranged(queued_id + 2, -1, "behind");
  test.expect_ranged(queued_id + 3, second_dynamic, "after");
  test.expect_bursts(alone.onu, alone_first, "alone");
  test.expect_bursts(behind.onu, behind_first, "behind");
  const uint32_t total = test.refused();
  const uint32_t skips_after = test.skipped();
  const uint32_t status = env.read(port_reg(0, kPortStatus));
  rep().info("CNT_RANGE_REFUSED %u, CNT_WIN_SKIP %u to %u, STATUS 0x%05x", total, skips, skips_after, status);
  if (total != refusals + 1 || skips_after != skips || (status & (1u << kStRangeRefused)) == 0) {
    rep().error("refusals at the head counted %u, skips %u to %u, STATUS [11] %u", total, skips, skips_after,
                (status >> kStRangeRefused) & 1);
  }
  test.stop();
  final_checks(env, {0});
}

}  // namespace

// A ranging request whose ONU a commit gives calendar entries before its window is placed
TB_TEST(test_ranged_onu_commit_n1, "ranged_onu_commit_n1", 861) { ranged_commit(env, 0); }

TB_TEST(test_ranged_onu_commit_n4, "ranged_onu_commit_n4", 862) { ranged_commit(env, 2); }

}  // namespace tb
