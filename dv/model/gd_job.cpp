// Allocation job, packing and word conversions

#include <algorithm>
#include <cassert>
#include <cstdio>
#include <map>

#include "gd_model.h"

namespace gd {

namespace {

uint64_t ceil_div(uint64_t value, uint64_t divisor) { return (value + divisor - 1) / divisor; }

unsigned floor_log2(uint64_t value) {
  unsigned result = 0;
  while (value >>= 1) result++;
  return result;
}

unsigned bit_length(uint64_t value) {
  unsigned result = 0;
  while (value) {
    result++;
    value >>= 1;
  }
  return result;
}

// Level with kLevelFractionBits fraction bits for x words over the weight f
uint64_t level_of(uint64_t x, uint64_t f) {
  const unsigned z = floor_log2(f);
  const uint64_t r = (uint64_t(1) << (z + 17)) / f;
  return uint64_t(((unsigned __int128)(x)*r << (kLevelFractionBits - 16)) >> (z + 1));
}

// Shift that keeps a level to 16 significant bits
unsigned level_shift_of(uint64_t level) { return bit_length(level) > 16 ? bit_length(level) - 16 : 0; }

uint64_t bin_edge(int bin) {
  const unsigned e = (bin + 8) >> 1;
  const unsigned m = (bin + 8) & 1;
  return (uint64_t(1) << e) + (uint64_t(m) << (e - 1));
}

}  // namespace

// Word conversions
uint32_t wire_words(uint32_t payload, bool fec) {
  if (!fec) return payload;
  return payload + 8 * uint32_t(ceil_div(payload, 54));
}

uint32_t payload_words(int64_t wire, bool fec) {
  if (wire <= 0) return 0;
  if (!fec) return uint32_t(wire);
  const int64_t result = wire - 8 * int64_t(ceil_div(uint64_t(wire), 62));
  return result > 0 ? uint32_t(result) : 0;
}

uint32_t recip_of(unsigned weight) { return weight ? (1u << 17) / weight : 0; }

unsigned bit_reverse(unsigned value, unsigned bits) {
  unsigned result = 0;
  for (unsigned i = 0; i < bits; i++) result |= ((value >> i) & 1u) << (bits - 1 - i);
  return result;
}

// Signed fill credit held as its 10-bit pattern
int credit_value(uint16_t pattern) {
  const int value = int(pattern & kCreditMask);
  return value > kCreditMax ? value - int(kCreditMask) - 1 : value;
}

uint16_t credit_pattern(int value) { return uint16_t(value & int(kCreditMask)); }

int clamp_credit(int value) { return std::min(std::max(value, kCreditMin), kCreditMax); }

// Port configuration helpers
int PortCfg::frames() const {
  if (cycle_len == 1) return 2;
  if (cycle_len == 2) return 4;
  return 1;
}

uint32_t PortCfg::frame_words() const {
  if (rate == 2) return kFrameWords10G;
  if (rate == 1) return kFrameWords2G5;
  return 0;
}

uint32_t PortCfg::overhead(int profile_index) const {
  if (profile_index < 0 || profile_index >= kNumProfiles) return 0;
  return uint32_t(profile[profile_index].guard) + profile[profile_index].preamble;
}

uint32_t PortCfg::spare() const {
  uint32_t result = 0;
  for (const Profile& prof : profile) {
    result = std::max(result, uint32_t(prof.guard) + prof.preamble + (prof.fec ? 16u : 0u));
  }
  return result;
}

static bool profile_fec(const PortCfg& cfg, int profile_index) {
  return profile_index >= 0 && profile_index < kNumProfiles && cfg.profile[profile_index].fec;
}

// Table entry formats
SlaEntry SlaEntry::decode(const uint32_t words[4]) {
  SlaEntry entry;
  entry.alloc_id = words[0] & 0x3FFF;
  entry.onu = (words[0] >> 16) & 0xFF;
  entry.valid = (words[0] >> 24) & 1;
  entry.elig = (words[0] >> 25) & 3;
  entry.est_mode = (words[0] >> 27) & 1;
  entry.timing = (words[0] >> 28) & 3;
  entry.fixed = words[1] & 0x3FFFF;
  entry.weight = (words[1] >> 24) & 0xFF;
  entry.assured = words[2] & 0x3FFFF;
  entry.maximum = words[3] & 0x3FFFF;
  return entry;
}

void SlaEntry::encode(uint32_t words[4]) const {
  words[0] = (alloc_id & 0x3FFFu) | (uint32_t(onu) << 16) | (uint32_t(valid) << 24) |
             (uint32_t(elig & 3) << 25) | (uint32_t(est_mode & 1) << 27) | (uint32_t(timing & 3) << 28);
  words[1] = (fixed & 0x3FFFF) | (uint32_t(weight) << 24);
  words[2] = assured & 0x3FFFF;
  words[3] = maximum & 0x3FFFF;
}

OnuEntry OnuEntry::decode(const uint32_t words[4]) {
  OnuEntry entry;
  entry.valid = words[0] & 1;
  entry.profile = (words[0] >> 1) & 3;
  entry.calendar = (words[0] >> 3) & 1;
  entry.report_alloc = (words[0] >> 8) & 0x3FF;
  entry.doze_frames = words[1] & 0xFFFF;
  entry.sleep_frames = words[1] >> 16;
  entry.aware_frames = words[2] & 0xFFFF;
  return entry;
}

void OnuEntry::encode(uint32_t words[4]) const {
  words[0] = uint32_t(valid) | (uint32_t(profile & 3) << 1) | (uint32_t(calendar) << 3) |
             (uint32_t(report_alloc & 0x3FF) << 8);
  words[1] = doze_frames | (uint32_t(sleep_frames) << 16);
  words[2] = aware_frames;
  words[3] = 0;
}

CalEntry CalEntry::decode(const uint32_t words[4]) {
  CalEntry entry;
  entry.alloc = words[0] & 0x3FF;
  entry.valid = (words[0] >> 16) & 1;
  entry.interval = (words[0] >> 24) & 7;
  entry.fixed_size = words[1] & 0xFFFF;
  entry.phase = (words[1] >> 16) & 0xF;
  entry.default_size = words[2] & 0xFFFF;
  entry.max_size = words[2] >> 16;
  return entry;
}

void CalEntry::encode(uint32_t words[4]) const {
  words[0] = (alloc & 0x3FFu) | (uint32_t(valid) << 16) | (uint32_t(interval & 7) << 24);
  words[1] = fixed_size | (uint32_t(phase & 0xF) << 16);
  words[2] = default_size | (uint32_t(max_size) << 16);
  words[3] = 0;
}

// History reads
uint32_t EstEntry::granted(uint8_t frame) const {
  if (uint8_t(hist_last - frame) < 8) return hist[frame & 7];
  return 0;
}

uint32_t EstEntry::inflight(uint8_t frame) const {
  uint32_t sum = 0;
  for (unsigned slot = 0; slot < 8; slot++) {
    const uint8_t fr = uint8_t(hist_last - ((hist_last - slot) & 7));
    const uint8_t age = uint8_t(fr - frame);
    if (age >= 1 && age <= 127) sum += hist[slot];
  }
  return sum;
}

// Records and descriptors
bool GrantRec::operator==(const GrantRec& other) const {
  return index == other.index && gen == other.gen && onu == other.onu && profile == other.profile &&
         payload == other.payload && credit == other.credit && credit_write == other.credit_write;
}

std::string GrantRec::str() const {
  char text[160];
  snprintf(text, sizeof text, "index=%u gen=%u onu=%u profile=%u payload=%u credit=%u credit_write=%u",
           index, gen, onu, profile, payload, credit, unsigned(credit_write));
  return text;
}

bool JobSummary::operator==(const JobSummary& other) const {
  return capacity == other.capacity && guaranteed == other.guaranteed && overcommit == other.overcommit;
}

std::string JobSummary::str() const {
  char text[96];
  snprintf(text, sizeof text, "capacity=%u guaranteed=%u overcommit=%u", capacity, guaranteed,
           unsigned(overcommit));
  return text;
}

uint64_t GrantDesc::encode() const {
  return (uint64_t(kDescGrant) << 60) | (uint64_t(kind & 3) << 58) | (uint64_t(profile & 3) << 56) |
         (uint64_t(burst_first) << 55) | (uint64_t(report_request) << 54) |
         (uint64_t(tag & 0x3FFF) << 40) | (uint64_t(onu) << 32) | (uint64_t(start) << 16) | size;
}

GrantDesc GrantDesc::decode(uint64_t beat) {
  GrantDesc desc;
  desc.kind = (beat >> 58) & 3;
  desc.profile = (beat >> 56) & 3;
  desc.burst_first = (beat >> 55) & 1;
  desc.report_request = (beat >> 54) & 1;
  desc.tag = (beat >> 40) & 0x3FFF;
  desc.onu = (beat >> 32) & 0xFF;
  desc.start = (beat >> 16) & 0xFFFF;
  desc.size = beat & 0xFFFF;
  return desc;
}

std::string GrantDesc::str() const {
  char text[160];
  snprintf(text, sizeof text, "kind=%u profile=%u first=%u rr=%u tag=%u.%u onu=%u start=%u size=%u", kind,
           profile, unsigned(burst_first), unsigned(report_request), tag >> 10, tag & 0x3FF, onu, start,
           size);
  return text;
}

uint64_t encode_map_header(int port, uint16_t frame, uint16_t grant_count) {
  return (uint64_t(kDescMapHeader) << 60) | (uint64_t(port & 3) << 58) | (uint64_t(frame) << 40) |
         (uint64_t(grant_count) << 24);
}

uint64_t encode_map_truncated(int port, uint16_t frame, uint16_t grants_sent, uint16_t maps_missed,
                              bool no_job) {
  return (uint64_t(kDescTruncated) << 60) | (uint64_t(port & 3) << 58) | (uint64_t(frame) << 40) |
         (uint64_t(grants_sent) << 24) | (uint64_t(no_job) << 16) | maps_missed;
}

// Grant parts of one entry
ItemParts item_parts(uint32_t demand, const SlaEntry& sla, bool poll_pending, uint8_t poll_size) {
  ItemParts parts;
  const int64_t d = demand;
  parts.fixed = sla.fixed;
  parts.assured = uint32_t(std::min<int64_t>(std::max<int64_t>(d - parts.fixed, 0), sla.assured));
  if (sla.elig != 0) {
    const int64_t room = std::max<int64_t>(int64_t(sla.maximum) - sla.fixed - sla.assured, 0);
    parts.fill_want =
        uint32_t(std::min<int64_t>(std::max<int64_t>(d - parts.fixed - parts.assured, 0), room));
  }
  if (poll_pending && parts.fixed + parts.assured + parts.fill_want == 0) {
    parts.poll = std::min<uint32_t>(poll_size, sla.maximum);
  }
  return parts;
}

// One fill
FillResult run_fill(const std::vector<FillMember>& members, uint64_t capacity) {
  FillResult result;
  const size_t count = members.size();
  result.grant.assign(count, 0);
  result.credit.assign(count, 0);
  result.rank.assign(count, -1);

  // Take every want when they fit
  uint64_t want_sum = 0;
  for (const FillMember& member : members) want_sum += member.want;
  if (want_sum <= capacity) {
    result.all_fit = true;
    for (size_t i = 0; i < count; i++) result.grant[i] = members[i].want;
    result.total = want_sum;
    return result;
  }

  // Search the level for the whole capacity
  const uint64_t level_capacity = capacity;
  result.level_capacity = level_capacity;
  // Build the histogram
  std::vector<uint64_t> level(count);
  std::vector<int> bin(count);
  uint64_t hw[64] = {};
  uint64_t hf[64] = {};
  uint64_t ftot = 0;
  for (size_t i = 0; i < count; i++) {
    level[i] = uint64_t(members[i].want) * members[i].recip;
    assert(level[i] >= 514);
    const unsigned e = floor_log2(level[i]);
    const unsigned m = (level[i] >> (e - 1)) & 1;
    bin[i] = std::min<int>(63, int(2 * e) - 8 + int(m));
    hw[bin[i]] += members[i].want;
    hf[bin[i]] += members[i].weight;
    ftot += members[i].weight;
  }

  // Scan the bins
  int best = -1;
  uint64_t best_wb = 0;
  uint64_t best_fa = 0;
  uint64_t wb = 0;
  uint64_t fbelow = 0;
  for (int b = 0; b < 64; b++) {
    const uint64_t fa = ftot - fbelow;
    const uint64_t s = wb + ((bin_edge(b) * fa) >> 17);
    if (s <= level_capacity) {
      best = b;
      best_wb = wb;
      best_fa = fa;
    }
    wb += hw[b];
    fbelow += hf[b];
  }
  result.bin = best;

  uint64_t wsat = 0;
  uint64_t fabove = ftot;
  if (best >= 0 && best < 10) {
    wsat = best_wb;
    fabove = best_fa;
  } else if (best >= 10) {
    // Refine inside the chosen bin
    const unsigned e = (best + 8) >> 1;
    const uint64_t edge = bin_edge(best);
    uint64_t sw[64] = {};
    uint64_t sf[64] = {};
    for (size_t i = 0; i < count; i++) {
      if (bin[i] != best) continue;
      uint64_t k = (level[i] - edge) >> (e - 7);
      assert(k < 64);
      if (k > 63) k = 63;
      sw[k] += members[i].want;
      sf[k] += members[i].weight;
    }
    int best_k = -1;
    uint64_t ws = best_wb;
    uint64_t fs = best_fa;
    for (int k = 0; k < 64; k++) {
      const uint64_t s = ws + (((edge + (uint64_t(k) << (e - 7))) * fs) >> 17);
      if (s <= level_capacity) {
        best_k = k;
        wsat = ws;
        fabove = fs;
      }
      ws += sw[k];
      fs -= sf[k];
    }
    assert(best_k >= 0);
    result.sub_bin = best_k;
  }
  result.wsat = wsat;
  result.fabove = fabove;

  // Grant everything when no weight is left above the level
  if (fabove == 0) {
    result.all_fit = true;
    for (size_t i = 0; i < count; i++) result.grant[i] = members[i].want;
    result.total = want_sum;
    return result;
  }

  // Form the first level, then the second level without the members that the first one fills
  uint64_t level_fine = level_of(level_capacity - wsat, fabove);
  unsigned q = level_shift_of(level_fine);
  uint64_t lm = level_fine >> q;
  result.first_level_m = lm;
  result.first_level_shift = q;
  uint64_t wfull = 0;
  uint64_t fopen = 0;
  for (const FillMember& member : members) {
    if (member.want <= ((lm * member.weight) << q) >> kLevelFractionBits) {
      wfull += member.want;
    } else {
      fopen += member.weight;
    }
  }
  assert(fopen > 0 && wfull <= capacity);
  result.wfull = wfull;
  result.fopen = fopen;
  level_fine = level_of(capacity - wfull, fopen);
  q = level_shift_of(level_fine);
  lm = level_fine >> q;
  result.level_fine = level_fine;
  result.level_m = lm;
  result.level_shift = q;

  // Floor pass: floor grants and open members by rank
  std::vector<uint64_t> floor_grant(count);
  std::vector<uint64_t> fraction(count);
  uint64_t floor_sum = 0;
  int64_t highest[2] = {-1, -1};
  result.late_member.assign(count, false);
  for (size_t i = 0; i < count; i++) {
    const FillMember& member = members[i];
    const uint64_t s = (lm * member.weight) << q;
    const uint64_t fl = s >> kLevelFractionBits;
    fraction[i] = (s >> (kLevelFractionBits - 8)) & 255;
    if (member.want <= fl) {
      floor_grant[i] = member.want;
    } else {
      floor_grant[i] = fl;
      const int owed = credit_value(member.credit) + int(fraction[i]);
      int rank = 0;
      while (rank < kRanks - 1 && owed < kRankOwed[rank]) rank++;
      result.rank[i] = rank;
      result.open[rank]++;
      if (rank < kRanks - 1 && int64_t(member.position) < highest[member.lane]) {
        result.late_member[i] = true;
        result.late[rank]++;
      }
      highest[member.lane] = std::max(highest[member.lane], int64_t(member.position));
    }
    floor_sum += floor_grant[i];
  }
  assert(floor_sum <= capacity);
  result.floor_total = floor_sum;

  // Deal the spare budget to the ranks in order, the last rank taking the rest
  const uint64_t budget = capacity - floor_sum;
  uint64_t left[kRanks];
  uint64_t early_left[kRanks];
  uint64_t dealt = 0;
  for (int r = 0; r < kRanks; r++) {
    left[r] = r == kRanks - 1 ? budget - dealt : std::min<uint64_t>(budget - dealt, result.open[r]);
    dealt += left[r];
    result.rank_budget[r] = left[r];
    early_left[r] = left[r] - std::min<uint64_t>(left[r], result.late[r]);
  }
  result.budget = budget;

  // Grant pass in step order, late members first in each rank's budget
  for (size_t i = 0; i < count; i++) {
    const FillMember& member = members[i];
    const int rank = result.rank[i];
    if (rank < 0) {
      result.grant[i] = member.want;
      result.credit[i] = 0;
    } else if (result.late_member[i] ? left[rank] > 0 : early_left[rank] > 0) {
      if (!result.late_member[i]) early_left[rank]--;
      left[rank]--;
      result.grant[i] = uint32_t(floor_grant[i] + 1);
      result.credit[i] = credit_pattern(clamp_credit(credit_value(member.credit) + int(fraction[i]) - 256));
    } else {
      result.grant[i] = uint32_t(floor_grant[i]);
      result.credit[i] = credit_pattern(clamp_credit(credit_value(member.credit) + int(fraction[i])));
    }
    result.total += result.grant[i];
  }
  return result;
}

// Work-list order
void worklist_order(const std::vector<GatherItem>& items, int num_allocs, uint32_t k,
                    std::vector<GatherItem>& lane0, std::vector<GatherItem>& lane1) {
  const unsigned half = unsigned(num_allocs) / 2;
  const unsigned bits = floor_log2(half);
  const unsigned rot = bit_reverse(k % half, bits);
  lane0.clear();
  lane1.clear();
  for (const GatherItem& item : items) (item.index & 1 ? lane1 : lane0).push_back(item);
  auto key = [&](const GatherItem& item) { return ((item.index >> 1) - rot + half) % half; };
  auto order = [&](const GatherItem& a, const GatherItem& b) { return key(a) < key(b); };
  std::stable_sort(lane0.begin(), lane0.end(), order);
  std::stable_sort(lane1.begin(), lane1.end(), order);
}

// One allocation job
AllocResult alloc_job(const std::vector<GatherItem>& lane0, const std::vector<GatherItem>& lane1,
                      const JobParams& params) {
  AllocResult result;
  const PortCfg& cfg = params.cfg;
  const int frames = cfg.frames();
  const uint32_t frame_len = cfg.frame_words();

  // Put the items in step order
  std::vector<const GatherItem*> items;
  const size_t steps = std::max(lane0.size(), lane1.size());
  for (size_t s = 0; s < steps; s++) {
    for (int lane = 0; lane < 2; lane++) {
      const std::vector<GatherItem>& list = lane ? lane1 : lane0;
      if (s >= list.size()) continue;
      items.push_back(&list[s]);
      result.lane.push_back(lane);
      result.step.push_back(int(s));
    }
  }

  // Form the parts
  std::vector<ItemParts> parts(items.size());
  bool onu_set[kMaxOnus] = {};
  uint64_t oh_sum = 0;
  uint64_t guaranteed = 0;
  for (size_t i = 0; i < items.size(); i++) {
    const GatherItem& item = *items[i];
    SlaEntry sla;
    sla.fixed = item.fixed;
    sla.assured = item.assured;
    sla.maximum = item.maximum;
    sla.elig = item.elig;
    parts[i] = item_parts(item.demand, sla, item.poll_pending, cfg.poll_size);
    if (!parts[i].is_work()) continue;
    const bool fec = profile_fec(cfg, item.profile);
    guaranteed += wire_words(parts[i].fixed, fec) + wire_words(parts[i].assured, fec) +
                  wire_words(parts[i].poll, fec);
    if (!onu_set[item.onu]) {
      onu_set[item.onu] = true;
      oh_sum += cfg.overhead(item.profile);
    }
  }

  // Capacity of the cycle
  int64_t room = 0;
  for (int k = 0; k < frames; k++) room += int64_t(frame_len) - params.dyn_start[k];
  room -= int64_t(oh_sum) + int64_t(frames - 1) * cfg.spare();
  const uint64_t capacity = room > 0 ? uint64_t(room) : 0;
  const bool overcommit = guaranteed > capacity;
  result.capacity = capacity;
  result.guaranteed = guaranteed;
  result.summary.capacity = uint32_t(std::min<uint64_t>(capacity, (1u << 20) - 1));
  result.summary.guaranteed = uint32_t(std::min<uint64_t>(guaranteed, (1u << 20) - 1));
  result.summary.overcommit = overcommit;
  result.cap_non_assured = overcommit ? 0 : capacity - guaranteed;

  // Run both fills
  result.fill_wire.assign(items.size(), 0);
  std::vector<uint16_t> new_credit(items.size(), 0);
  std::vector<bool> member_of_fill(items.size(), false);
  for (int elig = 1; elig <= 2; elig++) {
    std::vector<FillMember> members;
    std::vector<size_t> where;
    for (size_t i = 0; i < items.size(); i++) {
      if (items[i]->elig != elig || parts[i].fill_want == 0) continue;
      FillMember member;
      member.want = wire_words(parts[i].fill_want, profile_fec(cfg, items[i]->profile));
      member.weight = items[i]->weight;
      member.recip = items[i]->recip;
      member.credit = items[i]->credit;
      member.lane = result.lane[i];
      member.position = items[i]->index >> 1;
      members.push_back(member);
      where.push_back(i);
    }
    const uint64_t fill_capacity = elig == 1 ? result.cap_non_assured : result.cap_best_effort;
    FillResult fill = run_fill(members, fill_capacity);
    for (size_t m = 0; m < where.size(); m++) {
      result.fill_wire[where[m]] = fill.grant[m];
      new_credit[where[m]] = fill.credit[m];
      member_of_fill[where[m]] = true;
    }
    if (elig == 1) {
      result.used_non_assured = fill.total;
      result.cap_best_effort = fill_capacity - fill.total;
      result.fill_na = fill;
    } else {
      result.used_best_effort = fill.total;
      result.fill_be = fill;
    }
  }

  // Emit the grant records
  for (size_t i = 0; i < items.size(); i++) {
    const GatherItem& item = *items[i];
    GrantRec rec;
    rec.index = item.index;
    rec.gen = item.gen;
    rec.onu = item.onu;
    rec.profile = item.profile;
    rec.fill = payload_words(result.fill_wire[i], profile_fec(cfg, item.profile));
    rec.payload = parts[i].fixed + parts[i].assured + parts[i].poll + rec.fill;
    rec.credit = member_of_fill[i] ? new_credit[i] : item.credit;
    rec.credit_write = member_of_fill[i];
    result.records.push_back(rec);
  }
  return result;
}

// Grouping, placement and write-back
PackResult pack(const std::vector<GrantRec>& records, const PackParams& params) {
  PackResult result;
  const PortCfg& cfg = params.cfg;
  const int frames = cfg.frames();
  const int64_t frame_len = cfg.frame_words();
  const unsigned onu_bits = floor_log2(unsigned(params.num_onus));
  const unsigned q = bit_reverse(params.k % unsigned(params.num_onus), onu_bits);

  // Group by ONU in rotated order
  std::map<unsigned, std::vector<size_t>> groups;
  for (size_t i = 0; i < records.size(); i++) {
    if (records[i].payload == 0) continue;
    const unsigned key = (records[i].onu - q + unsigned(params.num_onus)) % unsigned(params.num_onus);
    groups[key].push_back(i);
  }

  // Place the bursts
  std::vector<std::array<uint32_t, kMaxCycleFrames>> placed(records.size());
  std::vector<bool> lost(records.size(), false);
  for (auto& row : placed) row.fill(0);
  int k = 0;
  int64_t pos = params.dyn_start[0];
  for (auto& group : groups) {
    const std::vector<size_t>& list = group.second;
    size_t ri = 0;
    uint32_t left = list.empty() ? 0 : records[list[0]].payload;
    while (ri < list.size()) {
      const GrantRec& head = records[list[ri]];
      const bool fec = profile_fec(cfg, head.profile);
      const int64_t oh = cfg.overhead(head.profile);

      // Open a burst
      while (k < frames && payload_words(frame_len - pos - oh, fec) == 0) {
        k++;
        if (k < frames) pos = params.dyn_start[k];
      }
      if (k >= frames) {
        for (size_t j = ri; j < list.size(); j++) lost[list[j]] = true;
        break;
      }

      // Place records into the burst
      int64_t cur = pos + oh;
      bool first = true;
      bool cut = false;
      while (ri < list.size()) {
        const GrantRec& rec = records[list[ri]];
        const int64_t need = wire_words(left, fec);
        GrantDesc desc;
        desc.kind = 0;
        desc.profile = rec.profile;
        desc.report_request = true;
        desc.tag = uint16_t((rec.gen & 0xF) << 10 | (rec.index & 0x3FF));
        desc.onu = rec.onu;
        desc.start = uint16_t(cur);
        GrantOrigin origin;
        origin.index = rec.index;
        origin.offset = rec.payload - left;
        origin.payload = rec.payload;
        origin.fill = rec.fill;
        if (cur + need <= frame_len) {
          desc.size = uint16_t(left);
          desc.burst_first = first;
          result.frame_grants[k].push_back(desc);
          result.frame_origins[k].push_back(origin);
          placed[list[ri]][k] += left;
          cur += need;
          first = false;
          ri++;
          if (ri < list.size()) left = records[list[ri]].payload;
        } else {
          const uint32_t piece = payload_words(frame_len - cur, fec);
          if (piece) {
            desc.size = uint16_t(piece);
            desc.burst_first = first;
            result.frame_grants[k].push_back(desc);
            result.frame_origins[k].push_back(origin);
            placed[list[ri]][k] += piece;
            left -= piece;
          }
          cut = true;
          break;
        }
      }
      if (cut) {
        k++;
        if (k < frames) pos = params.dyn_start[k];
      } else {
        pos = cur;
      }
    }
    if (k >= frames) {
      for (size_t j = 0; j < list.size(); j++) {
        uint32_t sum = 0;
        for (int f = 0; f < kMaxCycleFrames; f++) sum += placed[list[j]][f];
        if (sum < records[list[j]].payload) lost[list[j]] = true;
      }
    }
  }

  // Count the shortened allocs
  for (size_t i = 0; i < records.size(); i++) {
    if (lost[i]) result.shortened.push_back(records[i].index);
  }

  // Form the write-backs
  for (size_t i = 0; i < records.size(); i++) {
    if (records[i].payload == 0 && !records[i].credit_write) continue;
    HistWb wb;
    wb.index = records[i].index;
    wb.first_frame = params.first_frame;
    wb.cycle_len = cfg.cycle_len;
    for (int f = 0; f < kMaxCycleFrames; f++) wb.packed_words[f] = uint16_t(placed[i][f]);
    wb.credit = records[i].credit;
    wb.credit_write = records[i].credit_write;
    result.writebacks.push_back(wb);
  }
  return result;
}

// Write-back into the est entry
void apply_writeback(EstEntry& entry, const HistWb& wb, uint16_t epoch) {
  const int frames = wb.cycle_len == 1 ? 2 : wb.cycle_len == 2 ? 4 : 1;
  const uint8_t first = uint8_t(wb.first_frame);
  const uint8_t last = uint8_t(first + frames - 1);
  for (unsigned slot = 0; slot < 8; slot++) {
    const uint8_t fr = uint8_t(last - ((last - slot) & 7));
    const uint8_t offset = uint8_t(fr - first);
    const uint8_t newer = uint8_t(fr - entry.hist_last);
    if (offset < frames) {
      entry.hist[slot] = wb.packed_words[offset];
    } else if (newer >= 1 && newer <= 127) {
      entry.hist[slot] = 0;
    }
  }
  entry.hist_last = last;
  if (wb.credit_write) entry.credit = wb.credit;
  uint32_t sum = 0;
  for (int f = 0; f < frames; f++) sum += wb.packed_words[f];
  if (sum != 0) {
    entry.last_grant_epoch = epoch;
    entry.poll_pending = false;
  }
}

// Weighted max-min water-filling
std::vector<double> water_fill(const std::vector<double>& wants, const std::vector<double>& weights,
                               double capacity) {
  const size_t count = wants.size();
  std::vector<double> share(count, 0.0);
  std::vector<bool> open(count, false);
  double left = capacity;
  double total = 0;
  for (size_t i = 0; i < count; i++) total += wants[i];
  if (total <= capacity) return wants;
  for (size_t i = 0; i < count; i++) open[i] = wants[i] > 0 && weights[i] > 0;
  for (;;) {
    double weight_sum = 0;
    for (size_t i = 0; i < count; i++) {
      if (open[i]) weight_sum += weights[i];
    }
    if (weight_sum <= 0) break;
    const double level = left / weight_sum;
    bool changed = false;
    for (size_t i = 0; i < count; i++) {
      if (open[i] && wants[i] <= level * weights[i]) {
        share[i] = wants[i];
        left -= wants[i];
        open[i] = false;
        changed = true;
      }
    }
    if (!changed) {
      for (size_t i = 0; i < count; i++) {
        if (open[i]) share[i] = level * weights[i];
      }
      break;
    }
  }
  return share;
}

}  // namespace gd
