// Power state agents: commands, wakes and the wake-to-grant tracker

#include "tb_power.h"

#include <algorithm>

#include "tb_report.h"

namespace tb {

namespace {

constexpr uint64_t kQuietCycles = 3000;
constexpr size_t kFrameStarts = 64;

}  // namespace

void power_command(Env& env, int port, int onu, int state) {
  env.write(port_reg(port, kPortPwrCmd), static_cast<uint32_t>(onu & 0xFF) | (static_cast<uint32_t>(state & 3) << 8));
}

uint32_t read_power_state(Env& env, int port, int onu) {
  env.write(port_reg(port, kPortPwrState), static_cast<uint32_t>(onu & 0xFF));
  return env.read_checked(port_reg(port, kPortPwrState));
}

void wait_quiet(Env& env, int port) {
  FrameTimer& timer = env.timer(port);
  const uint32_t offset = timer.snapshot_offset();
  env.wait_until(
      [&] {
        const uint32_t count = timer.count();
        const uint32_t after = count >= offset ? count - offset : count + kNominalPeriod - offset;
        return after >= kQuietCycles && after + kQuietCycles <= kNominalPeriod - kQuietCycles;
      },
      3 * kNominalPeriod, "a cycle away from the snapshot");
}

PortPlan power_plan(Env& env, const PowerShape& shape) {
  PlanShape plan_shape;
  plan_shape.onus = shape.onus;
  plan_shape.allocs_per_onu = shape.allocs_per_onu;
  plan_shape.rate = shape.rate;
  plan_shape.cycle_code = shape.cycle_code;
  plan_shape.snapshot_offset = shape.snapshot_offset;
  plan_shape.load = shape.load;
  plan_shape.fec = shape.fec;
  PortPlan plan = make_plan(env.rng(), plan_shape);

  // Give each ONU its own phase lengths, 0 included, which counts as 1
  for (OnuSpec& onu : plan.onus) {
    onu.doze_frames = static_cast<uint16_t>(env.rng().range(shape.sleep_min, shape.sleep_max));
    onu.sleep_frames = static_cast<uint16_t>(env.rng().range(shape.sleep_min, shape.sleep_max));
    onu.aware_frames = static_cast<uint16_t>(env.rng().range(0, shape.aware_max));
    if (env.rng().chance(0.1)) onu.sleep_frames = 0;
  }
  return plan;
}

WakeTracker::WakeTracker(Env& env) : env_(env) {
  env_.set_wake_hook([this](uint64_t beat, uint64_t cycle) { on_wake(beat, cycle); });
  env_.set_map_hook([this](int port, const std::vector<uint64_t>& beats) { on_map(port, beats); });
  env_.set_frame_hook([this](const FrameEvent& event) { on_frame(event); });
  env_.set_step_hook([this](uint64_t cycle) {
    while (!offers_.empty() && offers_.begin()->first <= cycle) {
      env_.wake().push(offers_.begin()->second);
      offers_.erase(offers_.begin());
    }
  });
}

WakeTracker::~WakeTracker() {
  env_.set_wake_hook(nullptr);
  env_.set_map_hook(nullptr);
  env_.set_frame_hook(nullptr);
  env_.set_step_hook(nullptr);
}

void WakeTracker::offer(int port, int onu, uint64_t cycle) { offers_.emplace(cycle, wake_beat(port, onu)); }

bool WakeTracker::outstanding(int port, int onu) const { return pending_[port].count(onu) != 0; }

size_t WakeTracker::outstanding_count() const {
  size_t count = offers_.size();
  for (const auto& port : pending_) count += port.size();
  return count;
}

void WakeTracker::on_frame(const FrameEvent& event) {
  if (event.frame_start) {
    starts_[event.port].emplace_back(event.cycle, event.frame);
    if (starts_[event.port].size() > kFrameStarts) starts_[event.port].pop_front();
  }
  if (event.snapshot) last_snapshot_[event.port] = event.cycle;
}

// Number of the frame that contains a cycle
uint16_t WakeTracker::frame_at(int port, uint64_t cycle) const {
  uint16_t frame = env_.timer(port).frame();
  for (const auto& start : starts_[port]) {
    if (start.first <= cycle) frame = start.second;
  }
  return frame;
}

void WakeTracker::on_wake(uint64_t beat, uint64_t cycle) {
  if (bits(beat, 63, 60) != kDescWake) return;
  const int port = static_cast<int>(bits(beat, 59, 58));
  const int onu = static_cast<int>(bits(beat, 55, 48));
  accepted_.push_back({port, onu, cycle});
  if (env_.model().active_cfg(port).rate == 0) return;
  if (!pending_[port].count(onu)) pending_[port][onu] = {cycle, frame_at(port, cycle)};
}

void WakeTracker::on_map(int port, const std::vector<uint64_t>& beats) {
  if (beats.empty() || bits(beats[0], 63, 60) != kDescHeader) return;
  const uint16_t frame = static_cast<uint16_t>(bits(beats[0], 55, 40));
  for (size_t i = 1; i < beats.size(); ++i) {
    if (bits(beats[i], 63, 60) != kDescGrant) continue;

    // Skip discovery grants, which name no ONU
    const GrantDesc grant = decode_grant(beats[i]);
    if (grant.kind == 3 && (grant.tag & kWindowRangingBit) == 0) continue;
    const int onu = static_cast<int>(grant.onu);
    auto it = pending_[port].find(onu);
    if (it == pending_[port].end()) continue;
    const uint16_t distance = static_cast<uint16_t>(frame - it->second.frame);
    if (distance == 0 || distance >= 0x8000) continue;
    ++histogram_[distance];
    ++measured_;
    largest_ = std::max<uint64_t>(largest_, distance);
    if (distance > 2) {
      rep().error("port %d: ONU %d woken by a request accepted in frame %u (cycle %llu) first granted in "
                  "frame %u, %u frames later", port, onu, it->second.frame,
                  static_cast<unsigned long long>(it->second.cycle), frame, distance);
    }
    pending_[port].erase(it);
  }
}

void WakeTracker::check_overdue(uint64_t frames_limit) {
  for (int p = 0; p < kPorts; ++p) {
    const uint16_t now = env_.timer(p).frame();
    for (auto it = pending_[p].begin(); it != pending_[p].end();) {
      const uint16_t age = static_cast<uint16_t>(now - it->second.frame);
      if (age <= frames_limit) {
        ++it;
        continue;
      }
      rep().error("port %d: ONU %d woken by a request accepted in frame %u got no grant in %u frames", p,
                  it->first, it->second.frame, age);
      it = pending_[p].erase(it);
    }
  }
}

void WakeTracker::report(const char* what) const {
  std::string line;
  for (const auto& entry : histogram_) {
    line += strf(" %llu:%llu", static_cast<unsigned long long>(entry.first),
                 static_cast<unsigned long long>(entry.second));
  }
  rep().info("%s: %llu wakes accepted, %llu measured, largest wake-to-grant distance %llu frames "
             "(target at most 2), distances%s, wake stream stalled %llu cycles", what,
             static_cast<unsigned long long>(accepted_.size()), static_cast<unsigned long long>(measured_),
             static_cast<unsigned long long>(largest_), line.empty() ? " none" : line.c_str(),
             static_cast<unsigned long long>(env_.wake().stall_cycles()));
}

}  // namespace tb
