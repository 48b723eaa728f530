// Port provisioning plans for the traffic tests

#include "tb_plan.h"

#include <algorithm>
#include <numeric>

#include "tb_report.h"

namespace tb {

namespace {

std::vector<int> sample(Rng& rng, int population, int count) {
  std::vector<int> all(population);
  std::iota(all.begin(), all.end(), 0);
  for (int i = 0; i < count; ++i) std::swap(all[i], all[i + rng.below(population - i)]);
  all.resize(count);
  return all;
}

}  // namespace

uint32_t frame_words_of(uint8_t rate) {
  return rate == 2 ? kFrameWords10G : rate == 1 ? kFrameWords2G5 : 0;
}

int cycle_frames_of(uint8_t code) { return code == 2 ? 4 : code == 1 ? 2 : 1; }

PortPlan make_plan(Rng& rng, const PlanShape& shape) {
  PortPlan plan;
  PortSetup& setup = plan.setup;
  setup.rate = shape.rate;
  setup.cycle_code = shape.cycle_code;
  setup.snapshot_offset = shape.snapshot_offset;
  setup.poll_log2 = shape.poll_log2;
  setup.poll_words = static_cast<uint8_t>(rng.range(2, 8));
  setup.stale = static_cast<uint8_t>(rng.range(4, 8));
  uint32_t spare = 0;
  for (int i = 0; i < 3; ++i) {
    setup.profile[i].guard = static_cast<uint8_t>(rng.range(4, 16));
    setup.profile[i].preamble = static_cast<uint8_t>(rng.range(8, 24));
    setup.profile[i].fec = shape.fec || (shape.mixed_fec && i == 2);
    spare = std::max<uint32_t>(spare, setup.profile[i].guard + setup.profile[i].preamble +
                                          16u * setup.profile[i].fec);
  }

  // ONUs with their equalization delays
  const uint32_t frame_words = frame_words_of(shape.rate);
  const int frames = cycle_frames_of(shape.cycle_code);
  const std::vector<int> onu_ids = sample(rng, kOnus, shape.onus);
  const int alloc_count = shape.onus * shape.allocs_per_onu;
  const std::vector<int> alloc_ids = sample(rng, kAllocs, alloc_count);
  const std::vector<int> names = sample(rng, 1 << 14, alloc_count);
  uint64_t overhead = 0;
  for (int i = 0; i < shape.onus; ++i) {
    OnuSpec onu;
    onu.onu = onu_ids[i];
    onu.profile = static_cast<uint8_t>(rng.below(3));
    onu.report_alloc = static_cast<uint16_t>(alloc_ids[i * shape.allocs_per_onu]);
    onu.eqd = kNominalPeriod + rng.below(kNominalPeriod);
    overhead += setup.profile[onu.profile].guard + setup.profile[onu.profile].preamble;
    plan.onus.push_back(onu);
  }

  // Allocs with guaranteed parts inside the cycle capacity
  const int64_t capacity = static_cast<int64_t>(frames) * frame_words - static_cast<int64_t>(overhead) -
                           static_cast<int64_t>(frames - 1) * spare;
  const double budget = shape.guaranteed_light ? 0.4 : 0.8;
  const double share = std::max<double>(0, budget * static_cast<double>(capacity) / alloc_count / 1.2);
  const double rate_share = shape.load * frame_words / alloc_count;
  for (int i = 0; i < alloc_count; ++i) {
    AllocSpec a;
    a.index = alloc_ids[i];
    a.onu = plan.onus[i / shape.allocs_per_onu].onu;
    a.alloc_id = static_cast<uint16_t>(names[i]);
    const uint32_t pick = rng.below(5);
    a.elig = pick == 0 ? 0 : pick <= 2 ? 1 : 2;
    a.weight = a.elig ? static_cast<uint8_t>(rng.range(1, 255)) : 0;
    a.est_mode = rng.chance(0.3) ? 1 : 0;
    a.fixed = rng.chance(0.3) ? static_cast<uint32_t>(rng.uniform() * share * 0.3) : 0;
    a.assured = rng.chance(0.6) ? static_cast<uint32_t>(rng.uniform() * share * 0.7) : 0;
    const uint32_t room = a.elig ? static_cast<uint32_t>(rng.uniform() * 3.0 * rate_share * frames) : 0;
    a.maximum = std::min<uint32_t>(a.fixed + a.assured + room + 1 + rng.below(64), (1u << 18) - 1);
    a.rate = rng.chance(shape.idle_share) ? 0 : rate_share * (0.2 + 1.6 * rng.uniform());
    plan.allocs.push_back(a);
  }
  return plan;
}

void fast_axil(Env& env) {
  AxilTiming timing;
  timing.max_addr_delay = 0;
  timing.max_data_delay = 0;
  timing.bready_prob = 1.0;
  timing.rready_prob = 1.0;
  env.axil().set_timing(timing);
}

void normal_axil(Env& env) { env.axil().set_timing(AxilTiming()); }

void apply_plan(Env& env, int port, const PortPlan& plan) {
  fast_axil(env);
  env.setup_port(port, plan.setup);
  env.write(port_reg(port, kPortSync), kNominalPeriod | (plan.sync_tolerance << 24));
  for (const OnuSpec& onu : plan.onus) env.provision_onu(port, onu);
  for (const AllocSpec& alloc : plan.allocs) env.provision_alloc(port, alloc);
  env.commit(port);
  normal_axil(env);
}

// Print the maps and grants of every port every 10 frames and after the last one
static void frame_progress(Env& env, const char* what, uint64_t f, uint64_t frames) {
  if (f % 10 != 0 && f != frames) return;
  std::string line;
  for (int p = 0; p < kPorts; ++p) {
    const FramerStats& s = env.framer(p).stats();
    line += strf(" p%d %llu maps %llu grants", p, static_cast<unsigned long long>(s.maps),
                 static_cast<unsigned long long>(s.grants));
  }
  rep().info("%s: frame %llu of %llu,%s, min margin %lld", what, static_cast<unsigned long long>(f),
             static_cast<unsigned long long>(frames), line.c_str(),
             env.min_margin() == ~0ULL ? -1LL : static_cast<long long>(env.min_margin()));
}

void run_frames(Env& env, uint64_t frames, const char* what) {
  for (uint64_t f = 1; f <= frames; ++f) {
    env.run(kNominalPeriod);
    frame_progress(env, what, f, frames);
  }
}

void final_checks(Env& env, const std::vector<int>& ports) {
  env.check_irq();
  for (int p : ports) {
    env.check_counters(p);
    env.check_status(p);
    const uint32_t margin = env.read(port_reg(p, kPortMinMargin)) & 0x1FFFF;
    const uint64_t slack = env.framer(p).window_slack();
    const uint64_t expected = slack == ~0ULL ? 0x1FFFF : std::min<uint64_t>(slack, 0x1FFFF);
    rep().info("port %d: MIN_MARGIN %u, harness slack %llu, release margin %lld", p, margin,
               static_cast<unsigned long long>(expected),
               env.framer(p).stats().min_margin == ~0ULL
                   ? -1LL
                   : static_cast<long long>(env.framer(p).stats().min_margin));
    if (margin != expected) {
      rep().error("port %d: MIN_MARGIN %u, the harness measured %llu cycles from the last beat to "
                  "the deadline", p, margin, static_cast<unsigned long long>(expected));
    }
  }
}

// Measure enable activity and table reads over frames, per active alloc of every port
void measure_activity(Env& env, uint64_t frames, double active_allocs) {
  measure_activity(env, frames, [&] { return active_allocs; });
}

void measure_activity(Env& env, uint64_t frames, const std::function<double()>& frame_allocs) {
  std::string reason;
  const bool probes = env.probes().resolve(env.context(), reason);
  if (!probes) rep().error("activity probes cannot be read: %s", reason.c_str());
  env.probes().clear();
  env.enable_probes(probes);
  const uint64_t begin = env.cycle();
  double alloc_frames = 0.0;
  for (uint64_t f = 1; f <= frames; ++f) {
    env.run(kNominalPeriod);
    alloc_frames += frame_allocs();
    frame_progress(env, "measure", f, frames);
  }
  env.enable_probes(false);
  const double cycles = static_cast<double>(env.cycle() - begin);
  const double active_allocs = alloc_frames / static_cast<double>(frames);
  const double per_port = active_allocs / kPorts;
  rep().info("active allocs: %.2f per frame over the ports", active_allocs);
  for (const ProbeValue& value : env.probes().values()) {
    if (value.kind == ProbeKind::kActiveCycles) {
      const double share = 100.0 * static_cast<double>(value.total) / cycles;
      const double per_alloc = static_cast<double>(value.total) / (per_port * static_cast<double>(frames));
      rep().info("probe %s: active in %.2f%% of cycles, %.1f enabled cycles per active alloc per frame",
                 value.label.c_str(), share, per_alloc);
      if (share > 10.0) rep().error("%s active in %.2f%% of cycles, above 10%%", value.label.c_str(), share);
    }
  }
  if (probes && env.probes().has("est_read")) {
    const double per_alloc =
        static_cast<double>(env.probes().total("est_read")) / (active_allocs * static_cast<double>(frames));
    rep().info("table reads: %.2f per active alloc per frame", per_alloc);
    if (per_alloc > 4.0) rep().error("table reads %.2f per active alloc per frame, above 4", per_alloc);
  }
  if (probes && env.probes().has("park_push")) {
    const double link_reads = static_cast<double>(env.probes().total("list_read"));
    rep().info("parked entries: %llu parked, %llu returned by a wake, %.0f list reads (%.3f per active alloc "
               "per frame)",
               static_cast<unsigned long long>(env.probes().total("park_push")),
               static_cast<unsigned long long>(env.probes().total("park_return")), link_reads,
               link_reads / (active_allocs * static_cast<double>(frames)));
  }
}

}  // namespace tb
