// Allocator scenarios and fairness checks

#pragma once

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "gd_model.h"

namespace gd {

// Small deterministic generator
class Rng {
 public:
  explicit Rng(uint64_t seed) : state_(seed * 0x9E3779B97F4A7C15ull + 1) {}
  uint64_t next() {
    state_ ^= state_ << 13;
    state_ ^= state_ >> 7;
    state_ ^= state_ << 17;
    return state_;
  }
  uint32_t below(uint32_t bound) { return bound ? uint32_t(next() % bound) : 0; }
  uint32_t range(uint32_t lo, uint32_t hi) { return lo + below(hi - lo + 1); }
  bool chance(double p) { return double(next() % 1000000) < p * 1000000.0; }

 private:
  uint64_t state_;
};

// Smallest share in words per job for which the long-run rule holds each alloc to its share
constexpr double kPerAllocMinShare = 4.0;

// A set of est entries that a scenario offers to every job of a port. The long-run rule holds each
// alloc whose share is at least per_alloc_min_share words per job, and no alloc when it is negative.
// With hold_totals, each member's and each fill class's total must also lie within 2% of its
// water-filling total, or within one word when that is more.
struct Scenario {
  std::string name;
  PortCfg cfg;
  std::array<uint16_t, kMaxCycleFrames> dyn_start{};
  std::vector<GatherItem> entries;
  bool check_fairness = false;
  double per_alloc_min_share = -1.0;
  bool hold_totals = false;
  std::map<uint16_t, std::string> group;
};

inline GatherItem make_item(uint16_t index, uint8_t onu, uint8_t profile, uint32_t fixed, uint32_t assured,
                            uint32_t maximum, uint8_t elig, uint8_t weight, uint32_t demand) {
  GatherItem item;
  item.index = index;
  item.gen = uint8_t(1 + (index * 7) % 15);
  item.onu = onu;
  item.profile = profile;
  item.fixed = fixed;
  item.assured = assured;
  item.maximum = maximum;
  item.elig = elig;
  item.weight = weight;
  item.recip = recip_of(weight);
  item.demand = demand;
  return item;
}

inline PortCfg plain_cfg(uint8_t rate, uint8_t cycle_len) {
  PortCfg cfg;
  cfg.rate = rate;
  cfg.cycle_len = cycle_len;
  for (Profile& prof : cfg.profile) {
    prof.guard = 4;
    prof.preamble = 6;
    prof.fec = false;
  }
  cfg.poll_size = 4;
  return cfg;
}

// Trim the fill capacity to a target with fixed words on one entry without FEC
inline void trim_capacity(Scenario& scen, size_t position, uint64_t fill_target) {
  std::vector<GatherItem> lane0, lane1;
  worklist_order(scen.entries, kMaxAllocs, 0, lane0, lane1);
  JobParams params;
  params.cfg = scen.cfg;
  params.dyn_start = scen.dyn_start;
  const AllocResult res = alloc_job(lane0, lane1, params);
  const uint64_t room = res.capacity > res.guaranteed ? res.capacity - res.guaranteed : 0;
  if (room <= fill_target) return;
  GatherItem& item = scen.entries[position];
  const uint32_t extra = uint32_t(room - fill_target);
  item.fixed += extra;
  item.maximum += extra;
  item.demand += extra;
}

// DR-9: 512 allocs of weight 1 and 512 of weight 3 at a level near 9.33 words
inline Scenario scenario_dr9() {
  Scenario scen;
  scen.name = "dr9";
  scen.cfg = plain_cfg(2, 0);
  scen.check_fairness = true;
  scen.hold_totals = true;
  scen.per_alloc_min_share = 0.0;
  for (uint16_t i = 0; i < 1024; i++) {
    const uint8_t weight = (i & 1) ? 3 : 1;
    scen.entries.push_back(make_item(i, uint8_t(i >> 2), 0, 0, 0, 200, 1, weight, 100));
    scen.group[i] = weight == 1 ? "weight 1" : "weight 3";
  }
  trim_capacity(scen, 0, 19115);
  return scen;
}

// DR-10: eleven demand groups with caps placed around the level
inline Scenario scenario_dr10(int variant) {
  Scenario scen;
  scen.name = "dr10-" + std::to_string(variant);
  scen.cfg = plain_cfg(2, variant == 0 ? 2 : variant == 1 ? 0 : 1);
  scen.check_fairness = true;
  scen.hold_totals = true;
  scen.per_alloc_min_share = kPerAllocMinShare;
  struct Group {
    uint8_t weight;
    double cap;
    uint8_t elig;
  };
  const double level = variant == 0 ? 3.7 : variant == 1 ? 0.61 : 1.8;
  const Group groups[11] = {
      {1, 0.5, 1},    {1, 0.99, 1},  {1, 1.005, 1},  {2, 0.999, 1}, {255, 50.0, 1}, {7, 1.01, 1},
      {16, 0.98, 1},  {1, -1.0, 1},  {100, 1.5, 1},  {3, 1.0001, 1}, {64, 0.995, 1},
  };
  uint16_t index = 0;
  for (int g = 0; g < 11; g++) {
    for (int n = 0; n < 90; n++) {
      const Group& grp = groups[g];
      double cap = grp.cap < 0 ? 1.0 : grp.cap * level * grp.weight;
      uint32_t want = uint32_t(std::max(1.0, std::floor(cap + 0.5 * (n % 3))));
      const uint8_t onu = uint8_t(index % 251);
      GatherItem item = make_item(index, onu, 0, 0, 0, want, grp.elig, grp.weight, 400000);
      scen.entries.push_back(item);
      char label[80];
      if (grp.cap < 0) {
        snprintf(label, sizeof label, "group %d weight %u cap 1 word", g, grp.weight);
      } else {
        snprintf(label, sizeof label, "group %d weight %u cap %.4g x share", g, grp.weight, grp.cap);
      }
      scen.group[index] = label;
      index++;
    }
  }
  double sum = 0;
  for (const GatherItem& item : scen.entries) {
    sum += std::min<double>(item.maximum, level * item.weight);
  }
  trim_capacity(scen, 0, uint64_t(sum));
  return scen;
}

// Shares of 1 to 4 words per job, a fifth of the members capped below their share
inline Scenario scenario_small_shares(int variant, int allocs, int onus) {
  Scenario scen;
  scen.name = "small-shares-" + std::to_string(variant);
  scen.cfg = plain_cfg(2, uint8_t(variant % 3));
  scen.check_fairness = true;
  scen.hold_totals = true;
  const double levels[3] = {0.37, 1.0, 0.0153};
  const uint8_t weights[3][8] = {{3, 4, 5, 6, 7, 8, 9, 10},
                                 {1, 2, 3, 4, 1, 2, 3, 4},
                                 {66, 90, 121, 150, 177, 200, 231, 255}};
  const double level = levels[variant];
  const int members = std::min(allocs, 600);
  double sum = 0;
  for (int i = 0; i < members; i++) {
    const uint8_t weight = weights[variant][i % 8];
    const double share = level * weight;
    uint32_t want = 50;
    if (i % 5 == 4) want = uint32_t(std::max(1.0, std::floor(share * 0.9)));
    scen.entries.push_back(make_item(uint16_t(i), uint8_t(i % onus), 0, 0, 0, want, 1, weight, 300000));
    sum += std::min<double>(want, share);
  }
  trim_capacity(scen, 0, uint64_t(sum));
  return scen;
}

// Non-assured wants that fit and leave a residue of a few words to best-effort allocs
inline Scenario scenario_be_residue(uint32_t residue, int allocs, int onus) {
  Scenario scen;
  scen.name = "be-residue-" + std::to_string(residue);
  scen.cfg = plain_cfg(2, 0);
  scen.check_fairness = true;
  scen.hold_totals = true;
  Rng rng(residue);
  const int na_members = std::min(allocs / 2, 100);
  const int be_members = std::min(allocs / 4, 24);
  uint64_t na_sum = 0;
  for (int i = 0; i < na_members; i++) {
    const uint32_t want = rng.range(20, 150);
    scen.entries.push_back(make_item(uint16_t(i), uint8_t(i % onus), 0, 0, 0, want, 1,
                                     uint8_t(rng.range(1, 255)), 300000));
    na_sum += want;
  }
  for (int i = 0; i < be_members; i++) {
    const uint16_t index = uint16_t(na_members + i);
    const uint32_t want = i % 6 == 5 ? 1 : 50;
    scen.entries.push_back(make_item(index, uint8_t(index % onus), 0, 0, 0, want, 2,
                                     uint8_t(rng.range(1, 255)), 300000));
  }
  trim_capacity(scen, 0, na_sum + residue);
  return scen;
}

// Random weights, caps and demands
inline Scenario scenario_random(uint64_t seed, int members, bool fec, bool fairness) {
  Rng rng(seed);
  Scenario scen;
  scen.name = "random-" + std::to_string(seed);
  scen.cfg = plain_cfg(uint8_t(rng.range(1, 2)), uint8_t(rng.below(3)));
  for (int r = 0; r < kNumProfiles; r++) {
    scen.cfg.profile[r].guard = uint8_t(rng.range(0, 64));
    scen.cfg.profile[r].preamble = uint8_t(rng.range(0, 64));
    scen.cfg.profile[r].fec = fec && (rng.below(2) == 1);
  }
  scen.cfg.poll_size = uint8_t(rng.range(1, 255));
  scen.check_fairness = fairness;
  scen.per_alloc_min_share = fairness ? kPerAllocMinShare : -1.0;
  std::vector<uint16_t> pool(kMaxAllocs);
  for (int i = 0; i < kMaxAllocs; i++) pool[i] = uint16_t(i);
  for (int i = 0; i < kMaxAllocs; i++) std::swap(pool[i], pool[rng.below(kMaxAllocs)]);
  std::vector<uint8_t> onu_profile(kMaxOnus);
  for (auto& prof : onu_profile) prof = uint8_t(rng.below(3));
  const uint32_t onus = rng.range(1, kMaxOnus);
  uint32_t scale = rng.range(4, 3000);
  if (fairness) {
    const uint32_t room = scen.cfg.frame_words() * uint32_t(scen.cfg.frames());
    scale = std::max<uint32_t>(4, room / uint32_t(members) * rng.range(1, 8));
  }
  for (int m = 0; m < members; m++) {
    const uint16_t index = pool[m];
    const uint8_t onu = uint8_t(rng.below(onus));
    const uint8_t elig = uint8_t(fairness ? rng.range(1, 2) : rng.below(3));
    const uint8_t weight = uint8_t(elig ? rng.range(1, 255) : rng.below(256));
    uint32_t fixed = fairness ? 0 : (rng.chance(0.3) ? rng.below(scale / 4 + 1) : 0);
    uint32_t assured = fairness ? 0 : (rng.chance(0.5) ? rng.below(scale / 2 + 1) : 0);
    uint32_t maximum = fixed + assured + rng.range(1, scale);
    if (rng.chance(0.02)) maximum = fixed + assured + rng.range(1, (1u << 18) - 1 - fixed - assured);
    if (fairness) maximum = std::min<uint32_t>(maximum, (1u << 18) - 1);
    uint32_t demand = rng.chance(0.1) ? rng.below(1u << 19) : rng.below(maximum * 2 + 1);
    GatherItem item = make_item(index, onu, onu_profile[onu], fixed, assured, maximum, elig, weight, demand);
    item.credit = uint16_t(rng.below(kCreditMask + 1));
    item.poll_pending = rng.chance(0.3);
    SlaEntry sla;
    sla.fixed = fixed;
    sla.assured = assured;
    sla.maximum = maximum;
    sla.elig = elig;
    if (!item_parts(demand, sla, item.poll_pending, scen.cfg.poll_size).is_work()) {
      item.poll_pending = true;
      item.demand = demand = std::max<uint32_t>(demand, 1);
      if (!item_parts(demand, sla, true, scen.cfg.poll_size).is_work()) continue;
    }
    scen.entries.push_back(item);
  }
  return scen;
}

// Fairness over repeated jobs with credits carried
struct FairnessTally {
  std::map<uint16_t, double> granted;
  std::map<uint16_t, double> share;
  std::map<uint16_t, double> want;
  std::map<uint16_t, double> credit_start;
  std::map<uint16_t, double> credit_end;
  std::map<uint16_t, std::string> group;
  std::map<uint16_t, int> fill_class;
  double fill_capacity = 0;
  int jobs = 0;
  int job_violations = 0;
  std::string first_job_violation;
};

// Check the fill grant of every member of one job against its share
inline void tally_job(FairnessTally& tally, const std::map<uint16_t, double>& grants) {
  for (const auto& entry : grants) {
    const double share = tally.share[entry.first];
    const double tolerance = 0.02 * share + 1.0;
    if (std::fabs(entry.second - share) > tolerance) {
      if (tally.job_violations == 0) {
        char text[160];
        snprintf(text, sizeof text, "job %d alloc %u grant %.0f share %.4f", tally.jobs, entry.first,
                 entry.second, share);
        tally.first_job_violation = text;
      }
      tally.job_violations++;
    }
    tally.granted[entry.first] += entry.second;
  }
  tally.jobs++;
}

// Note the credits of the members in words, before the first job or after the last
inline void tally_credits(std::map<uint16_t, double>& credits, const std::vector<GatherItem>& items) {
  for (const GatherItem& item : items) credits[item.index] = credit_value(item.credit) / 256.0;
}

// Ideal wire shares of both fills for the items of one job
inline std::map<uint16_t, double> ideal_shares(const std::vector<GatherItem>& items, const PortCfg& cfg,
                                               uint64_t capacity, uint64_t guaranteed,
                                               std::map<uint16_t, double>* want_of = nullptr) {
  std::map<uint16_t, double> result;
  double left = guaranteed > capacity ? 0.0 : double(capacity - guaranteed);
  for (int elig = 1; elig <= 2; elig++) {
    std::vector<double> wants, weights;
    std::vector<uint16_t> which;
    for (const GatherItem& item : items) {
      SlaEntry sla;
      sla.fixed = item.fixed;
      sla.assured = item.assured;
      sla.maximum = item.maximum;
      sla.elig = item.elig;
      const ItemParts parts = item_parts(item.demand, sla, item.poll_pending, cfg.poll_size);
      if (item.elig != elig || parts.fill_want == 0) continue;
      wants.push_back(wire_words(parts.fill_want, cfg.profile[item.profile].fec));
      weights.push_back(item.weight);
      which.push_back(item.index);
    }
    const std::vector<double> shares = water_fill(wants, weights, left);
    for (size_t i = 0; i < which.size(); i++) {
      result[which[i]] = shares[i];
      if (want_of) (*want_of)[which[i]] = wants[i];
      left -= shares[i];
    }
    if (left < 1e-6) left = 0;
  }
  return result;
}

// Label the members of a scenario for the fairness report
inline void label_groups(FairnessTally& tally, const Scenario& scen) {
  for (const auto& entry : tally.share) {
    auto it = scen.group.find(entry.first);
    if (it != scen.group.end()) {
      tally.group[entry.first] = it->second;
      continue;
    }
    const double share = entry.second;
    if (share < 1e-9) {
      tally.group[entry.first] = "share 0";
      continue;
    }
    tally.group[entry.first] = share < 2 ? "share below 2 words" : share < 4 ? "share 2 to 4 words"
                             : share < 10 ? "share 4 to 10 words" : share < 100 ? "share 10 to 100 words"
                                                                                 : "share 100 words or more";
  }
}

// Long-run figures of a group of members
struct GroupFigures {
  int members = 0;
  int off = 0;
  int off_credit = 0;
  double ratio_min = 1e9;
  double ratio_max = 0;
  double ratio_sum = 0;
  double largest = 0;
};

// Check a tally and return the number of violations. Every job's grant must lie within 2% of
// the share plus one word, and the summed long-run deviation within 2% of the fill capacity. Each
// alloc whose share is at least min_share words per job must also have its long-run average within
// 2% of its share, and a negative min_share holds no alloc to that. The report gives each alloc's
// average as received and with the change of its carried credit added for a member held below its
// want, which is the share it has been owed. A member that gets its whole want has its credit
// cleared and is owed nothing more.
inline int check_fairness(FairnessTally& tally, double min_share) {
  if (min_share < 0) {
    printf("  rule: each grant within 2%% of its share plus one word, summed deviation within 2%% of the fill "
           "capacity, per-alloc averages reported only\n");
  } else if (min_share == 0) {
    printf("  rule: each grant within 2%% of its share plus one word, summed deviation within 2%% of the fill "
           "capacity, every alloc's average within 2%% of its share\n");
  } else {
    printf("  rule: each grant within 2%% of its share plus one word, summed deviation within 2%% of the fill "
           "capacity, the average of each alloc with a share of %.0f words or more within 2%% of its share, "
           "smaller shares reported only\n",
           min_share);
  }
  int bad = tally.job_violations;
  if (tally.job_violations) printf("  %d grants outside 2%% plus one word, first %s\n", tally.job_violations,
                                   tally.first_job_violation.c_str());
  const double jobs = tally.jobs;
  double deviation = 0;
  int alloc_bad = 0;
  int credit_bad = 0;
  int held = 0;
  int held_bad = 0;
  double worst_rel = 0;
  double worst_held_rel = 0;
  double worst_credit_rel = 0;
  std::string worst = "none";
  std::string worst_held = "none";
  std::string worst_credit = "none";
  std::map<std::string, GroupFigures> groups;
  for (const auto& entry : tally.share) {
    const uint16_t index = entry.first;
    const double share = entry.second;
    const double avg = tally.granted[index] / jobs;

    // Members with no share get the words that rounding left to the best-effort fill
    if (share < 1e-9) {
      GroupFigures& group = groups[tally.group[index]];
      group.members++;
      group.largest = std::max(group.largest, avg);
      continue;
    }
    const bool capped = share < tally.want[index] - 1e-9;
    const double owed = capped ? avg + (tally.credit_end[index] - tally.credit_start[index]) / jobs : avg;
    const double err = std::fabs(avg - share);
    const double credit_err = std::fabs(owed - share);
    deviation += err;
    const double rel = share > 0 ? err / share : 0;
    const double credit_rel = share > 0 ? credit_err / share : 0;
    auto describe = [&](double value, double relative) {
      char text[200];
      snprintf(text, sizeof text, "alloc %u average %.4f share %.4f (%.2f%%, %s)", index, value, share,
               100.0 * relative, tally.group[index].c_str());
      return std::string(text);
    };
    if (rel > worst_rel) {
      worst_rel = rel;
      worst = describe(avg, rel);
    }
    if (credit_rel > worst_credit_rel) {
      worst_credit_rel = credit_rel;
      worst_credit = describe(owed, credit_rel);
    }
    if (min_share >= 0 && share >= min_share) {
      held++;
      if (err > 0.02 * share) held_bad++;
      if (rel > worst_held_rel) {
        worst_held_rel = rel;
        worst_held = describe(avg, rel);
      }
    }
    if (err > 0.02 * share) alloc_bad++;
    if (credit_err > 0.02 * share) credit_bad++;
    GroupFigures& group = groups[tally.group[index]];
    const double ratio = share > 0 ? avg / share : 1.0;
    group.members++;
    group.off += err > 0.02 * share;
    group.off_credit += credit_err > 0.02 * share;
    group.ratio_min = std::min(group.ratio_min, ratio);
    group.ratio_max = std::max(group.ratio_max, ratio);
    group.ratio_sum += ratio;
  }
  printf("  long run over %d jobs: summed deviation %.2f of fill capacity %.0f\n", tally.jobs, deviation,
         tally.fill_capacity);
  printf("  per alloc: worst %s, %d of %zu allocs off by more than 2%%\n", worst.c_str(), alloc_bad,
         tally.share.size() - (groups.count("share 0") ? groups.at("share 0").members : 0));
  printf("  per alloc with carried credit: worst %s, %d allocs off by more than 2%%\n", worst_credit.c_str(),
         credit_bad);
  if (min_share >= 0) {
    printf("  per alloc held to the rule: worst %s, %d of %d allocs off by more than 2%%\n", worst_held.c_str(),
           held_bad, held);
  }
  for (const auto& entry : groups) {
    const GroupFigures& group = entry.second;
    if (group.ratio_sum == 0) {
      printf("    %s: %d allocs, largest average %.4f words\n", entry.first.c_str(), group.members, group.largest);
      continue;
    }
    printf("    %s: %d allocs, average/share min %.4f mean %.4f max %.4f, %d off by more than 2%% (%d with credit)\n",
           entry.first.c_str(), group.members, group.ratio_min, group.ratio_sum / group.members, group.ratio_max,
           group.off, group.off_credit);
  }
  if (deviation > 0.02 * tally.fill_capacity) bad++;
  bad += held_bad;
  return bad;
}

// Check the totals over the jobs against water-filling: each member's total grant and each fill
// class's total within 2% of its water-filling total, or within one word when that is more. Returns
// the number of totals outside.
inline int check_totals(const FairnessTally& tally) {
  const double jobs = tally.jobs;
  int outside = 0;
  int members = 0;
  double worst_rel = 0, worst_words = 0, worst_ratio = 0;
  std::string worst = "none";
  std::map<int, double> class_granted, class_share;
  for (const auto& entry : tally.share) {
    const uint16_t index = entry.first;
    const double target = entry.second * jobs;
    const double granted = tally.granted.count(index) ? tally.granted.at(index) : 0.0;
    const double err = std::fabs(granted - target);
    const double allowed = std::max(0.02 * target, 1.0);
    const int klass = tally.fill_class.count(index) ? tally.fill_class.at(index) : 0;
    class_granted[klass] += granted;
    class_share[klass] += target;
    members++;
    if (err > allowed) outside++;
    if (target > 0) worst_rel = std::max(worst_rel, err / target);
    worst_words = std::max(worst_words, err);
    if (err / allowed > worst_ratio) {
      worst_ratio = err / allowed;
      char text[200];
      snprintf(text, sizeof text, "alloc %u granted %.0f of %.2f words (%.2f%%, %.2f words)", index, granted,
               target, target > 0 ? 100.0 * err / target : 0.0, err);
      worst = text;
    }
  }
  printf("  totals over %d jobs: worst %.3f%% and %.2f words off, closest to its allowance %s, %d of %d allocs "
         "outside\n",
         tally.jobs, 100.0 * worst_rel, worst_words, worst.c_str(), outside, members);
  for (const auto& entry : class_share) {
    const double target = entry.second;
    const double err = std::fabs(class_granted[entry.first] - target);
    const bool off = err > std::max(0.02 * target, 1.0);
    outside += off;
    printf("  %s class total: granted %.0f of %.2f words (%.3f%%, %.2f words)%s\n",
           entry.first == 2 ? "best-effort" : "non-assured", class_granted[entry.first], target,
           target > 0 ? 100.0 * err / target : 0.0, err, off ? ", outside" : "");
  }
  return outside;
}

}  // namespace gd
