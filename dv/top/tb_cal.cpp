// Distributed unit model and calendar checkers

#include "tb_cal.h"

#include <algorithm>

#include "tb_report.h"

namespace tb {

namespace {

constexpr size_t kSnapshotHistory = 64;
constexpr uint16_t kHorizon = 16;

}  // namespace

CalAgent::CalAgent(Env& env) : env_(env) {
  env_.set_step_hook([this](uint64_t cycle) { on_step(cycle); });
  env_.set_hint_hook([this](uint64_t beat, uint64_t cycle) { on_hint(beat, cycle); });
  env_.set_snap_hook(
      [this](int port, const FrameEvent& event, const gd::SnapInfo& info) { on_snapshot(port, event, info); });
  env_.set_map_hook([this](int port, const std::vector<uint64_t>& beats) { on_map(port, beats); });
}

CalAgent::~CalAgent() {
  env_.set_step_hook(nullptr);
  env_.set_hint_hook(nullptr);
  env_.set_snap_hook(nullptr);
  env_.set_map_hook(nullptr);
}

void CalAgent::clear_low_latency(int port, int index) {
  low_latency_.erase(std::remove_if(low_latency_.begin(), low_latency_.end(),
                                    [&](const LowLatencyAlloc& a) { return a.port == port && a.index == index; }),
                     low_latency_.end());
}

void CalAgent::send(int port, uint16_t alloc_id, uint16_t target, uint16_t size) {
  env_.hint().push(gd::HintFields::encode(static_cast<unsigned>(port), alloc_id, target, size));
  ++figures_.sent;
}

void CalAgent::generate(int port) {
  std::vector<const LowLatencyAlloc*> mine;
  for (const LowLatencyAlloc& a : low_latency_) {
    if (a.port == port) mine.push_back(&a);
  }
  if (mine.empty()) return;
  const LowLatencyAlloc& a = *mine[env_.rng().below(static_cast<uint32_t>(mine.size()))];
  const int ahead = env_.rng().range(traffic_.min_ahead, traffic_.max_ahead);
  uint32_t size = env_.rng().range(1, std::max<int>(1, a.max_size));
  if (env_.rng().chance(traffic_.zero_prob)) size = 0;
  if (env_.rng().chance(traffic_.oversize_prob)) size = a.max_size + 1 + env_.rng().below(64);
  send(port, a.alloc_id, static_cast<uint16_t>(frame_now(port) + ahead), static_cast<uint16_t>(std::min<uint32_t>(size, 0xFFFF)));
}

void CalAgent::on_step(uint64_t cycle) {
  // Judge the hints of earlier cycles, once the snapshots of those cycles are known
  while (!pending_.empty() && pending_.front().cycle < cycle) {
    classify(pending_.front());
    pending_.pop_front();
  }

  // Send hints at the traffic rate of each port
  if (traffic_.per_frame <= 0 || env_.in_reset()) return;
  for (int p = 0; p < kPorts; ++p) {
    if (!env_.timer(p).locked()) continue;
    credit_[p] += traffic_.per_frame / kNominalPeriod;
    while (credit_[p] >= 1.0) {
      credit_[p] -= 1.0;
      generate(p);
    }
  }
}

void CalAgent::on_hint(uint64_t beat, uint64_t cycle) {
  ++figures_.accepted;
  const gd::HintFields hint = gd::HintFields::decode(beat);
  const uint16_t ahead = static_cast<uint16_t>(hint.target_frame - frame_now(hint.port));
  ++figures_.accepted_by_ahead[std::min<size_t>(ahead, figures_.accepted_by_ahead.size() - 1)];
  pending_.push_back({beat, cycle, ahead});
}

uint16_t CalAgent::map_frame_at(int port, uint64_t cycle, uint64_t& count, bool& known) const {
  known = false;
  uint16_t frame = 0;
  for (const Snap& snap : snapshots_[port]) {
    if (snap.cycle > cycle) break;
    frame = snap.frame;
    count = snap.count;
    known = true;
  }
  return frame;
}

// Snapshot count of the newest snapshot that closed a map of this frame number
bool CalAgent::count_of_map(int port, uint16_t frame, uint64_t& count) const {
  for (auto it = snapshots_[port].rbegin(); it != snapshots_[port].rend(); ++it) {
    if (it->frame != frame) continue;
    count = it->count;
    return true;
  }
  return false;
}

void CalAgent::classify(const Pending& pending) {
  const gd::HintFields hint = gd::HintFields::decode(pending.beat);
  if (hint.type != kDescHint || hint.port >= kPorts) return;
  const int port = static_cast<int>(hint.port);
  const LowLatencyAlloc* alloc = nullptr;
  for (const LowLatencyAlloc& a : low_latency_) {
    if (a.port == port && a.alloc_id == hint.alloc_id) {
      alloc = &a;
      break;
    }
  }
  bool known = false;
  uint64_t count = 0;
  const uint16_t m = map_frame_at(port, pending.cycle, count, known);
  if (alloc == nullptr || !known) return;
  const uint16_t d = static_cast<uint16_t>(hint.target_frame - m);
  if (d == 0 || d >= kHorizon || hint.size > alloc->max_size) return;

  const auto key = std::make_pair(hint.alloc_id, count + d);
  if (expect_[port].count(key)) ++figures_.replaced;
  expect_[port][key] = {hint.size, pending.cycle, pending.ahead >= 2 && pending.ahead < 0x8000, true};
}

void CalAgent::on_snapshot(int port, const FrameEvent& event, const gd::SnapInfo& info) {
  snapshots_[port].push_back({event.cycle, event.map_frame, ++snap_count_[port]});
  if (snapshots_[port].size() > kSnapshotHistory) snapshots_[port].pop_front();
  if (!info.commit_applied) return;
  last_commit_[port] = event.cycle;
  for (auto& entry : fixed_[port]) entry.second = -1;

  // A commit may move or remove the alloc of a stored hint, so the hints before it go unchecked
  for (auto& entry : expect_[port]) {
    if (entry.second.cycle < event.cycle && entry.second.checked) {
      entry.second.checked = false;
      ++figures_.stale;
    }
  }
}

void CalAgent::on_map(int port, const std::vector<uint64_t>& beats) {
  if (beats.empty() || bits(beats[0], 63, 60) != kDescHeader) return;
  if (bits(beats.back(), 63, 60) == kDescTrunc) return;
  const uint16_t frame = static_cast<uint16_t>(bits(beats[0], 55, 40));
  uint64_t count = 0;
  if (!count_of_map(port, frame, count)) {
    rep().error("port %d: map of frame %u without a snapshot of that frame", port, frame);
    return;
  }
  ++figures_.maps;
  const gd::Calendar& cal = env_.model().calendar(port);

  // Calendar grants follow the slot order
  std::map<int, std::pair<int, int>> place;
  for (size_t s = 0; s < cal.slots.size(); ++s) {
    for (size_t k = 0; k < cal.slots[s].order.size(); ++k) {
      place[cal.used[cal.slots[s].order[k]].alloc] = {static_cast<int>(s), static_cast<int>(k)};
    }
  }
  std::map<int, GrantDesc> by_alloc;
  std::pair<int, int> previous = {-1, -1};
  for (size_t i = 1; i < beats.size(); ++i) {
    if (bits(beats[i], 63, 60) != kDescGrant) continue;
    const GrantDesc g = decode_grant(beats[i]);
    if (g.kind != 1) continue;
    const int alloc = static_cast<int>(g.tag & 0x3FF);
    by_alloc[alloc] = g;
    const auto it = place.find(alloc);
    if (it == place.end()) {
      rep().error("port %d frame %u: calendar grant for alloc %d, which has no used calendar entry", port,
                  frame, alloc);
      continue;
    }
    if (it->second <= previous) {
      rep().error("port %d frame %u: calendar grant of alloc %d (slot %d, place %d) out of slot order",
                  port, frame, alloc, it->second.first, it->second.second);
    }
    previous = it->second;

    // Start variation of fixed-interval allocs between their due frames
    auto fixed = fixed_[port].find(alloc);
    if (fixed != fixed_[port].end()) {
      if (fixed->second >= 0) {
        const int64_t move = static_cast<int64_t>(g.start) - fixed->second;
        figures_.max_jitter = std::max<uint32_t>(figures_.max_jitter, static_cast<uint32_t>(std::llabs(move)));
        ++figures_.jitter_samples;
      }
      fixed->second = g.start;
    }
  }

  // Every used low-latency entry gets its hinted or default size
  for (const LowLatencyAlloc& a : low_latency_) {
    if (a.port != port) continue;
    const gd::CalUse* use = nullptr;
    for (const gd::CalUse& u : cal.used) {
      if (u.alloc == a.index && u.cls == gd::CalClass::kLowLatency && u.alloc_id == a.alloc_id) {
        use = &u;
        break;
      }
    }
    if (use == nullptr) continue;
    const auto key = std::make_pair(a.alloc_id, count);
    const auto hinted = expect_[port].find(key);
    const bool has_hint = hinted != expect_[port].end();
    if (has_hint && !hinted->second.checked) continue;
    ++figures_.low_latency_checked;
    const uint16_t expected = has_hint ? hinted->second.size : a.default_size;
    const auto grant = by_alloc.find(a.index);
    const uint32_t seen = grant == by_alloc.end() ? 0 : grant->second.size;
    const bool absent_ok = expected == 0 && grant == by_alloc.end();
    const bool match = absent_ok || (grant != by_alloc.end() && seen == expected);
    if (has_hint) {
      ++figures_.hinted_checked;
      if (hinted->second.early) {
        ++figures_.early;
        if (match) ++figures_.early_seen;
      }
    }
    if (!match) {
      rep().error("port %d frame %u: low-latency alloc %d (alloc-ID %u) got %s%u words, the distributed "
                  "unit expects %u (%s)", port, frame, a.index, a.alloc_id,
                  grant == by_alloc.end() ? "no grant, " : "", seen, expected,
                  has_hint ? strf("hint accepted in cycle %llu",
                                  static_cast<unsigned long long>(hinted->second.cycle)).c_str()
                           : "default size");
    }
  }

  // Forget the hints of this frame and older ones
  for (auto it = expect_[port].begin(); it != expect_[port].end();) {
    it = it->first.second <= count ? expect_[port].erase(it) : std::next(it);
  }
}

void CalAgent::report() const {
  const CalFigures& f = figures_;
  std::string ahead;
  for (size_t i = 0; i < f.accepted_by_ahead.size(); ++i) {
    if (f.accepted_by_ahead[i]) ahead += strf(" %zu:%llu", i, static_cast<unsigned long long>(f.accepted_by_ahead[i]));
  }
  rep().info("hints: %llu sent, %llu accepted, by frames ahead%s", static_cast<unsigned long long>(f.sent),
             static_cast<unsigned long long>(f.accepted), ahead.c_str());
  rep().info("hints: %llu of %llu sent 2 or more frames ahead inside the horizon appeared in their frame "
             "(%.4f), %llu replaced by a later hint, %llu left unchecked across a commit",
             static_cast<unsigned long long>(f.early_seen), static_cast<unsigned long long>(f.early),
             f.early ? static_cast<double>(f.early_seen) / static_cast<double>(f.early) : 0.0,
             static_cast<unsigned long long>(f.replaced), static_cast<unsigned long long>(f.stale));
  rep().info("calendar: %llu maps, %llu low-latency grants checked (%llu hinted), largest start variation "
             "of a fixed-interval alloc %u words over %llu due frames (target at most 256)",
             static_cast<unsigned long long>(f.maps), static_cast<unsigned long long>(f.low_latency_checked),
             static_cast<unsigned long long>(f.hinted_checked), f.max_jitter,
             static_cast<unsigned long long>(f.jitter_samples));
}

// Free ONU and alloc indices of a plan, lowest first
std::vector<int> free_indices(int population, const std::set<int>& taken) {
  std::vector<int> free;
  for (int i = 0; i < population; ++i) {
    if (!taken.count(i)) free.push_back(i);
  }
  return free;
}

void free_plan_indices(const PortPlan& dynamic, std::vector<int>& onus, std::vector<int>& allocs) {
  std::set<int> onus_taken;
  std::set<int> allocs_taken;
  for (const OnuSpec& o : dynamic.onus) onus_taken.insert(o.onu);
  for (const AllocSpec& a : dynamic.allocs) allocs_taken.insert(a.index);
  onus = free_indices(kOnus, onus_taken);
  allocs = free_indices(kAllocs, allocs_taken);
}

// Entries per ONU cycle through constant, periodic, low-latency and periodic, so that the periodic
// words ahead of any periodic entry stay below the movement limit even with FEC
CalPlan make_cal_plan(Rng& rng, int port, const PortPlan& dynamic, const CalShape& shape) {
  std::vector<int> onus;
  std::vector<int> allocs;
  free_plan_indices(dynamic, onus, allocs);
  CalPlan plan;
  int next_alloc = 0;
  int entry = shape.first_entry;
  for (int o = 0; o < shape.onus && o < static_cast<int>(onus.size()); ++o) {
    OnuSpec onu;
    onu.onu = onus[o];
    onu.profile = static_cast<uint8_t>(rng.below(3));
    onu.calendar = true;
    onu.report_alloc = static_cast<uint16_t>(allocs[next_alloc]);
    plan.onus.push_back(onu);
    for (int k = 0; k < shape.entries_per_onu && entry < kCalEntries; ++k, ++entry) {
      const int index = allocs[next_alloc++];
      const int role = shape.periodic_only ? 1 : k % 4;
      AllocSpec a;
      a.index = index;
      a.onu = onu.onu;
      a.alloc_id = static_cast<uint16_t>(kAllocIdBase + 256 * port + entry);
      a.maximum = 1;
      a.timing = role == 2 ? 2 : 1;
      plan.allocs.push_back(a);
      gd::CalEntry cal;
      cal.valid = true;
      cal.alloc = static_cast<uint16_t>(index);
      if (role == 2) {
        cal.max_size = static_cast<uint16_t>(rng.range(40, shape.max_low_latency));
        cal.default_size = static_cast<uint16_t>(rng.below(cal.max_size / 2 + 1));
        plan.low_latency.push_back({port, index, a.alloc_id, cal.default_size, cal.max_size});
      } else {
        cal.interval = static_cast<uint8_t>(role == 0 ? 0 : rng.range(1, 4));
        cal.phase = static_cast<uint8_t>(rng.below(1u << cal.interval));
        cal.fixed_size = static_cast<uint16_t>(rng.range(8, 60));
        plan.fixed.push_back(index);
      }
      plan.entries.push_back({entry, cal});
    }
  }
  return plan;
}

CalPlan spill_calendar(Env& env, const PortPlan& dynamic) {
  std::vector<int> onus;
  std::vector<int> allocs;
  free_plan_indices(dynamic, onus, allocs);
  static const uint8_t kIntervals[] = {3, 2, 1, 0};
  static const uint16_t kSizes[] = {20, 24, 28, 0};
  CalPlan plan;
  for (int o = 0; o < 4; ++o) {
    OnuSpec onu;
    onu.onu = onus[o];
    onu.calendar = true;
    onu.report_alloc = static_cast<uint16_t>(allocs[o]);
    plan.onus.push_back(onu);
    AllocSpec a;
    a.index = allocs[o];
    a.onu = onu.onu;
    a.alloc_id = static_cast<uint16_t>(kAllocIdBase + o);
    a.maximum = 1;
    a.timing = o == 3 ? 2 : 1;
    plan.allocs.push_back(a);
    gd::CalEntry cal;
    cal.valid = true;
    cal.alloc = static_cast<uint16_t>(a.index);
    if (o == 3) {
      cal.default_size = 30;
      cal.max_size = 60;
      plan.low_latency.push_back({0, a.index, a.alloc_id, cal.default_size, cal.max_size});
    } else {
      cal.interval = kIntervals[o];
      cal.phase = static_cast<uint8_t>(env.rng().below(1u << cal.interval));
      cal.fixed_size = kSizes[o];
      plan.fixed.push_back(a.index);
    }
    plan.entries.push_back({o, cal});
  }
  return plan;
}

std::vector<uint32_t> spill_anchors(const CalPlan& plan, const gd::Profile& profile, uint32_t& region) {
  std::vector<uint32_t> anchors;
  region = 0;
  for (const auto& entry : plan.entries) {
    anchors.push_back(region);
    const uint32_t largest = entry.second.interval == 0 && entry.second.fixed_size == 0 ? entry.second.max_size
                                                                                          : entry.second.fixed_size;
    region += profile.guard + profile.preamble + wire_words(largest, profile.fec);
  }
  return anchors;
}

// Write the calendar part of a port into the shadow tables, ONUs, then allocs, then entries
void apply_cal_plan(Env& env, CalAgent& agent, int port, const CalPlan& plan) {
  fast_axil(env);
  for (const OnuSpec& onu : plan.onus) env.provision_onu(port, onu);
  for (const AllocSpec& alloc : plan.allocs) env.provision_alloc(port, alloc);
  for (const auto& entry : plan.entries) env.calendar_write(port, entry.first, entry.second);
  normal_axil(env);
  for (const LowLatencyAlloc& a : plan.low_latency) agent.add_low_latency(a);
  for (int index : plan.fixed) agent.add_fixed(port, index);
}

// Wait until the commit of a port has left the pending state, and return its COMMIT value
uint32_t settle_commit(Env& env, int port) {
  uint32_t value = env.read(port_reg(port, kPortCommit));
  const uint64_t end = env.cycle() + 8 * kNominalPeriod;
  while (value & 1) {
    if (env.cycle() >= end) rep().fatal("commit of port %d still pending", port);
    env.run(2000);
    value = env.read(port_reg(port, kPortCommit));
  }
  return value;
}

}  // namespace tb
