// Burst builder tests

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "burst_bench.h"

using namespace gd;

namespace burst_tb {

namespace {

// Credits span the 10 bits of the fill credit
constexpr uint32_t kCreditLimit = 1024;

struct Alloc {
  uint16_t index = 0;
  uint8_t gen = 0;
  uint8_t onu = 0;
};

struct Population {
  std::vector<uint8_t> profile;
  std::vector<Alloc> allocs;
};

// Port settings with three distinct burst profiles
PortCfg make_cfg(uint8_t rate, uint8_t cycle_len) {
  PortCfg cfg;
  cfg.rate = rate;
  cfg.cycle_len = cycle_len;
  cfg.profile[0] = Profile{false, 12, 8};
  cfg.profile[1] = Profile{true, 20, 16};
  cfg.profile[2] = Profile{false, 40, 32};
  return cfg;
}

PortCfg random_cfg(Rng& rng) {
  PortCfg cfg = make_cfg(rng.chance(0.8) ? 2 : 1, uint8_t(rng.below(3)));
  for (auto& prof : cfg.profile) {
    prof.fec = rng.chance(0.5);
    prof.guard = uint8_t(rng.below(65));
    prof.preamble = uint8_t(rng.below(65));
  }
  return cfg;
}

// Distinct ONUs, each with its own allocs at distinct indices
Population make_population(Rng& rng, int onus, int max_allocs) {
  Population pop;
  pop.profile.assign(kOnus, 0);
  for (auto& prof : pop.profile) prof = uint8_t(rng.below(kNumProfiles));
  std::vector<int> onu_list(kOnus);
  std::vector<int> index_list(kAllocs);
  for (int i = 0; i < kOnus; i++) onu_list[i] = i;
  for (int i = 0; i < kAllocs; i++) index_list[i] = i;
  for (int i = kOnus - 1; i > 0; i--) std::swap(onu_list[i], onu_list[rng.below(uint32_t(i + 1))]);
  for (int i = kAllocs - 1; i > 0; i--) std::swap(index_list[i], index_list[rng.below(uint32_t(i + 1))]);
  size_t next = 0;
  for (int o = 0; o < std::min(onus, kOnus); o++) {
    const int count = int(rng.range(1, uint32_t(max_allocs)));
    for (int a = 0; a < count && next < index_list.size(); a++) {
      Alloc alloc;
      alloc.index = uint16_t(index_list[next++]);
      alloc.gen = uint8_t(rng.below(16));
      alloc.onu = uint8_t(onu_list[o]);
      pop.allocs.push_back(alloc);
    }
  }
  return pop;
}

GrantRec make_rec(const Alloc& alloc, uint8_t profile, uint32_t payload, uint16_t credit = 0, bool credit_write = false) {
  GrantRec rec;
  rec.index = alloc.index;
  rec.gen = alloc.gen;
  rec.onu = alloc.onu;
  rec.profile = profile;
  rec.payload = payload;
  rec.credit = credit;
  rec.credit_write = credit_write;
  return rec;
}

uint32_t wire_of(uint32_t payload, bool fec) { return fec ? payload + 8 * ((payload + 53) / 54) : payload; }

// The capacity rule of the allocation job, so that no burst may be shortened
bool fits_capacity(const CyclePlan& plan) {
  const PortCfg& cfg = plan.cfg;
  int64_t room = 0;
  for (int k = 0; k < cfg.frames(); k++) room += int64_t(cfg.frame_words()) - plan.dyn_start[k];
  int64_t spare = 0;
  for (const Profile& prof : cfg.profile) spare = std::max<int64_t>(spare, prof.guard + prof.preamble + (prof.fec ? 16 : 0));
  int64_t need = int64_t(cfg.frames() - 1) * spare;
  std::set<unsigned> onus;
  for (const GrantRec& rec : plan.records) {
    if (rec.payload == 0) continue;
    need += wire_of(rec.payload, cfg.profile[rec.profile].fec);
    if (onus.insert(rec.onu).second) need += cfg.overhead(rec.profile);
  }
  return need <= room;
}

// Records of a random subset of a population
void random_records(Rng& rng, const Population& pop, double share, uint32_t lo, uint32_t hi, CyclePlan& plan) {
  for (const Alloc& alloc : pop.allocs) {
    if (!rng.chance(share)) continue;
    plan.records.push_back(make_rec(alloc, pop.profile[alloc.onu], rng.range(lo, hi)));
  }
}

// Records from the allocation model over random work items
void model_records(Rng& rng, const Population& pop, uint32_t k, double load, CyclePlan& plan) {
  std::vector<GatherItem> items;
  const uint32_t room = plan.cfg.frame_words() * uint32_t(plan.cfg.frames());
  const uint32_t per_alloc = std::max<uint32_t>(8, uint32_t(load * room / std::max<size_t>(1, pop.allocs.size())));
  for (const Alloc& alloc : pop.allocs) {
    if (!rng.chance(0.85)) continue;
    GatherItem item;
    item.index = alloc.index;
    item.gen = alloc.gen;
    item.onu = alloc.onu;
    item.profile = pop.profile[alloc.onu];
    item.fixed = rng.chance(0.3) ? rng.below(per_alloc / 4 + 1) : 0;
    item.assured = rng.chance(0.6) ? rng.below(per_alloc / 2 + 1) : 0;
    item.maximum = item.fixed + item.assured + rng.range(1, 2 * per_alloc);
    item.elig = uint8_t(rng.below(3));
    item.weight = item.elig ? uint8_t(rng.range(1, 255)) : 0;
    item.recip = recip_of(item.weight);
    item.demand = rng.below(3 * per_alloc);
    item.credit = uint16_t(rng.below(kCreditLimit));
    item.poll_pending = rng.chance(0.2);
    if (!item_parts(item.demand, SlaEntry{true, 0, item.onu, item.fixed, item.assured, item.maximum, item.elig,
                                          item.weight, 0, 0},
                    item.poll_pending, plan.cfg.poll_size)
             .is_work()) {
      continue;
    }
    items.push_back(item);
  }
  std::vector<GatherItem> lane0;
  std::vector<GatherItem> lane1;
  worklist_order(items, kAllocs, k, lane0, lane1);
  JobParams params;
  params.cfg = plan.cfg;
  params.dyn_start = plan.dyn_start;
  const AllocResult result = alloc_job(lane0, lane1, params);
  plan.records = result.records;
  plan.lane = result.lane;
  plan.step = result.step;
  plan.summary = result.summary;
  plan.fits = !result.summary.overcommit;
}

// Cycles at 10G from the model's records, with the cycle length code of each job
PlanSource model_source(Rng rng, const Population& pop, uint32_t jobs, double load,
                        const std::function<uint8_t(uint32_t)>& cycle_code) {
  return [rng, pop, jobs, load, cycle_code](uint32_t job, uint32_t k, uint16_t, CyclePlan& plan) mutable {
    if (job >= jobs) return false;
    plan = CyclePlan();
    plan.cfg = make_cfg(2, cycle_code(job));
    model_records(rng, pop, k, load, plan);
    return true;
  };
}

// A source that plays a list of plans
PlanSource play(const std::vector<CyclePlan>& plans) {
  return [plans](uint32_t job, uint32_t, uint16_t, CyclePlan& plan) {
    if (job >= plans.size()) return false;
    plan = plans[job];
    return true;
  };
}

Timing quick_timing(uint64_t seed) {
  Timing timing;
  timing.period = 24000;
  timing.seed = seed;
  return timing;
}

// One ONU with three allocs
int test_single_onu(Bench& bench) {
  const uint8_t onu = uint8_t(std::min(5, kOnus - 1));
  const Alloc allocs[3] = {{6, 1, onu}, {7, 2, onu}, {21, 3, onu}};
  const uint32_t loads[5][3] = {
      {100, 200, 300}, {1, 0, 5000}, {12000, 13000, 12000}, {12953, 12953, 12954}, {3000, 2, 9}};
  std::vector<CyclePlan> plans;
  for (int j = 0; j < 5; j++) {
    CyclePlan plan;
    plan.cfg = make_cfg(2, 0);
    const uint8_t profile = j == 4 ? 1 : 0;
    for (int a = 0; a < 3; a++) {
      plan.records.push_back(make_rec(allocs[a], profile, loads[j][a], uint16_t(j * 200 + a), loads[j][a] == 0));
    }
    plan.fits = fits_capacity(plan);
    plans.push_back(plan);
  }
  return bench.run("single_onu", quick_timing(11), play(plans));
}

// Many ONUs over many jobs, so that both rotations advance and K wraps
int test_rotation(Bench& bench) {
  Rng rng(21);
  const Population pop = make_population(rng, 48, 3);
  std::vector<CyclePlan> plans;
  for (int j = 0; j < 14; j++) {
    CyclePlan plan;
    plan.cfg = make_cfg(2, 0);
    random_records(rng, pop, 0.7, 1, 200, plan);
    plan.fits = fits_capacity(plan);
    plans.push_back(plan);
  }
  Timing timing = quick_timing(22);
  timing.first_count = 0xFFF9;
  return bench.run("rotation", timing, play(plans));
}

// Cycles of two and four frames filled close to their capacity
int test_cycle_lengths(Bench& bench) {
  Rng rng(31);
  const Population pop = make_population(rng, 60, 4);
  std::vector<CyclePlan> plans;
  for (int j = 0; j < 8; j++) {
    CyclePlan plan;
    plan.cfg = make_cfg(j % 2 ? 1 : 2, uint8_t(1 + (j / 2) % 2));
    const uint32_t room = plan.cfg.frame_words() * uint32_t(plan.cfg.frames());
    const uint32_t mean = uint32_t(0.85 * room / double(pop.allocs.size()));
    random_records(rng, pop, 1.0, 1, 2 * mean, plan);
    plan.fits = fits_capacity(plan);
    plans.push_back(plan);
  }
  return bench.run("cycle_lengths", quick_timing(32), play(plans));
}

// One ONU whose allocs exceed a frame, cut at the frame end
int test_frame_end_cut(Bench& bench) {
  const uint8_t onu = uint8_t(kOnus - 1);
  const Alloc allocs[4] = {{2, 0, onu}, {9, 5, onu}, {16, 15, onu}, {3, 7, onu}};
  struct Case {
    uint8_t cycle_len;
    uint8_t profile;
    uint32_t payload[4];
  };
  const Case cases[] = {
      {0, 0, {20000, 15000, 10000, 0}},  {0, 1, {20000, 15000, 10000, 0}}, {2, 0, {30000, 30000, 30000, 30000}},
      {2, 1, {30000, 30000, 30000, 0}},  {2, 0, {140000, 0, 0, 0}},        {1, 1, {70000, 0, 0, 0}},
      {1, 0, {38860, 1, 38840, 0}},      {0, 1, {38000, 500, 0, 0}},       {2, 1, {120000, 14000, 0, 0}},
      {2, 1, {524287, 3, 0, 0}},         {2, 0, {1, 524287, 0, 0}},
  };
  std::vector<CyclePlan> plans;
  for (const Case& c : cases) {
    CyclePlan plan;
    plan.cfg = make_cfg(2, c.cycle_len);
    for (int a = 0; a < 4; a++) {
      if (c.payload[a]) plan.records.push_back(make_rec(allocs[a], c.profile, c.payload[a]));
    }
    plan.fits = fits_capacity(plan);
    plans.push_back(plan);
  }
  return bench.run("frame_end_cut", quick_timing(41), play(plans));
}

// Many FEC ONUs filled to the capacity of the cycle, with cuts at every frame end
int test_fec_cuts(Bench& bench) {
  Rng rng(51);
  Population pop = make_population(rng, 40, 3);
  std::vector<CyclePlan> plans;
  for (int j = 0; j < 6; j++) {
    CyclePlan plan;
    plan.cfg = make_cfg(j % 3 == 2 ? 1 : 2, uint8_t(j % 3));
    plan.cfg.profile[0].fec = j % 2 == 0;
    plan.cfg.profile[2].fec = true;
    const uint32_t room = plan.cfg.frame_words() * uint32_t(plan.cfg.frames());
    const uint32_t mean = uint32_t(0.8 * room / double(pop.allocs.size()));
    random_records(rng, pop, 1.0, mean / 2, mean + mean / 2, plan);
    // Trim the largest records until the cycle fits
    while (!fits_capacity(plan)) {
      auto largest = std::max_element(plan.records.begin(), plan.records.end(),
                                      [](const GrantRec& a, const GrantRec& b) { return a.payload < b.payload; });
      largest->payload -= largest->payload / 8 + 1;
    }
    plan.fits = true;
    plans.push_back(plan);
  }
  return bench.run("fec_cuts", quick_timing(52), play(plans));
}

// Overcommitted cycles, where later ONUs lose their words
int test_overcommit(Bench& bench) {
  Rng rng(61);
  const Population pop = make_population(rng, 80, 3);
  std::vector<CyclePlan> plans;
  for (int j = 0; j < 5; j++) {
    CyclePlan plan;
    plan.cfg = make_cfg(j < 3 ? 2 : 1, uint8_t(j < 3 ? 1 : 0));
    const uint32_t room = plan.cfg.frame_words() * uint32_t(plan.cfg.frames());
    const uint32_t mean = uint32_t(3.0 * room / double(pop.allocs.size()));
    random_records(rng, pop, 0.9, 1, 2 * mean, plan);
    plan.summary.overcommit = true;
    plan.summary.capacity = room / 2;
    plan.summary.guaranteed = room;
    plans.push_back(plan);
  }
  return bench.run("overcommit", quick_timing(62), play(plans));
}

// Records with payload 0, with and without a new credit
int test_zero_payload(Bench& bench) {
  Rng rng(71);
  const Population pop = make_population(rng, 24, 3);
  std::vector<CyclePlan> plans;
  for (int j = 0; j < 6; j++) {
    CyclePlan plan;
    plan.cfg = make_cfg(2, uint8_t(j % 2));
    for (const Alloc& alloc : pop.allocs) {
      const int kind = int(rng.below(4));
      const uint32_t payload = kind < 2 ? 0 : rng.range(1, 900);
      plan.records.push_back(make_rec(alloc, pop.profile[alloc.onu], payload, uint16_t(rng.below(kCreditLimit)), kind % 2 == 0));
    }
    plan.fits = fits_capacity(plan);
    plans.push_back(plan);
  }
  return bench.run("zero_payload", quick_timing(72), play(plans));
}

// Dynamic regions that start late in the frame, up to the frame end
int test_dyn_start(Bench& bench) {
  Rng rng(81);
  const Population pop = make_population(rng, 40, 2);
  const std::array<uint16_t, kMaxCycleFrames> starts[4] = {
      {1000, 20000, 38870, 5}, {38880, 0, 30000, 38000}, {36000, 0, 0, 0}, {7, 9000, 9719, 0}};
  const uint8_t rates[4] = {2, 2, 2, 1};
  const uint8_t lens[4] = {2, 2, 0, 1};
  std::vector<CyclePlan> plans;
  for (int j = 0; j < 8; j++) {
    CyclePlan plan;
    plan.cfg = make_cfg(rates[j % 4], lens[j % 4]);
    plan.dyn_start = starts[j % 4];
    int64_t room = 0;
    for (int k = 0; k < plan.cfg.frames(); k++) room += int64_t(plan.cfg.frame_words()) - plan.dyn_start[k];
    const uint32_t mean = uint32_t(std::max<int64_t>(2, int64_t((j < 4 ? 0.7 : 1.3) * double(room) / double(pop.allocs.size()))));
    random_records(rng, pop, 1.0, 1, 2 * mean, plan);
    plan.fits = fits_capacity(plan);
    plans.push_back(plan);
  }
  return bench.run("dyn_start", quick_timing(82), play(plans));
}

// Frame numbers that wrap and loads of the frame counter inside a cycle
int test_frame_load(Bench& bench) {
  Rng rng(91);
  const Population pop = make_population(rng, 20, 3);
  std::vector<CyclePlan> plans;
  const int load_at[6] = {2, 1, 0, -1, 3, 1};
  const uint16_t load_value[6] = {0x1234, 0xFFFF, 0x00FE, 0, 0x8000, 0x0007};
  const uint8_t lens[6] = {2, 1, 0, 2, 2, 1};
  for (int j = 0; j < 6; j++) {
    CyclePlan plan;
    plan.cfg = make_cfg(2, lens[j]);
    const uint32_t mean = uint32_t(0.9 * plan.cfg.frame_words() * plan.cfg.frames() / double(pop.allocs.size()));
    random_records(rng, pop, 1.0, 1, 2 * mean, plan);
    plan.fits = fits_capacity(plan);
    plan.frame_load_at = load_at[j];
    plan.frame_load_value = load_value[j];
    plans.push_back(plan);
  }
  Timing timing = quick_timing(92);
  timing.first_frame = 0xFFFD;
  return bench.run("frame_load", timing, play(plans));
}

// Jobs without work items, or with nothing to place
int test_empty_jobs(Bench& bench) {
  Rng rng(101);
  const Population pop = make_population(rng, 10, 2);
  std::vector<CyclePlan> plans;
  for (int j = 0; j < 8; j++) {
    CyclePlan plan;
    plan.cfg = make_cfg(2, uint8_t(j % 3));
    if (j % 4 == 1) random_records(rng, pop, 0.8, 1, 3000, plan);
    if (j % 4 == 3) {
      for (const Alloc& alloc : pop.allocs) {
        plan.records.push_back(make_rec(alloc, pop.profile[alloc.onu], 0, uint16_t(rng.below(kCreditLimit)), rng.chance(0.5)));
      }
    }
    plan.fits = fits_capacity(plan);
    plans.push_back(plan);
  }
  return bench.run("empty_jobs", quick_timing(102), play(plans));
}

// Records from the allocation model with random settings per cycle
int test_alloc_random(Bench& bench, uint64_t seed) {
  Rng rng(seed * 1000 + 7);
  const Population pop = make_population(rng, std::min(kOnus, 64), 4);
  auto source = [rng, pop](uint32_t job, uint32_t k, uint16_t, CyclePlan& plan) mutable {
    if (job >= 8) return false;
    plan = CyclePlan();
    plan.cfg = random_cfg(rng);
    for (int f = 0; f < plan.cfg.frames(); f++) {
      plan.dyn_start[f] = rng.chance(0.5) ? 0 : uint16_t(rng.below(plan.cfg.frame_words() / 3));
    }
    model_records(rng, pop, k, rng.chance(0.5) ? 0.6 : 1.5, plan);
    return true;
  };
  Timing timing = quick_timing(seed);
  timing.map_ready = 0.3 + 0.6 * double(seed % 3) / 2.0;
  timing.wb_ready = 0.9 - 0.3 * double(seed % 3);
  timing.record_gap = 0.1 * double(seed % 4);
  timing.first_frame = uint16_t(seed * 977);
  timing.first_count = uint16_t(seed * 131);
  return bench.run("alloc_random_" + std::to_string(seed), timing, source);
}

// Every alloc entry and ONU in use, at the nominal frame period
int test_full_load(Bench& bench) {
  Rng rng(121);
  Population pop;
  pop.profile.assign(kOnus, 0);
  for (auto& prof : pop.profile) prof = uint8_t(rng.below(kNumProfiles));
  for (int i = 0; i < kAllocs; i++) {
    pop.allocs.push_back(Alloc{uint16_t(i), uint8_t(rng.below(16)), uint8_t((i * 7 + i / kOnus) % kOnus)});
  }
  auto source = [rng, pop](uint32_t job, uint32_t k, uint16_t, CyclePlan& plan) mutable {
    if (job >= 3) return false;
    plan = CyclePlan();
    plan.cfg = make_cfg(2, uint8_t(2 - job % 3));
    model_records(rng, pop, k, 1.2, plan);
    return true;
  };
  Timing timing;
  timing.seed = 122;
  timing.map_ready = 0.8;
  return bench.run("full_load", timing, source);
}

// Few ONUs with many allocs each, so that long per-ONU lists are linked
int test_link_heavy(Bench& bench, uint64_t seed) {
  Rng rng(seed * 31 + 5);
  const Population pop = make_population(rng, 6, std::max(2, kAllocs / 12));
  auto source = [rng, pop](uint32_t job, uint32_t, uint16_t, CyclePlan& plan) mutable {
    if (job >= 8) return false;
    plan = CyclePlan();
    plan.cfg = random_cfg(rng);
    const uint32_t room = plan.cfg.frame_words() * uint32_t(plan.cfg.frames());
    const uint32_t mean = std::max<uint32_t>(2, uint32_t(0.9 * room / double(pop.allocs.size())));
    random_records(rng, pop, 0.9, 1, 2 * mean, plan);
    plan.fits = fits_capacity(plan);
    return true;
  };
  Timing timing = quick_timing(seed + 200);
  timing.record_gap = seed % 2 ? 0.0 : 0.5;
  timing.record_delay_min = 1;
  timing.record_delay_max = seed % 2 ? 1 : 500;
  timing.map_ready = seed % 2 ? 1.0 : 0.5;
  timing.wb_ready = seed % 2 ? 1.0 : 0.5;
  timing.stall = seed % 2 ? 0.0 : 0.002;
  return bench.run("link_heavy_" + std::to_string(seed), timing, source);
}

// Records that trickle in long after the boundary
int test_slow_records(Bench& bench) {
  Rng rng(131);
  const Population pop = make_population(rng, 30, 3);
  std::vector<CyclePlan> plans;
  for (int j = 0; j < 5; j++) {
    CyclePlan plan;
    plan.cfg = make_cfg(2, uint8_t(j % 3));
    random_records(rng, pop, 0.8, 1, 1500, plan);
    plan.fits = fits_capacity(plan);
    plans.push_back(plan);
  }
  Timing timing;
  timing.seed = 132;
  timing.record_delay_min = 5000;
  timing.record_delay_max = 15000;
  timing.record_gap = 0.9;
  return bench.run("slow_records", timing, play(plans));
}

// Outputs that are rarely ready
int test_backpressure(Bench& bench) {
  Rng rng(141);
  const Population pop = make_population(rng, std::min(kOnus, 100), 4);
  const PlanSource source = model_source(rng, pop, 4, 1.1, [](uint32_t job) { return uint8_t(job % 3); });
  Timing timing;
  timing.seed = 142;
  timing.map_ready = 0.08;
  timing.wb_ready = 0.08;
  timing.stall = 0.01;
  return bench.run("backpressure", timing, source);
}

// A map stream held for seven frames, so that the unit runs out of contexts and skips cycles
int test_held_output(Bench& bench) {
  Rng rng(171);
  const Population pop = make_population(rng, std::min(kOnus, 40), 3);
  const PlanSource source =
      model_source(rng, pop, 16, 0.6, [](uint32_t job) { return job < 10 ? uint8_t(0) : uint8_t(job % 3); });
  Timing timing;
  timing.seed = 172;
  timing.hold_from_frame = 2;
  timing.hold_frames = 7;
  return bench.run("held_output", timing, source);
}

// Jobs whose records are held past the next boundary, at every cycle length, so that each is
// skipped as late and its maps are dropped
int test_late_jobs(Bench& bench) {
  Rng rng(181);
  const Population pop = make_population(rng, std::min(kOnus, 60), 3);
  const PlanSource source = model_source(rng, pop, 12, 0.8, [](uint32_t job) { return uint8_t(job % 3); });
  Timing timing;
  timing.seed = 182;
  timing.late_jobs = {1, 5, 6, 10};
  return bench.run("late_jobs", timing, source);
}

// Burst overheads near their field limits, with FEC
int test_big_overhead(Bench& bench) {
  Rng rng(151);
  const Population pop = make_population(rng, 60, 2);
  std::vector<CyclePlan> plans;
  for (int j = 0; j < 6; j++) {
    CyclePlan plan;
    plan.cfg = make_cfg(j % 3 == 1 ? 1 : 2, uint8_t(j % 3));
    for (auto& prof : plan.cfg.profile) {
      prof.guard = uint8_t(rng.range(180, 255));
      prof.preamble = uint8_t(rng.range(180, 255));
      prof.fec = rng.chance(0.6);
    }
    const uint32_t room = plan.cfg.frame_words() * uint32_t(plan.cfg.frames());
    const uint32_t mean = uint32_t((j < 3 ? 0.4 : 0.9) * room / double(pop.allocs.size()));
    random_records(rng, pop, 0.9, 1, 2 * mean, plan);
    plan.fits = fits_capacity(plan);
    plans.push_back(plan);
  }
  return bench.run("big_overhead", quick_timing(152), play(plans));
}

// ONUs outside a population, free for calendar and report grants
std::vector<uint8_t> free_onus(const Population& pop) {
  std::set<unsigned> used;
  for (const Alloc& alloc : pop.allocs) used.insert(alloc.onu);
  std::vector<uint8_t> free;
  for (int o = 0; o < kOnus; o++) {
    if (!used.count(unsigned(o))) free.push_back(uint8_t(o));
  }
  return free;
}

// Report alloc tag of an ONU, outside the record indices of the tests' populations
uint16_t report_tag(uint8_t onu) { return uint16_t((onu % 16) << 10 | ((kAllocs - 1 - onu) & 0x3FF)); }

// Slot of one report on the wire with its overhead
uint32_t report_slot(const PortCfg& cfg, uint8_t profile, uint8_t words) {
  return cfg.overhead(profile) + wire_of(words, cfg.profile[profile].fec);
}

// Calendar grants, planned report slots and extra report slots of every frame of a cycle. The
// first cal_onus free ONUs are calendar ONUs and sleep with the given chance. The other free
// ONUs and the sleeping calendar ONUs get planned slots or extra slots with the given chances,
// and a planned ONU gets its report with chance 0.8. The dynamic region starts after the
// planned slots.
void power_frames(Rng& rng, const std::vector<uint8_t>& free, size_t cal_onus, double sleep, double planned,
                  double extra, CyclePlan& plan) {
  const PortCfg& cfg = plan.cfg;
  for (int k = 0; k < cfg.frames(); k++) {
    FramePower& pw = plan.power[size_t(k)];
    uint32_t pos = 0;
    std::set<uint8_t> busy;
    for (size_t c = 0; c < std::min(cal_onus, free.size()); c++) {
      const uint8_t onu = free[c];
      CalBeat cal;
      cal.profile = uint8_t(rng.below(kNumProfiles));
      cal.tag = uint16_t(rng.below(16) << 10 | onu);
      cal.onu = onu;
      cal.size = uint16_t(rng.range(1, 120));
      cal.start = uint16_t(pos + cfg.overhead(cal.profile));
      pos = cal.start + wire_of(cal.size, cfg.profile[cal.profile].fec);
      pw.cal.push_back(cal);
      if (rng.chance(sleep)) {
        pw.asleep.push_back(onu);
      } else {
        busy.insert(onu);
      }
    }
    for (uint8_t onu : free) {
      if (busy.count(onu)) continue;
      RepEntry rep;
      rep.onu = onu;
      rep.profile = uint8_t(rng.below(kNumProfiles));
      rep.tag = report_tag(onu);
      const bool room = pos + report_slot(cfg, rep.profile, plan.report_words) <= cfg.frame_words() / 2;
      if (room && rng.chance(planned)) {
        rep.planned = true;
        rep.start = uint16_t(pos + cfg.overhead(rep.profile));
        pos += report_slot(cfg, rep.profile, plan.report_words);
        if (rng.chance(0.8)) pw.reports.push_back(rep);
      } else if (rng.chance(extra)) {
        pw.reports.push_back(rep);
      }
    }
    plan.dyn_start[size_t(k)] = uint16_t(pos);
  }
}

// Fill words of each record, of a best-effort or non-assured alloc
void add_fills(Rng& rng, double share, CyclePlan& plan) {
  for (const GrantRec& rec : plan.records) {
    RecFill fill;
    if (rec.payload != 0 && rng.chance(share)) {
      fill.fill = rng.chance(0.3) ? rec.payload : rng.range(1, rec.payload);
      fill.elig = uint8_t(rng.range(1, 2));
    }
    plan.fills[rec.index] = fill;
  }
}

// Records that fill the dynamic regions of the cycle to the given load
void load_records(Rng& rng, const Population& pop, double load, CyclePlan& plan) {
  int64_t room = 0;
  for (int k = 0; k < plan.cfg.frames(); k++) room += int64_t(plan.cfg.frame_words()) - plan.dyn_start[size_t(k)];
  const uint32_t mean = uint32_t(std::max<int64_t>(2, int64_t(load * double(room) / double(pop.allocs.size()))));
  random_records(rng, pop, 1.0, 1, 2 * mean, plan);
  plan.fits = fits_capacity(plan);
}

// Planned and extra report slots in frames with room behind the last grant, and planned
// slots left empty
int test_report_slots(Bench& bench) {
  Rng rng(201);
  const Population pop = make_population(rng, std::min(24, kOnus / 2), 3);
  const std::vector<uint8_t> free = free_onus(pop);
  std::vector<CyclePlan> plans;
  for (int j = 0; j < 8; j++) {
    CyclePlan plan;
    plan.cfg = make_cfg(j % 4 == 3 ? 1 : 2, uint8_t(j % 3));
    plan.report_words = uint8_t(j % 2 ? 4 : rng.range(1, 60));
    power_frames(rng, free, 0, 0.0, 0.4, 0.5, plan);
    load_records(rng, pop, 0.5, plan);
    add_fills(rng, 0.5, plan);
    plans.push_back(plan);
  }
  Timing timing = quick_timing(202);
  timing.require = kCoverPlanned | kCoverExtra | kCoverNoTrim;
  return bench.run("report_slots", timing, play(plans));
}

// Full frames whose extra slots take best-effort words, then non-assured words, with and
// without FEC
int test_report_trims(Bench& bench) {
  Rng rng(211);
  const Population pop = make_population(rng, std::min(20, kOnus / 2), 3);
  const std::vector<uint8_t> free = free_onus(pop);
  std::vector<CyclePlan> plans;
  for (int j = 0; j < 16; j++) {
    CyclePlan plan;
    plan.cfg = make_cfg(j % 5 == 4 ? 1 : 2, uint8_t(j % 3));
    plan.cfg.profile[0].fec = j % 2;
    plan.report_words = uint8_t(rng.range(1, 200));
    power_frames(rng, free, 0, 0.0, 0.1, 0.3 + 0.05 * (j % 8), plan);
    load_records(rng, pop, 1.05, plan);
    add_fills(rng, j % 4 == 0 ? 0.2 : 0.8, plan);
    plans.push_back(plan);
  }
  Timing timing = quick_timing(212);
  timing.require = kCoverTrimBestEffort | kCoverTrimNonAssured | kCoverTrimPart | kCoverTrimFec | kCoverExtra;
  return bench.run("report_trims", timing, play(plans));
}

// One ONU with a best-effort and a non-assured record, and ten extra slots that need every
// fill word of the frame, then an eleventh that does not fit
int test_trim_every_fill(Bench& bench) {
  const uint8_t onu = 0;
  const Alloc be{1, 3, onu};
  const Alloc na{2, 4, onu};
  std::vector<CyclePlan> plans;
  for (int j = 0; j < 2; j++) {
    CyclePlan plan;
    plan.cfg = make_cfg(2, 0);
    plan.report_words = 200;
    // Slot of 220 words, ten slots in 900 free words and 800 + 500 fill words
    const uint32_t fill_be = j ? 801 : 800;
    const uint32_t fill_na = 500;
    plan.records.push_back(make_rec(be, 0, 20000));
    plan.records.push_back(make_rec(na, 0, 17960));
    plan.fills[be.index] = RecFill{fill_be, 2};
    plan.fills[na.index] = RecFill{fill_na, 1};
    for (int e = 1; e <= 11 && e < kOnus; e++) {
      RepEntry rep;
      rep.onu = uint8_t(e);
      rep.tag = report_tag(rep.onu);
      plan.power[0].reports.push_back(rep);
    }
    plan.fits = fits_capacity(plan);
    plans.push_back(plan);
  }
  Timing timing = quick_timing(222);
  timing.require = kCoverEveryFill | kCoverTrimBestEffort | kCoverTrimNonAssured | kCoverExtraDropped;
  return bench.run("trim_every_fill", timing, play(plans));
}

// Extra slots that do not fit: the first that does not fit ends the extras, even when a later
// smaller one would fit
int test_extras_no_fit(Bench& bench) {
  const Alloc alloc{5, 1, 0};
  std::vector<CyclePlan> plans;
  for (int j = 0; j < 3; j++) {
    CyclePlan plan;
    plan.cfg = make_cfg(2, 0);
    plan.report_words = 10;
    // 100 words behind the burst, slots of 30 words with profile 0 and 82 with profile 2
    plan.records.push_back(make_rec(alloc, 0, 38880 - 20 - 100));
    plan.fills[alloc.index] = RecFill{j == 2 ? 20u : 0u, 2};
    const uint8_t profiles[4] = {0, 2, 0, 0};
    for (int e = 0; e < 4 && e + 1 < kOnus; e++) {
      RepEntry rep;
      rep.onu = uint8_t(e + 1);
      rep.profile = profiles[e];
      rep.tag = report_tag(rep.onu);
      if (j == 1 && e == 0) {
        // A planned slot before the dynamic region
        rep.planned = true;
        rep.start = uint16_t(plan.cfg.overhead(0));
        plan.dyn_start[0] = uint16_t(report_slot(plan.cfg, 0, plan.report_words));
      }
      plan.power[0].reports.push_back(rep);
    }
    if (j == 1) plan.records[0].payload -= plan.dyn_start[0];
    plan.fits = fits_capacity(plan);
    plans.push_back(plan);
  }
  Timing timing = quick_timing(232);
  timing.require = kCoverExtraDropped | kCoverExtra | kCoverPlanned;
  return bench.run("extras_no_fit", timing, play(plans));
}

// Calendar grants of sleeping ONUs are left out, and every other grant keeps its place
int test_calendar_asleep(Bench& bench) {
  Rng rng(241);
  const Population pop = make_population(rng, std::min(12, kOnus / 2), 2);
  const std::vector<uint8_t> free = free_onus(pop);
  std::vector<CyclePlan> plans;
  for (int j = 0; j < 6; j++) {
    CyclePlan plan;
    plan.cfg = make_cfg(2, uint8_t(j % 3));
    plan.report_words = uint8_t(rng.range(1, 30));
    power_frames(rng, free, std::min<size_t>(free.size() / 2, 12), 0.5, 0.5, 0.0, plan);
    load_records(rng, pop, 0.6, plan);
    plans.push_back(plan);
  }
  Timing timing = quick_timing(242);
  timing.require = kCoverMasked | kCoverPlanned;
  return bench.run("calendar_asleep", timing, play(plans));
}

// Random cycles with calendar grants, sleeping ONUs, report slots and trims
int test_power_random(Bench& bench, uint64_t seed) {
  Rng rng(300 + seed);
  const Population pop = make_population(rng, std::min(40, kOnus / 2), 4);
  const std::vector<uint8_t> free = free_onus(pop);
  std::vector<CyclePlan> plans;
  for (int j = 0; j < 14; j++) {
    CyclePlan plan;
    plan.cfg = random_cfg(rng);
    plan.report_words = uint8_t(rng.range(1, 255));
    power_frames(rng, free, rng.below(uint32_t(std::min<size_t>(free.size() / 3, 16)) + 1), rng.chance(0.5) ? 0.5 : 0.0,
                 0.05 * rng.below(5), 0.05 * rng.below(8), plan);
    load_records(rng, pop, rng.chance(0.7) ? 1.05 : 0.6, plan);
    add_fills(rng, 0.7, plan);
    plans.push_back(plan);
  }
  Timing timing = quick_timing(310 + seed);
  timing.pwr_delay_max = 400;
  timing.rep_valid = 0.4;
  timing.trim_ready = 0.3;
  return bench.run("power_random_" + std::to_string(seed), timing, play(plans));
}

// Frame tag faults: awake bits tagged with the next frame, a calendar list of an earlier frame put
// ahead of a map's own, and a lost calendar list. Each map that meets awake bits of another frame
// or loses its list is dropped with one truncation marker, a list of an earlier frame is dropped,
// and every other map matches the model.
int test_frame_tags(Bench& bench) {
  Rng rng(261);
  const Population pop = make_population(rng, std::min(24, kOnus / 2), 3);
  const std::vector<uint8_t> free = free_onus(pop);
  std::vector<CyclePlan> plans;
  for (int j = 0; j < 8; j++) {
    CyclePlan plan;
    plan.cfg = make_cfg(2, uint8_t(j % 3));
    plan.report_words = uint8_t(rng.range(1, 40));
    power_frames(rng, free, std::min<size_t>(free.size() / 2, 10), 0.3, 0.4, 0.2, plan);
    load_records(rng, pop, 0.8, plan);
    add_fills(rng, 0.7, plan);
    plans.push_back(plan);
  }
  Timing timing = quick_timing(262);
  timing.awake_skew = {3, 9};
  timing.list_stale = {6};
  timing.list_lost = {12};
  return bench.run("frame_tags", timing, play(plans));
}

// Calendar slots, report slots and quiet windows of every frame of a cycle, with the regions
// that the window unit sets. Calendar slots lie from word 0, and a slot that starts before the
// words that a window of the frame before takes is not due. The plan of each frame starts at the
// calendar region or after such a window, and a window starts at the end of the planned slots.
// A window ends inside its frame, at the frame end (no dynamic region), or runs into the next
// frame, which then holds no window. The words that a window takes of the next cycle's frame 0
// are returned.
uint32_t window_frames(Rng& rng, const std::vector<uint8_t>& free, size_t cal_onus, double window, double planned,
                       double extra, CyclePlan& plan) {
  const PortCfg& cfg = plan.cfg;
  const uint32_t frame_len = cfg.frame_words();
  const uint32_t shortest = report_slot(cfg, 0, plan.report_words);

  // Calendar slots, the same in every frame
  struct Slot {
    uint8_t onu;
    uint8_t profile;
    uint16_t largest;
    uint32_t anchor;
  };
  std::vector<Slot> slots;
  uint32_t cal_end = 0;
  for (size_t c = 0; c < std::min(cal_onus, free.size()); c++) {
    Slot slot{free[c], uint8_t(rng.below(kNumProfiles)), uint16_t(rng.range(1, 300)), cal_end};
    cal_end += cfg.overhead(slot.profile) + wire_of(slot.largest, cfg.profile[slot.profile].fec);
    slots.push_back(slot);
  }

  uint32_t taken = plan.window_in;
  for (int k = 0; k < cfg.frames(); k++) {
    FramePower& pw = plan.power[size_t(k)];
    WindowPlan& win = plan.window[size_t(k)];
    std::set<uint8_t> busy;
    for (const Slot& slot : slots) {
      if (slot.anchor < taken || !rng.chance(0.8)) continue;
      CalBeat cal;
      cal.profile = slot.profile;
      cal.tag = uint16_t(rng.below(16) << 10 | slot.onu);
      cal.onu = slot.onu;
      cal.size = uint16_t(rng.range(1, slot.largest));
      cal.start = uint16_t(slot.anchor + cfg.overhead(slot.profile));
      pw.cal.push_back(cal);
      busy.insert(slot.onu);
    }

    // Planned slots from the plan start, then the report list of the frame
    const uint32_t base = std::max(cal_end, taken);
    uint32_t pos = base;
    for (uint8_t onu : free) {
      if (busy.count(onu)) continue;
      RepEntry rep;
      rep.onu = onu;
      rep.profile = uint8_t(rng.below(kNumProfiles));
      rep.tag = report_tag(onu);
      const uint32_t size = report_slot(cfg, rep.profile, plan.report_words);
      if (pos + size <= frame_len / 2 && plan.report_words && rng.chance(planned)) {
        rep.planned = true;
        rep.start = uint16_t(pos + cfg.overhead(rep.profile));
        pos += size;
        if (rng.chance(0.8)) pw.reports.push_back(rep);
      } else if (plan.report_words && rng.chance(extra)) {
        pw.reports.push_back(rep);
      }
    }
    const bool was_taken = taken != 0;
    taken = 0;
    plan.dyn_start[size_t(k)] = uint16_t(pos);
    if (was_taken || !rng.chance(window)) continue;

    // A window at the end of the planned slots: inside the frame, to its end, or into the next
    const uint32_t start = pos;
    const int mode = int(rng.below(3));
    uint32_t length = 0;
    if (mode == 0 && start + shortest + 64 < frame_len) {
      length = rng.range(shortest, std::min<uint32_t>(frame_len - start - 64, shortest + 4000));
    } else if (mode == 1 && start + shortest <= frame_len) {
      length = frame_len - start;
    } else if (mode == 2) {
      length = std::max(shortest, frame_len - start + rng.range(1, 3000));
    } else {
      continue;
    }
    // Half the ranging windows go to an ONU with a report grant in the frame. A ranged ONU holds
    // no calendar entry, because its request is refused at the write or at the queue head.
    std::set<uint8_t> calendar;
    for (const Slot& slot : slots) calendar.insert(slot.onu);
    std::vector<uint8_t> granted;
    for (const RepEntry& rep : pw.reports) {
      if (!calendar.count(rep.onu)) granted.push_back(rep.onu);
    }
    std::vector<uint8_t> dynamic;
    for (int onu = 0; onu < kOnus; onu++) {
      if (!calendar.count(uint8_t(onu))) dynamic.push_back(uint8_t(onu));
    }
    win.present = true;
    win.discovery = rng.chance(0.5) || dynamic.empty();
    if (win.discovery) {
      win.onu = 0xFF;
    } else if (!granted.empty() && rng.chance(0.5)) {
      win.onu = granted[rng.below(uint32_t(granted.size()))];
    } else {
      win.onu = dynamic[rng.below(uint32_t(dynamic.size()))];
    }
    win.start = uint16_t(start + cfg.overhead(0));
    win.size = plan.report_words;
    win.length = length;
    plan.dyn_start[size_t(k)] = uint16_t(std::min(frame_len, start + length));
    if (start + length > frame_len) taken = start + length - frame_len;
  }
  return taken;
}

// Windows in some frames and none in others, dynamic regions cut short by windows or closed by a
// window that runs to the frame end, windows that run into the next frame and the next cycle,
// and extra report slots behind the windows
int test_windows(Bench& bench, uint64_t seed, uint32_t hold_frames = 0, uint32_t place_delay = 0) {
  Rng rng(400 + seed);
  const Population pop = make_population(rng, std::min(30, kOnus / 2), 3);
  const std::vector<uint8_t> free = free_onus(pop);
  std::vector<CyclePlan> plans;
  uint32_t carry = 0;
  CyclePlan last;
  for (int j = 0; j < 16; j++) {
    CyclePlan plan;
    if (carry) {
      // A window into this cycle holds the commit, so the settings stay
      plan.cfg = last.cfg;
      plan.report_words = last.report_words;
    } else {
      plan.cfg = seed == 1 ? make_cfg(j % 5 == 4 ? 1 : 2, uint8_t(j % 3)) : random_cfg(rng);
      plan.report_words = uint8_t(j == 7 ? 0 : rng.range(1, 120));
    }
    plan.window_in = carry;
    carry = window_frames(rng, free, rng.below(uint32_t(std::min<size_t>(free.size() / 3, 10)) + 1), 0.6, 0.3,
                          j % 2 ? 0.3 : 0.05, plan);
    load_records(rng, pop, rng.chance(0.6) ? 1.05 : 0.5, plan);
    add_fills(rng, 0.7, plan);
    last = plan;
    plans.push_back(plan);
  }
  Timing timing = quick_timing(410 + seed);
  timing.pwr_delay_max = 200;
  timing.rep_valid = 0.5;
  timing.trim_ready = 0.5;
  timing.require =
      kCoverWindow | kCoverWindowFull | kCoverWindowSpill | kCoverExtraAfterWindow | kCoverWindowIn | kCoverRanged;
  if (hold_frames) {
    // Records of a job wait behind a held map stream until after the next boundary
    timing.hold_from_frame = 3;
    timing.hold_frames = hold_frames;
    timing.records_wait_hold = true;
    timing.require = kCoverWindow | kCoverWindowFull;
    return bench.run("windows_held", timing, play(plans));
  }
  if (place_delay) {
    // Records offered from the boundary on wait for a placement end that comes late
    timing.place_delay = place_delay;
    timing.record_delay_min = 1;
    timing.record_delay_max = place_delay / 2;
    timing.require = kCoverWindow | kCoverWindowFull | kCoverWindowSpill | kCoverWindowIn;
    return bench.run("windows_place_late", timing, play(plans));
  }
  return bench.run("windows_" + std::to_string(seed), timing, play(plans));
}

// Frames that a window fills to the end, with records that must skip them and report grants
// that find no room, next to frames with a small dynamic region start
int test_window_full(Bench& bench) {
  Rng rng(451);
  const Population pop = make_population(rng, std::min(16, kOnus / 2), 2);
  const std::vector<uint8_t> free = free_onus(pop);
  std::vector<CyclePlan> plans;
  for (int j = 0; j < 8; j++) {
    CyclePlan plan;
    plan.cfg = make_cfg(2, 2);
    plan.report_words = uint8_t(rng.range(1, 60));
    const uint32_t frame_len = plan.cfg.frame_words();
    for (int k = 0; k < plan.cfg.frames(); k++) {
      // Full frames alternate with open ones, starting with a full frame in odd cycles. A full
      // frame has no calendar slot and no planned slot, so its window starts at word 0.
      const bool full = (k + j) % 2 == 1 || (j >= 6 && k < 3);
      FramePower& pw = plan.power[size_t(k)];
      for (size_t e = 0; e < std::min<size_t>(free.size(), 6); e++) {
        RepEntry rep;
        rep.onu = free[e];
        rep.profile = uint8_t(e % kNumProfiles);
        rep.tag = report_tag(rep.onu);
        pw.reports.push_back(rep);
      }
      if (!full) {
        plan.dyn_start[size_t(k)] = uint16_t(rng.below(200));
        continue;
      }
      WindowPlan& win = plan.window[size_t(k)];
      const uint32_t start = 0;
      win.present = true;
      win.discovery = (k + j) % 3 != 0;
      win.onu = win.discovery ? 0xFF : free[free.size() - 1];
      win.start = uint16_t(start + plan.cfg.overhead(0));
      win.size = plan.report_words;
      win.length = frame_len - start;
      plan.dyn_start[size_t(k)] = uint16_t(frame_len);
    }
    load_records(rng, pop, j % 3 == 2 ? 1.3 : 0.9, plan);
    add_fills(rng, 0.8, plan);
    plans.push_back(plan);
  }
  Timing timing = quick_timing(452);
  timing.require = kCoverWindowFull | kCoverFullExtraDropped | kCoverExtra;
  return bench.run("window_full", timing, play(plans));
}

struct TestEntry {
  const char* name;
  std::function<int(Bench&)> run;
};

}  // namespace

}  // namespace burst_tb

