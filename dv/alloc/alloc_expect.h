// Expected fills of an allocation job

#pragma once

#include <algorithm>
#include <cassert>
#include <cstdint>
#include <vector>

#include "gd_model.h"

namespace gd {

// The fill rules here follow the specification's Fills section as it stands, with the level
// searched for the whole capacity and the spare words dealt by credit rank. The reference model
// still holds the earlier rules, so the bench takes the job structure, the capacities and the
// packing inputs from the model and forms the fill grants and credits itself.

inline unsigned msb_index(uint64_t value) { return 63u - unsigned(__builtin_clzll(value)); }

inline int credit_value(uint16_t pattern) {
  const int raw = int(pattern & kCreditMax);
  return raw >= int(1u << (kCreditBits - 1)) ? raw - int(1u << kCreditBits) : raw;
}

inline uint16_t credit_pattern(int value) {
  const int low = -int(1u << (kCreditBits - 1));
  const int high = int(1u << (kCreditBits - 1)) - 1;
  return uint16_t(std::min(std::max(value, low), high) & int(kCreditMax));
}

// Lower edge of a level bin, 2^e + m 2^(e-1)
inline uint64_t level_bin_edge(int bin) {
  const unsigned e = unsigned(bin + 8) >> 1;
  const unsigned m = unsigned(bin + 8) & 1;
  return (uint64_t(1) << e) + (uint64_t(m) << (e - 1));
}

// Find Wsat and Fabove for a capacity, recording the bin and sub-bin found
inline void search_level(const std::vector<FillMember>& members, uint64_t cap, FillResult& result) {
  const size_t count = members.size();
  std::vector<uint64_t> scaled(count);
  std::vector<int> bin(count);
  std::vector<uint64_t> bin_want(64, 0), bin_weight(64, 0);
  uint64_t total_weight = 0;
  for (size_t i = 0; i < count; i++) {
    scaled[i] = uint64_t(members[i].want) * members[i].recip;
    const unsigned e = msb_index(scaled[i]);
    bin[i] = std::min<int>(63, int(2 * e) - 8 + int((scaled[i] >> (e - 1)) & 1));
    bin_want[bin[i]] += members[i].want;
    bin_weight[bin[i]] += members[i].weight;
    total_weight += members[i].weight;
  }

  // Highest bin, then sub-bin, whose level sum fits
  uint64_t below_want = 0, below_weight = 0;
  result.wsat = 0;
  result.fabove = total_weight;
  for (int b = 0; b < 64; b++) {
    const uint64_t above = total_weight - below_weight;
    if (below_want + ((level_bin_edge(b) * above) >> 17) <= cap) {
      result.bin = b;
      result.wsat = below_want;
      result.fabove = above;
    }
    below_want += bin_want[b];
    below_weight += bin_weight[b];
  }
  if (result.bin < 10) return;
  const unsigned e = unsigned(result.bin + 8) >> 1;
  const uint64_t edge = level_bin_edge(result.bin);
  std::vector<uint64_t> sub_want(64, 0), sub_weight(64, 0);
  for (size_t i = 0; i < count; i++) {
    if (bin[i] != result.bin) continue;
    const uint64_t k = (scaled[i] - edge) >> (e - 7);
    assert(k < 64);
    sub_want[k] += members[i].want;
    sub_weight[k] += members[i].weight;
  }
  uint64_t want_at = result.wsat, weight_at = result.fabove;
  for (int k = 0; k < 64; k++) {
    if (want_at + (((edge + (uint64_t(k) << (e - 7))) * weight_at) >> 17) <= cap) {
      result.sub_bin = k;
      result.wsat = want_at;
      result.fabove = weight_at;
    }
    want_at += sub_want[k];
    weight_at -= sub_weight[k];
  }
  assert(result.sub_bin >= 0);
}

// Level with 16 fraction bits for a room over a weight, kept to 16 significant bits
inline void form_level(uint64_t room, uint64_t weight, FillResult& result) {
  const unsigned z = msb_index(weight);
  const uint64_t recip = (uint64_t(1) << (z + 17)) / weight;
  result.level16 = uint64_t((unsigned __int128)room * recip >> (z + 1));
  result.level_shift = result.level16 ? std::max(0, int(msb_index(result.level16)) + 1 - 16) : 0;
  result.level_m = result.level16 >> result.level_shift;
}

// Share of a member at the level of a result, with 16 fraction bits
inline uint64_t level_share(const FillResult& result, uint8_t weight) {
  return (result.level_m * weight) << result.level_shift;
}

// One fill, members in work-list order
inline FillResult expect_fill(const std::vector<FillMember>& members, uint64_t cap) {
  FillResult result;
  const size_t count = members.size();
  result.grant.assign(count, 0);
  result.credit.assign(count, 0);
  result.level_capacity = cap;
  uint64_t want_sum = 0;
  for (const FillMember& member : members) want_sum += member.want;
  auto all_fit = [&]() {
    result.all_fit = true;
    for (size_t i = 0; i < count; i++) result.grant[i] = members[i].want;
    result.total = want_sum;
    return result;
  };
  if (want_sum <= cap) return all_fit();
  search_level(members, cap, result);
  if (result.fabove == 0) return all_fit();

  // First level, then the second without the members that the first one fills
  form_level(cap - result.wsat, result.fabove, result);
  uint64_t full_want = 0, open_weight = 0;
  for (const FillMember& member : members) {
    if (member.want <= level_share(result, member.weight) >> 16) {
      full_want += member.want;
    } else {
      open_weight += member.weight;
    }
  }
  assert(full_want <= cap && open_weight > 0);
  form_level(cap - full_want, open_weight, result);

  // Floor pass
  std::vector<uint64_t> whole(count), fraction(count);
  std::vector<int> rank(count, -1);
  uint64_t floor_sum = 0;
  uint64_t ranked[4] = {0, 0, 0, 0};
  for (size_t i = 0; i < count; i++) {
    const uint64_t share = level_share(result, members[i].weight);
    whole[i] = share >> 16;
    fraction[i] = (share >> 8) & 255;
    if (members[i].want <= whole[i]) {
      floor_sum += members[i].want;
      continue;
    }
    floor_sum += whole[i];
    const int credit = credit_value(members[i].credit);
    const int owed = credit + int(fraction[i]);
    rank[i] = credit >= 128 ? 0 : owed >= 128 ? 1 : owed >= 0 ? 2 : 3;
    ranked[rank[i]]++;
  }
  assert(floor_sum <= cap);

  // Deal the spare words by rank, then grant in work-list order
  uint64_t spare = cap - floor_sum;
  uint64_t left[4];
  for (int r = 0; r < 3; r++) {
    left[r] = std::min(spare, ranked[r]);
    spare -= left[r];
  }
  left[3] = spare;
  for (size_t i = 0; i < count; i++) {
    if (rank[i] < 0) {
      result.grant[i] = members[i].want;
      result.credit[i] = 0;
    } else {
      const bool take = left[rank[i]] > 0;
      if (take) left[rank[i]]--;
      result.grant[i] = uint32_t(whole[i] + take);
      result.credit[i] = credit_pattern(credit_value(members[i].credit) + int(fraction[i]) - (take ? 256 : 0));
    }
    result.total += result.grant[i];
  }
  return result;
}

// One allocation job: structure, capacities and summary from the model, fills from the rules above
inline AllocResult expect_job(const std::vector<GatherItem>& lane0, const std::vector<GatherItem>& lane1,
                              const JobParams& params) {
  AllocResult result = alloc_job(lane0, lane1, params);
  result.carried = CarriedFractions();
  const PortCfg& cfg = params.cfg;
  const size_t count = result.records.size();
  std::vector<const GatherItem*> items(count);
  std::vector<ItemParts> parts(count);
  for (size_t i = 0; i < count; i++) {
    items[i] = &(result.lane[i] ? lane1 : lane0)[size_t(result.step[i])];
    SlaEntry sla;
    sla.fixed = items[i]->fixed;
    sla.assured = items[i]->assured;
    sla.maximum = items[i]->maximum;
    sla.elig = items[i]->elig;
    parts[i] = item_parts(items[i]->demand, sla, items[i]->poll_pending, cfg.poll_size);
  }
  result.fill_wire.assign(count, 0);
  for (int elig = 1; elig <= 2; elig++) {
    std::vector<FillMember> members;
    std::vector<size_t> where;
    for (size_t i = 0; i < count; i++) {
      if (items[i]->elig != elig || parts[i].fill_want == 0) continue;
      FillMember member;
      member.want = wire_words(parts[i].fill_want, cfg.profile[items[i]->profile].fec);
      member.weight = items[i]->weight;
      member.recip = items[i]->recip;
      member.credit = items[i]->credit;
      member.pipeline = result.lane[i];
      members.push_back(member);
      where.push_back(i);
    }
    const uint64_t cap = elig == 1 ? result.cap_non_assured : result.cap_best_effort;
    FillResult fill = expect_fill(members, cap);
    for (size_t m = 0; m < where.size(); m++) {
      GrantRec& rec = result.records[where[m]];
      result.fill_wire[where[m]] = fill.grant[m];
      rec.payload = parts[where[m]].fixed + parts[where[m]].assured + parts[where[m]].poll +
                    payload_words(fill.grant[m], cfg.profile[items[where[m]]->profile].fec);
      rec.credit = fill.credit[m];
      rec.credit_write = true;
    }
    if (elig == 1) {
      result.used_non_assured = fill.total;
      result.cap_best_effort = cap - fill.total;
      result.fill_na = fill;
    } else {
      result.used_best_effort = fill.total;
      result.fill_be = fill;
    }
  }
  return result;
}

}  // namespace gd