int run_burst_tests(burst_tb::Bench& bench, int argc, char** argv) {
  using namespace burst_tb;
  const std::vector<TestEntry> tests = {
      {"single_onu", test_single_onu},
      {"rotation", test_rotation},
      {"cycle_lengths", test_cycle_lengths},
      {"frame_end_cut", test_frame_end_cut},
      {"fec_cuts", test_fec_cuts},
      {"overcommit", test_overcommit},
      {"zero_payload", test_zero_payload},
      {"dyn_start", test_dyn_start},
      {"frame_load", test_frame_load},
      {"empty_jobs", test_empty_jobs},
      {"alloc_random_1", [](Bench& b) { return test_alloc_random(b, 1); }},
      {"alloc_random_2", [](Bench& b) { return test_alloc_random(b, 2); }},
      {"alloc_random_3", [](Bench& b) { return test_alloc_random(b, 3); }},
      {"full_load", test_full_load},
      {"link_heavy_1", [](Bench& b) { return test_link_heavy(b, 1); }},
      {"link_heavy_2", [](Bench& b) { return test_link_heavy(b, 2); }},
      {"slow_records", test_slow_records},
      {"backpressure", test_backpressure},
      {"held_output", test_held_output},
      {"late_jobs", test_late_jobs},
      {"big_overhead", test_big_overhead},
      {"report_slots", test_report_slots},
      {"report_trims", test_report_trims},
      {"trim_every_fill", test_trim_every_fill},
      {"extras_no_fit", test_extras_no_fit},
      {"calendar_asleep", test_calendar_asleep},
      {"power_random_1", [](Bench& b) { return test_power_random(b, 1); }},
      {"power_random_2", [](Bench& b) { return test_power_random(b, 2); }},
      {"windows_1", [](Bench& b) { return test_windows(b, 1); }},
      {"windows_2", [](Bench& b) { return test_windows(b, 2); }},
      {"window_full", test_window_full},
      {"windows_held", [](Bench& b) { return test_windows(b, 3, 14); }},
      {"windows_place_late", [](Bench& b) { return test_windows(b, 4, 0, 3000); }},
      {"frame_tags", test_frame_tags},
  };

  // Names on the command line select tests, and +soak=N adds N more seeds of the random tests
  std::vector<TestEntry> all = tests;
  std::vector<std::string> wanted;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+soak=", 6) == 0) {
      const int extra = std::atoi(argv[i] + 6);
      for (int seed = 4; seed < 4 + extra; seed++) {
        all.push_back({"soak", [seed](Bench& b) { return test_alloc_random(b, uint64_t(seed)); }});
        all.push_back({"soak", [seed](Bench& b) { return test_link_heavy(b, uint64_t(seed)); }});
      }
    } else if (argv[i][0] != '+' && argv[i][0] != '-') {
      wanted.push_back(argv[i]);
    }
  }
  int passed = 0;
  int failed = 0;
  std::vector<std::string> failures;
  for (const TestEntry& test : all) {
    if (!wanted.empty() && std::find(wanted.begin(), wanted.end(), test.name) == wanted.end()) continue;
    if (test.run(bench) == 0) {
      passed++;
    } else {
      failed++;
      failures.push_back(test.name);
    }
  }
  for (const std::string& name : wanted) {
    bool known = false;
    for (const TestEntry& test : all) known = known || name == test.name;
    if (!known) {
      std::printf("burst: unknown test %s\n", name.c_str());
      failed++;
    }
  }
  if (passed + failed == 0) {
    std::printf("burst: no test ran\n");
    return 1;
  }
  std::printf("burst: %d passed, %d failed", passed, failed);
  for (const std::string& name : failures) std::printf(" %s", name.c_str());
  std::printf("\n");
  return failed ? 1 : 0;
}
