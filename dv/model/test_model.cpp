// Reference model self test

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>

#include "../alloc/alloc_scenarios.h"
#include "gd_model.h"

using namespace gd;

namespace {

int failures = 0;

void fail(const std::string& test, const std::string& what) {
  printf("FAIL %s: %s\n", test.c_str(), what.c_str());
  failures++;
}

// Register access to a model, each write five cycles after the last
struct ModelBus {
  Model& model;
  std::string name;
  uint64_t cycle = 100;

  void write(uint16_t addr, uint32_t data) {
    cycle += 5;
    if (model.reg_write(addr, data, cycle) != kRespOkay) fail(name, "write refused");
  }
  uint32_t read(uint16_t addr) {
    uint32_t data = 0;
    int resp = 0;
    model.reg_read(addr, cycle, data, resp);
    return data;
  }
};

// Check word conversions
void test_words() {
  printf("test words: W and P over 0 to 200000\n");
  for (uint32_t x = 0; x <= 200000; x++) {
    const uint32_t w = wire_words(x, true);
    if (payload_words(w, true) != x) {
      fail("words", "P(W(x)) != x at x=" + std::to_string(x));
      return;
    }
    if (wire_words(payload_words(x, true), true) > x) {
      fail("words", "W(P(w)) > w at w=" + std::to_string(x));
      return;
    }
  }
  printf("test words: passed\n");
}

// Check the layout rules of packed frames
int check_layout(const std::string& test, const PackResult& packed, const std::vector<GrantRec>& records,
                 const PackParams& params, bool overcommit) {
  int bad = 0;
  const PortCfg& cfg = params.cfg;
  const int64_t frame_len = cfg.frame_words();
  for (int k = 0; k < cfg.frames(); k++) {
    int64_t last_end = params.dyn_start[k];
    int64_t burst_end = -1;
    for (const GrantDesc& grant : packed.frame_grants[k]) {
      const bool fec = cfg.profile[grant.profile].fec;
      if (grant.burst_first) {
        const int64_t burst_start = int64_t(grant.start) - cfg.overhead(grant.profile);
        if (burst_start < last_end) bad++;
      } else if (grant.start != burst_end) {
        bad++;
      }
      burst_end = grant.start + wire_words(grant.size, fec);
      if (burst_end > frame_len || grant.size == 0) bad++;
      last_end = burst_end;
    }
  }
  if (!overcommit && !packed.shortened.empty()) {
    fail(test, "a job that is not overcommitted shortened " + std::to_string(packed.shortened.size()) +
                   " allocs");
  }
  if (packed.shortened.empty()) {
    for (const HistWb& wb : packed.writebacks) {
      uint32_t sum = 0;
      for (int k = 0; k < kMaxCycleFrames; k++) sum += wb.packed_words[k];
      for (const GrantRec& rec : records) {
        if (rec.index == wb.index && rec.payload != sum) bad++;
      }
    }
  }
  if (bad) fail(test, std::to_string(bad) + " layout errors");
  return bad;
}

// Run a scenario for a number of jobs with credits carried
void run_scenario(Scenario scen, int jobs, bool verbose) {
  FairnessTally tally;
  uint64_t over_capacity = 0;
  int layout_bad = 0;
  tally_credits(tally.credit_start, scen.entries);
  for (int job = 0; job < jobs; job++) {
    std::vector<GatherItem> lane0, lane1;
    worklist_order(scen.entries, kMaxAllocs, uint32_t(job), lane0, lane1);
    JobParams params;
    params.cfg = scen.cfg;
    params.dyn_start = scen.dyn_start;
    const AllocResult res = alloc_job(lane0, lane1, params);

    // Check the fill totals
    if (res.used_non_assured > res.cap_non_assured || res.used_best_effort > res.cap_best_effort) {
      over_capacity++;
    }

    // Pack and check the layout
    PackParams pk;
    pk.cfg = scen.cfg;
    pk.dyn_start = scen.dyn_start;
    pk.first_frame = uint16_t(job * scen.cfg.frames());
    pk.k = uint32_t(job);
    const PackResult packed = pack(res.records, pk);
    layout_bad += check_layout(scen.name, packed, res.records, pk, res.summary.overcommit);

    // Carry credits and tally the fill grants
    std::map<uint16_t, GatherItem*> by_index;
    for (GatherItem& item : scen.entries) by_index[item.index] = &item;
    for (size_t i = 0; i < res.records.size(); i++) {
      const GrantRec& rec = res.records[i];
      if (rec.credit_write) by_index[rec.index]->credit = rec.credit;
    }
    if (scen.check_fairness) {
      std::vector<GatherItem> all = lane0;
      all.insert(all.end(), lane1.begin(), lane1.end());
      if (job == 0) {
        tally.share = ideal_shares(all, scen.cfg, res.capacity, res.guaranteed, &tally.want);
        tally.fill_capacity = double(res.cap_non_assured);
      }
      std::map<uint16_t, double> grants;
      for (size_t i = 0; i < res.records.size(); i++) {
        if (tally.share.count(res.records[i].index)) grants[res.records[i].index] = res.fill_wire[i];
      }
      tally_job(tally, grants);
    }
    if (verbose && (job % 16 == 0 || job == jobs - 1)) {
      printf("  %s job %d: C=%llu G=%llu na %llu/%llu be %llu/%llu level_fine %llu budget %llu\n", scen.name.c_str(),
             job, (unsigned long long)res.capacity, (unsigned long long)res.guaranteed,
             (unsigned long long)res.used_non_assured, (unsigned long long)res.cap_non_assured,
             (unsigned long long)res.used_best_effort, (unsigned long long)res.cap_best_effort,
             (unsigned long long)res.fill_na.level_fine, (unsigned long long)res.fill_na.budget);
    }
  }
  if (over_capacity) fail(scen.name, std::to_string(over_capacity) + " fills above capacity");
  if (scen.check_fairness) {
    printf("  %s fairness: %zu members\n", scen.name.c_str(), tally.share.size());
    tally_credits(tally.credit_end, scen.entries);
    label_groups(tally, scen);
    const int bad = check_fairness(tally, scen.per_alloc_min_share);
    if (bad) fail(scen.name, std::to_string(bad) + " allocs outside the fairness rule");
  }
}

// Three members of weight 1 and want 100, for which the level search gives, by hand from the text,
// bin 29 and sub-bin 42 at capacity 10 (share 3 words and fraction 85) and sub-bin 63 at capacity 11
// (share 3 words and fraction 170). No member is full, so the second level equals the first.
struct GrantCase {
  const char* name;
  uint64_t capacity;
  int credit[3];
  uint32_t grant[3];
  int new_credit[3];
  int rank[3];
  uint64_t budget[kRanks];
};

const GrantCase kGrantCases[] = {
    {"all rank 6", 10, {0, 0, 0}, {4, 3, 3}, {-171, 85, 85}, {6, 6, 6}, {0, 0, 0, 0, 0, 0, 1, 0}},
    {"ranks 5, 7 and 6", 10, {50, -100, 0}, {4, 3, 3}, {-121, -15, 85}, {5, 7, 6}, {0, 0, 0, 0, 0, 1, 0, 0}},
    {"rank 4 before rank 5", 10, {100, 130, 0}, {3, 4, 3}, {185, -41, 85}, {5, 4, 6}, {0, 0, 0, 0, 1, 0, 0, 0}},
    {"rank 2 before rank 3", 10, {200, 250, 0}, {3, 4, 3}, {285, 79, 85}, {3, 2, 6}, {0, 0, 1, 0, 0, 0, 0, 0}},
    {"rank 0 runs short, clamp high", 10, {511, 511, -512}, {4, 3, 3}, {340, 511, -427}, {0, 0, 7},
     {1, 0, 0, 0, 0, 0, 0, 0}},
    {"rank 7 refused before rank 6", 10, {-512, 0, 0}, {3, 4, 3}, {-427, -171, 85}, {7, 6, 6},
     {0, 0, 0, 0, 0, 0, 1, 0}},
    {"rank 7 budget, clamp low", 11, {-512, -300, 0}, {4, 3, 4}, {-512, -130, -86}, {7, 7, 5},
     {0, 0, 0, 0, 0, 1, 0, 1}},
    {"rank edges 448 and 384", 11, {278, 277, 214}, {4, 4, 3}, {192, 191, 384}, {0, 1, 1}, {1, 1, 0, 0, 0, 0, 0, 0}},
    {"rank edges 320, 256 and 255", 11, {150, 85, 86}, {4, 3, 4}, {64, 255, 0}, {2, 4, 3}, {0, 0, 1, 1, 0, 0, 0, 0}},
    {"rank edges 319, 192 and 191", 10, {234, 107, 106}, {4, 3, 3}, {63, 192, 191}, {3, 4, 5},
     {0, 0, 0, 1, 0, 0, 0, 0}},
    {"rank edges 127, 128 and -1", 10, {42, 43, -86}, {3, 4, 3}, {127, -128, -1}, {6, 5, 7}, {0, 0, 0, 0, 0, 1, 0, 0}},
};

std::vector<FillMember> equal_members(const int (&credit)[3]) {
  std::vector<FillMember> members(3);
  for (int i = 0; i < 3; i++) {
    members[i].want = 100;
    members[i].weight = 1;
    members[i].recip = recip_of(1);
    members[i].credit = credit_pattern(credit[i]);
  }
  return members;
}

// Check the ranks, the budget split and the credit clamp against hand-computed fills
void test_grant_cases() {
  printf("test grant cases: ranks, budget and clamp of %zu hand-computed fills\n",
         sizeof kGrantCases / sizeof kGrantCases[0]);
  for (const GrantCase& gc : kGrantCases) {
    const FillResult fill = run_fill(equal_members(gc.credit), gc.capacity);
    std::string seen;
    bool bad = fill.all_fit || fill.bin != 29 || fill.sub_bin != (gc.capacity == 10 ? 42 : 63) ||
               fill.floor_total != 9 || fill.total != gc.capacity;
    for (int r = 0; r < kRanks; r++) bad |= fill.rank_budget[r] != gc.budget[r];
    bad |= fill.wfull != 0 || fill.fopen != 3 || fill.level_m != fill.first_level_m;
    for (int i = 0; i < 3; i++) {
      bad |= fill.grant[i] != gc.grant[i] || credit_value(fill.credit[i]) != gc.new_credit[i] ||
             fill.rank[i] != gc.rank[i] || fill.credit[i] > kCreditMask;
      seen += " g" + std::to_string(fill.grant[i]) + " c" + std::to_string(credit_value(fill.credit[i])) + " r" +
              std::to_string(fill.rank[i]);
    }
    printf("  %s: bin %d sub-bin %d floor %llu budget %llu,%s\n", gc.name, fill.bin, fill.sub_bin,
           (unsigned long long)fill.floor_total, (unsigned long long)fill.budget, seen.c_str());
    if (bad) fail("grant cases", gc.name);
  }

  // A late member of a rank is served before the others: one spare word at capacity 10, the third
  // member at a lower position than the first two of its pipeline, and a fourth in pipeline 1
  {
    const int zero[3] = {0, 0, 0};
    std::vector<FillMember> members = equal_members(zero);
    members.push_back(members[0]);
    const uint32_t positions[4] = {5, 7, 2, 1};
    for (int i = 0; i < 4; i++) {
      members[i].position = positions[i];
      members[i].lane = i == 3 ? 1 : 0;
    }
    const FillResult late = run_fill(members, 13);
    const uint32_t grants[4] = {3, 3, 4, 3};
    std::string seen;
    bool bad = late.budget != 1 || late.late[6] != 1 || !late.late_member[2] || late.late_member[3];
    for (int i = 0; i < 4; i++) {
      bad |= late.grant[i] != grants[i] || late.rank[i] != 6;
      seen += " g" + std::to_string(late.grant[i]) + " c" + std::to_string(credit_value(late.credit[i]));
    }
    printf("  late member first: budget %llu,%s\n", (unsigned long long)late.budget, seen.c_str());
    if (bad) fail("grant cases", "late member first");
  }

  // A fill that is all fit clears every credit
  const int credits[3] = {300, -400, 5};
  const FillResult fit = run_fill(equal_members(credits), 300);
  for (int i = 0; i < 3; i++) {
    if (!fit.all_fit || fit.grant[i] != 100 || fit.credit[i] != 0) fail("grant cases", "all-fit fill");
  }

  // The credit pattern is the 10-bit two's complement
  if (credit_pattern(-121) != 903 || credit_value(903) != -121 || credit_value(511) != 511 ||
      credit_value(512) != -512 || clamp_credit(600) != 511 || clamp_credit(-700) != -512) {
    fail("grant cases", "credit pattern");
  }
  printf("test grant cases: done\n");
}

// Check that repeated fills follow the water-filling shares of the whole capacity to within a word
void test_grant_shares() {
  printf("test grant shares: four members over 64 jobs\n");
  std::vector<FillMember> members(4);
  const uint8_t weights[4] = {1, 3, 2, 2};
  const uint32_t wants[4] = {400, 400, 6, 400};
  std::vector<double> want_list, weight_list;
  for (int i = 0; i < 4; i++) {
    members[i].want = wants[i];
    members[i].weight = weights[i];
    members[i].recip = recip_of(weights[i]);
    want_list.push_back(wants[i]);
    weight_list.push_back(weights[i]);
  }
  const uint64_t capacity = 45;
  const std::vector<double> share = water_fill(want_list, weight_list, double(capacity));
  std::vector<double> sum(members.size(), 0.0);
  const int jobs = 64;
  for (int job = 0; job < jobs; job++) {
    const FillResult fill = run_fill(members, capacity);
    if (fill.total != capacity) fail("grant shares", "job " + std::to_string(job) + " does not fill its capacity");
    for (size_t i = 0; i < members.size(); i++) {
      members[i].credit = fill.credit[i];
      sum[i] += fill.grant[i];
    }
  }
  for (size_t i = 0; i < members.size(); i++) {
    const double ideal = share[i] * jobs;
    printf("  member %zu weight %u: %.0f words, water-filling %.2f\n", i, members[i].weight, sum[i], ideal);
    if (std::fabs(sum[i] - ideal) > std::max(0.02 * ideal, 1.0)) {
      fail("grant shares", "member " + std::to_string(i) + " is off its share");
    }
  }
  printf("test grant shares: done\n");
}

// Check that random fills stay within their capacity and fill it when enough members are open
void test_fill_capacity() {
  printf("test fill capacity: 20000 random fills with any credits\n");
  Rng rng(77);
  int over = 0;
  int short_fills = 0;
  int budget_bad = 0;
  int low_level = 0;
  for (int n = 0; n < 20000; n++) {
    const int count = int(rng.range(1, 40));
    std::vector<FillMember> members(count);
    uint64_t want_sum = 0;
    for (FillMember& member : members) {
      member.want = rng.range(1, rng.chance(0.5) ? 20 : 3000);
      member.weight = uint8_t(rng.range(1, 255));
      member.recip = recip_of(member.weight);
      member.credit = uint16_t(rng.below(kCreditMask + 1));
      want_sum += member.want;
    }
    const uint64_t capacity = rng.below(uint32_t(want_sum + 3));
    const FillResult fill = run_fill(members, capacity);
    if (fill.total > capacity) {
      if (over == 0) printf("  fill %d: %llu words over capacity %llu\n", n, (unsigned long long)fill.total,
                            (unsigned long long)capacity);
      over++;
    }
    for (int i = 0; i < count; i++) over += fill.grant[i] > members[i].want;
    uint64_t open = 0;
    for (uint32_t ranked : fill.open) open += ranked;
    if (!fill.all_fit && open >= fill.budget && fill.total != capacity) short_fills++;
    if (!fill.all_fit && fill.floor_total + fill.budget != capacity) budget_bad++;
    if (!fill.all_fit && (fill.level_m << fill.level_shift) < (fill.first_level_m << fill.first_level_shift)) {
      low_level++;
    }
  }
  if (over) fail("fill capacity", std::to_string(over) + " fills or grants above their bound");
  if (short_fills) fail("fill capacity", std::to_string(short_fills) + " fills left words with enough open members");
  if (budget_bad) fail("fill capacity", std::to_string(budget_bad) + " fills whose budget is not Cc - F");
  if (low_level) fail("fill capacity", std::to_string(low_level) + " fills whose second level is below the first");
  printf("test fill capacity: done\n");
}

// Provision a port through registers and check a few maps
void test_block() {
  printf("test block: provision, records and maps\n");
  Model model(4, 256, 1024);
  uint64_t cycle = 100;
  auto write = [&](uint16_t addr, uint32_t data) {
    cycle += 5;
    const int resp = model.reg_write(addr, data, cycle);
    if (resp != kRespOkay) fail("block", "write refused");
  };
  const uint16_t port_base = 0x200;

  // Provision one ONU and two allocs
  write(port_base + 0x00, 2);
  write(port_base + 0x14, 4 | (6 << 8));
  write(0x20, (1u << 16) | (1u << 8) | 1);
  write(0x30, 1 | (5u << 8));
  write(0x34, 0);
  write(0x38, 0);
  write(0x24, 2);
  for (unsigned i = 0; i < 2; i++) {
    SlaEntry sla;
    sla.valid = true;
    sla.alloc_id = uint16_t(1000 + i);
    sla.onu = 1;
    sla.fixed = 100;
    sla.assured = 200;
    sla.maximum = 5000;
    sla.elig = 1;
    sla.weight = 10;
    uint32_t words[4];
    sla.encode(words);
    write(0x20, (i << 16) | (1u << 8) | 0);
    for (int w = 0; w < 4; w++) write(uint16_t(0x30 + 4 * w), words[w]);
    write(0x24, 2);
  }
  write(port_base + 0x04, 1);

  // Read back a table entry
  write(0x20, (0u << 16) | (1u << 8) | 0);
  write(0x24, 1);
  uint32_t data = 0;
  int resp = 0;
  model.reg_read(0x30, cycle + 1, data, resp);
  if ((data & 0x3FFF) != 1000) fail("block", "table read returned the wrong alloc-ID");

  // Boundary applies the commit
  SnapInfo info = model.snapshot(1, cycle + 10, 1);
  if (!info.boundary || !info.job) fail("block", "first snapshot is not a boundary with a job");
  const std::vector<uint64_t> map = model.expected_map(1, 1);
  printf("  map of frame 1 has %zu beats\n", map.size());
  if (map.size() != 3) fail("block", "expected two fixed grants");
  for (size_t b = 1; b < map.size(); b++) printf("    %s\n", GrantDesc::decode(map[b]).str().c_str());

  // Report occupancy for alloc 0 and check the next map
  const EstEntry& entry = model.est(1, 0);
  const uint64_t rec = (uint64_t(kDescRecord) << 60) | (1ull << 58) |
                       (uint64_t((entry.gen << 10) | 0) << 44) | (uint64_t(1) << 36) | (uint64_t(3000) << 16) |
                       100;
  model.rpt_accepted(1, rec, cycle + 20);
  info = model.snapshot(1, cycle + 53125, 2);
  const std::vector<uint64_t> map2 = model.expected_map(1, 2);
  printf("  map of frame 2 has %zu beats\n", map2.size());
  for (size_t b = 1; b < map2.size(); b++) printf("    %s\n", GrantDesc::decode(map2[b]).str().c_str());
  if (map2.size() != 3 || GrantDesc::decode(map2[1]).size + GrantDesc::decode(map2[2]).size != 100 + 200 + 100 + 2700)
    fail("block", "map 2 does not grant the reported occupancy");

  // A stale tag is dropped
  model.rpt_accepted(1, rec ^ (1ull << 54), cycle + 53200);
  model.advance(cycle + 53300);
  if (model.counters(1).bad_tag != 1) fail("block", "bad tag not counted");
  printf("test block: done\n");
}

// Provision port 1 with one ONU and two status-reported allocs, and commit
void provision(Model& model, uint64_t& cycle, const std::string& test, uint32_t fixed = 0,
               uint8_t poll_log2 = 3) {
  auto write = [&](uint16_t addr, uint32_t data) {
    cycle += 5;
    if (model.reg_write(addr, data, cycle) != kRespOkay) fail(test, "write refused");
  };
  const uint16_t port_base = 0x200;
  write(port_base + 0x00, 2);
  write(port_base + 0x14, 4 | (6 << 8));
  write(port_base + 0x20, poll_log2 | (4 << 8));
  write(port_base + 0x24, 2);
  write(0x20, (1u << 16) | (1u << 8) | 1);
  write(0x30, 1 | (5u << 8));
  write(0x34, 0);
  write(0x38, 0);
  write(0x24, 2);
  for (unsigned i = 0; i < 2; i++) {
    SlaEntry sla;
    sla.valid = true;
    sla.alloc_id = uint16_t(1000 + i);
    sla.onu = 1;
    sla.fixed = fixed;
    sla.maximum = 5000;
    sla.elig = 1;
    sla.weight = 10;
    uint32_t words[4];
    sla.encode(words);
    write(0x20, (i << 16) | (1u << 8) | 0);
    for (int w = 0; w < 4; w++) write(uint16_t(0x30 + 4 * w), words[w]);
    write(0x24, 2);
  }
  write(port_base + 0x04, 1);
}

uint64_t report_record(const Model& model, int index, uint8_t frame, uint32_t occupancy, uint32_t used) {
  const EstEntry& entry = model.est(1, index);
  return (uint64_t(kDescRecord) << 60) | (1ull << 58) | (uint64_t((entry.gen << 10) | index) << 44) |
         (uint64_t(frame) << 36) | (uint64_t(occupancy) << 16) | used;
}

// Check register reset values and ranges that the frame timing and the sweep depend on
void test_registers() {
  printf("test registers: SYNC reset and POLL range\n");
  Model model(4, 256, 1024);
  uint32_t data = 0;
  int resp = 0;
  model.reg_read(0x110, 10, data, resp);
  if (data != ((8u << 24) | kNominalPeriod)) fail("registers", "SYNC does not reset to tolerance 8");
  for (uint32_t interval = 0; interval < 16; interval++) {
    const int expect = interval >= 3 && interval <= 7 ? kRespOkay : kRespSlvErr;
    if (model.reg_write(0x120, interval | (4u << 8), 20 + interval) != expect) {
      fail("registers", "POLL interval " + std::to_string(interval) + " gets the wrong response");
    }
  }
  printf("test registers: done\n");
}

// Check the refusals of unmapped addresses, TBL_CMD values and calendar entries on a small build
void test_register_refusals() {
  printf("test register refusals: one port, 64 ONUs, 256 allocs\n");
  Model model(1, 64, 256);
  uint64_t cycle = 100;
  auto expect = [&](const char* what, uint16_t addr, uint32_t data, uint8_t wstrb, int resp) {
    cycle += 5;
    if (model.reg_write(addr, data, cycle, wstrb) != resp) fail("register refusals", what);
  };

  // Unmapped addresses whatever the strobes, a mapped one ignores partial strobes
  for (uint8_t wstrb : {0x0, 0x1, 0x7, 0xE, 0xF}) {
    expect("unmapped global", 0x28, 1, wstrb, kRespSlvErr);
    expect("unaligned global", 0x16, 1, wstrb, kRespSlvErr);
    expect("unmapped port offset", 0x178, 1, wstrb, kRespSlvErr);
    expect("port block above NUM_PORTS", 0x200, 1, wstrb, kRespSlvErr);
  }
  expect("partial strobes of PORT_CTRL", 0x100, 0x33, 0x1, kRespOkay);

  // TBL_CMD values other than 1 and 2
  expect("TBL_SEL", 0x20, 2u | (5u << 16), 0xF, kRespOkay);
  for (uint32_t value : {0u, 3u, 0x102u, 0xFFFFFFFFu}) expect("TBL_CMD value", 0x24, value, 0xF, kRespSlvErr);
  expect("TBL_CMD read", 0x24, 1, 0xF, kRespOkay);

  // Calendar ONU 1 with a low-latency alloc 20, and alloc 21 low-latency but invalid
  auto entry = [&](uint32_t table, uint32_t index, const uint32_t words[4]) {
    expect("TBL_SEL", 0x20, table | (index << 16), 0xF, kRespOkay);
    for (int w = 0; w < 4; w++) expect("TBL_DATA", uint16_t(0x30 + 4 * w), words[w], 0xF, kRespOkay);
    cycle += 5;
    return model.reg_write(0x24, 2, cycle);
  };
  const uint32_t onu[4] = {1u | (1u << 3) | (20u << 8), 0, 0, 0};
  if (entry(1, 1, onu) != kRespOkay) fail("register refusals", "calendar ONU refused");
  SlaEntry sla;
  sla.valid = true;
  sla.onu = 1;
  sla.timing = 2;
  sla.maximum = 100;
  uint32_t words[4];
  sla.encode(words);
  if (entry(0, 20, words) != kRespOkay) fail("register refusals", "low-latency SLA refused");
  sla.valid = false;
  sla.encode(words);
  if (entry(0, 21, words) != kRespOkay) fail("register refusals", "invalid SLA refused");

  // Calendar rules with the valid bit set and clear
  for (bool valid : {true, false}) {
    CalEntry cal;
    cal.valid = valid;
    cal.alloc = 255;
    cal.encode(words);
    if (entry(2, 3, words) != kRespOkay) fail("register refusals", "calendar alloc 255 refused");
    cal.alloc = 256;
    cal.encode(words);
    if (entry(2, 3, words) != kRespSlvErr) fail("register refusals", "calendar alloc 256 taken");
    cal.alloc = 20;
    cal.interval = 1;
    cal.encode(words);
    if (entry(2, 3, words) != kRespSlvErr) fail("register refusals", "low-latency interval 1 taken");
    cal.alloc = 21;
    cal.encode(words);
    if (entry(2, 3, words) != kRespOkay) fail("register refusals", "interval 1 of an invalid SLA refused");
    cal.interval = 5;
    cal.encode(words);
    if (entry(2, 3, words) != kRespSlvErr) fail("register refusals", "interval 5 taken");
    cal.interval = 2;
    cal.phase = 4;
    cal.encode(words);
    if (entry(2, 3, words) != kRespSlvErr) fail("register refusals", "phase 4 at interval 2 taken");
    cal.phase = 0;
    cal.default_size = 2;
    cal.max_size = 1;
    cal.encode(words);
    if (entry(2, 3, words) != kRespSlvErr) fail("register refusals", "default above max taken");
  }

  // A refused write leaves the last entry taken
  expect("TBL_CMD read", 0x24, 1, 0xF, kRespOkay);
  uint32_t data = 0;
  int resp = 0;
  model.reg_read(0x30, cycle + 1, data, resp);
  if (data != (21u | (1u << 24))) fail("register refusals", "calendar entry changed by a refused write");
  printf("test register refusals: done\n");
}

// Check that an ONU write never changes the calendar bit under a valid SLA entry of the ONU,
// whichever of the two entries is written last
void test_calendar_bit_rule() {
  printf("test calendar bit rule: both write orders, then deletion first\n");
  const std::string name = "calendar bit rule";
  Model model(1, 64, 256);
  uint64_t cycle = 100;
  auto entry = [&](uint32_t table, uint32_t index, const uint32_t words[4]) {
    cycle += 5;
    model.reg_write(0x20, table | (index << 16), cycle);
    for (int w = 0; w < 4; w++) {
      cycle += 5;
      model.reg_write(uint16_t(0x30 + 4 * w), words[w], cycle);
    }
    cycle += 5;
    return model.reg_write(0x24, 2, cycle);
  };
  auto onu_entry = [&](uint32_t index, bool valid, bool calendar) {
    OnuEntry onu;
    onu.valid = valid;
    onu.calendar = calendar;
    uint32_t words[4];
    onu.encode(words);
    return entry(1, index, words);
  };
  auto sla_entry = [&](uint32_t index, bool valid, uint32_t onu, uint8_t timing) {
    SlaEntry sla;
    sla.valid = valid;
    sla.onu = uint8_t(onu);
    sla.timing = timing;
    sla.elig = timing == 0 ? 1 : 0;
    sla.weight = timing == 0 ? 1 : 0;
    sla.assured = timing == 0 ? 100 : 0;
    sla.maximum = 1000;
    uint32_t words[4];
    sla.encode(words);
    return entry(0, index, words);
  };

  // Dynamic alloc first, then the ONU made a calendar ONU
  if (onu_entry(4, false, false) != kRespOkay) fail(name, "invalid dynamic ONU refused");
  if (sla_entry(30, true, 4, 0) != kRespOkay) fail(name, "dynamic SLA on an invalid dynamic ONU refused");
  if (onu_entry(4, true, true) != kRespSlvErr) fail(name, "calendar bit set under a valid dynamic SLA");
  if (onu_entry(4, false, true) != kRespSlvErr) fail(name, "calendar bit set on an invalid ONU under a valid SLA");
  if (sla_entry(31, true, 4, 1) != kRespSlvErr) fail(name, "fixed-interval SLA on a dynamic ONU taken");
  if (onu_entry(4, true, false) != kRespOkay) fail(name, "ONU made valid with its bit unchanged refused");

  // Fixed-interval alloc on an invalid calendar ONU, then the ONU made valid and dynamic
  if (onu_entry(5, false, true) != kRespOkay) fail(name, "invalid calendar ONU refused");
  if (sla_entry(32, true, 5, 1) != kRespOkay) fail(name, "fixed-interval SLA on an invalid calendar ONU refused");
  if (onu_entry(5, true, false) != kRespSlvErr) fail(name, "calendar bit cleared under a valid fixed-interval SLA");

  // Another ONU's entries and invalid SLA entries naming the ONU do not count
  if (sla_entry(33, false, 5, 0) != kRespOkay) fail(name, "invalid SLA refused");
  if (sla_entry(32, true, 6, 0) != kRespOkay) fail(name, "SLA moved to invalid ONU 6 refused");
  if (onu_entry(5, false, false) != kRespOkay) fail(name, "calendar bit cleared once no valid SLA names the ONU");
  if (onu_entry(5, true, false) != kRespOkay) fail(name, "dynamic ONU 5 made valid refused");

  // Delete, change the bit, provision again
  if (sla_entry(30, false, 4, 0) != kRespOkay) fail(name, "SLA deletion refused");
  if (onu_entry(4, false, false) != kRespOkay) fail(name, "ONU deletion refused");
  if (onu_entry(4, false, true) != kRespOkay) fail(name, "calendar bit set once the ONU has no valid SLA");
  if (onu_entry(4, true, true) != kRespOkay) fail(name, "calendar ONU made valid refused");
  if (sla_entry(31, true, 4, 1) != kRespOkay) fail(name, "fixed-interval SLA on the new calendar ONU refused");
  if (onu_entry(4, false, false) != kRespSlvErr) fail(name, "calendar bit cleared under the new SLA");
  printf("test calendar bit rule: done\n");
}

// Check that the sweep drops a report once it no longer counts, so that any later report counts
void test_stale_sweep() {
  printf("test stale sweep: stale limit 2, poll interval 3\n");
  Model model(4, 256, 1024);
  uint64_t cycle = 100;
  provision(model, cycle, "stale sweep");
  model.snapshot(1, cycle + 10, 1);
  model.rpt_accepted(1, report_record(model, 0, 1, 2000, 0), cycle + 20);
  uint64_t at = cycle + 10;
  for (uint16_t frame = 2; frame <= 9; frame++) {
    at += kNominalPeriod;
    model.snapshot(1, at, frame);
    const bool valid = model.est(1, 0).live.rep_valid;
    printf("  frame %u: rep_valid %u\n", frame, unsigned(valid));
    if (frame == 2) {
      const std::vector<GatherItem>& lane = model.last_job(1).lane0;
      if (lane.empty() || lane[0].index != 0 || lane[0].demand != 2000) {
        fail("stale sweep", "the job of frame 2 did not see the reported demand");
      }
    }
    if (frame < 9 && !valid) fail("stale sweep", "the report was dropped before the sweep visited its entry");
    if (frame == 9 && valid) fail("stale sweep", "the sweep kept a stale report");
  }

  // A report whose frame looks older than the dropped one counts again
  model.rpt_accepted(1, report_record(model, 0, 200, 700, 0), at + 20);
  model.advance(at + 30);
  if (!model.est(1, 0).live.rep_valid || model.est(1, 0).live.occ != 700) {
    fail("stale sweep", "a report after the drop was ignored");
  }
  printf("test stale sweep: done\n");
}

// Check that a reported write-back lands at its report and otherwise before the next snapshot
void test_writeback_timing() {
  printf("test write-back timing: reported and unreported landing\n");
  for (int reported = 0; reported < 2; reported++) {
    Model model(4, 256, 1024);
    model.report_writebacks(reported);
    uint64_t cycle = 100;
    provision(model, cycle, "write-back timing");
    model.snapshot(1, cycle + 10, 1);
    model.rpt_accepted(1, report_record(model, 0, 1, 3000, 0), cycle + 20);
    const uint64_t boundary = cycle + 10 + kNominalPeriod;
    model.snapshot(1, boundary, 2);
    const uint8_t after_job = model.est(1, 0).hist_last;
    if (reported && after_job != 0) fail("write-back timing", "a reported write-back landed before its report");
    if (!reported && after_job != 2) fail("write-back timing", "an unreported write-back did not land at the job");

    // Record of frame 2 before the write-back, which sees the old history
    model.rpt_accepted(1, report_record(model, 0, 2, 0, 3000), boundary + 5);
    if (reported) model.writeback_landed(1, 0, boundary + 100);
    model.advance(boundary + 200);
    if (model.est(1, 0).hist_last != 2) fail("write-back timing", "the write-back did not land");
    const uint32_t tm = model.est(1, 0).live.tm;
    const uint32_t expect = reported ? 6000 : 6000 + (6000 >> 2) + 16;
    printf("  %s: traffic estimate %u, history races %llu\n", reported ? "reported" : "unreported", tm,
           (unsigned long long)model.history_races(1));
    if (tm != expect) fail("write-back timing", "the traffic estimate used the wrong history");
    if (!reported && model.history_races(1) != 1) fail("write-back timing", "the history race was not counted");
    model.snapshot(1, boundary + kNominalPeriod, 3);
  }
  printf("test write-back timing: done\n");
}


// Calendar fixture: ONU 2 on profile 1 with FEC, ONU 5 on profile 0 without
struct CalFixture {
  PortCfg cfg;
  std::vector<CalEntry> cal = std::vector<CalEntry>(kCalEntries);
  std::vector<SlaEntry> sla = std::vector<SlaEntry>(kMaxAllocs);
  std::vector<OnuEntry> onu = std::vector<OnuEntry>(kMaxOnus);
  std::vector<uint8_t> gens = std::vector<uint8_t>(kMaxAllocs, 0);

  CalFixture() {
    cfg.rate = 2;
    cfg.profile[0] = Profile{false, 10, 4};
    cfg.profile[1] = Profile{true, 12, 8};
    for (int o : {2, 5}) {
      onu[o].valid = true;
      onu[o].calendar = true;
      onu[o].profile = o == 2 ? 1 : 0;
    }
  }

  void add(int entry, int alloc, int onu_index, uint8_t timing, uint8_t interval, uint16_t fixed,
           uint8_t phase, uint16_t def = 0, uint16_t max = 0) {
    sla[alloc].valid = true;
    sla[alloc].alloc_id = uint16_t(3000 + alloc);
    sla[alloc].onu = uint8_t(onu_index);
    sla[alloc].maximum = 1;
    sla[alloc].timing = timing;
    CalEntry& e = cal[entry];
    e.valid = true;
    e.alloc = uint16_t(alloc);
    e.interval = interval;
    e.fixed_size = fixed;
    e.phase = phase;
    e.default_size = def;
    e.max_size = max;
  }

  Calendar build() const { return build_calendar(cfg, cal, sla, onu, gens); }
};

// Check slot anchors, slot order, wire sizes with FEC, due rule and grant starts
void test_calendar_layout() {
  printf("test calendar layout: anchors, order, FEC wire sizes and grants\n");
  const std::string name = "calendar layout";
  if (wire_words(54, true) != 62 || wire_words(55, true) != 71 || wire_words(0, true) != 0 ||
      wire_words(108, true) != 124 || wire_words(109, false) != 109) {
    fail(name, "FEC wire sizes");
  }
  CalFixture fx;
  fx.gens[10] = 3;
  fx.add(7, 10, 5, 2, 0, 0, 0, 20, 100);   // low latency
  fx.add(3, 11, 5, 1, 2, 40, 1);           // periodic, interval 2
  fx.add(9, 12, 5, 1, 0, 30, 0);           // constant
  fx.add(1, 13, 5, 1, 1, 50, 0);           // periodic, interval 1
  fx.add(20, 14, 2, 1, 0, 54, 0);          // constant on the FEC ONU
  fx.add(21, 15, 2, 2, 0, 0, 0, 0, 55);    // low latency on the FEC ONU
  fx.add(22, 16, 2, 1, 0, 10, 0);          // unused, ONU 7 is not a calendar ONU
  fx.sla[16].onu = 7;
  fx.add(23, 17, 2, 1, 0, 10, 0);          // unused, alloc invalid
  fx.sla[17].valid = false;
  fx.add(24, 18, 2, 0, 0, 10, 0);          // unused, dynamic timing
  const Calendar cal = fx.build();

  // ONU 2 first: 20 + 62 + 71, then ONU 5 at 153: 14 + 30 + 50 + 40 + 100
  if (cal.used.size() != 6) fail(name, "used entries " + std::to_string(cal.used.size()));
  if (cal.slots.size() != 2 || cal.slots[0].onu != 2 || cal.slots[1].onu != 5) fail(name, "slot ONUs");
  if (cal.slots.size() == 2) {
    printf("  slot ONU 2 anchor %u size %u, slot ONU 5 anchor %u size %u, region %u\n", cal.slots[0].anchor,
           cal.slots[0].size, cal.slots[1].anchor, cal.slots[1].size, cal.region);
    if (cal.slots[0].anchor != 0 || cal.slots[0].size != 153) fail(name, "slot of ONU 2");
    if (cal.slots[1].anchor != 153 || cal.slots[1].size != 234) fail(name, "slot of ONU 5");
    std::vector<int> entries;
    for (int i : cal.slots[1].order) entries.push_back(cal.used[i].entry);
    if (entries != std::vector<int>({9, 1, 3, 7})) fail(name, "slot order of ONU 5");
  }
  if (cal.region != 387) fail(name, "region " + std::to_string(cal.region));

  // Frame 5: entry 3 is due (5 mod 4 = 1), entry 1 is not (5 mod 2 = 1)
  std::vector<uint32_t> sizes(cal.used.size());
  for (size_t i = 0; i < cal.used.size(); i++) {
    sizes[i] = cal.used[i].cls == CalClass::kLowLatency ? cal.used[i].default_size : cal.used[i].fixed_size;
  }
  std::vector<GrantDesc> grants = calendar_grants(cal, fx.cfg, 5, sizes);
  const uint16_t expect_start[] = {20, 167, 197, 237};
  const uint16_t expect_size[] = {54, 30, 40, 20};
  const uint16_t expect_tag[] = {14, 12, 11, (3u << 10) | 10};
  if (grants.size() != 4) {
    fail(name, "frame 5 has " + std::to_string(grants.size()) + " calendar grants, expected 4");
  } else {
    for (int i = 0; i < 4; i++) {
      const GrantDesc& g = grants[i];
      if (g.start != expect_start[i] || g.size != expect_size[i] || g.tag != expect_tag[i] || g.kind != 1 ||
          g.report_request || g.burst_first != (i == 0 || i == 1)) {
        fail(name, "frame 5 grant " + std::to_string(i) + ": " + g.str());
      }
    }
  }

  // Frame 4: entry 1 due, entry 3 not, the ONU 2 low latency hint of 55 words
  for (size_t i = 0; i < cal.used.size(); i++) {
    if (cal.used[i].entry == 21) sizes[i] = 55;
    if (cal.used[i].entry == 20) sizes[i] = 0;
  }
  grants = calendar_grants(cal, fx.cfg, 4, sizes);
  if (grants.size() != 4 || grants[0].start != 20 || grants[0].size != 55 || !grants[0].burst_first ||
      grants[1].start != 167 || grants[2].start != 197 || grants[2].size != 50 || grants[3].start != 247) {
    fail(name, "frame 4 grants");
    for (const GrantDesc& g : grants) printf("  %s\n", g.str().c_str());
  }
  printf("test calendar layout: done\n");
}

// Check the refusal reasons of the commit check
void test_calendar_refusal() {
  printf("test calendar refusal: region fit and fixed-interval movement\n");
  const std::string name = "calendar refusal";
  CalFixture fx;
  fx.add(0, 10, 5, 1, 1, 200, 0);
  fx.add(1, 11, 5, 1, 1, 56, 1);
  fx.add(2, 12, 5, 1, 2, 10, 0);
  if (calendar_refusal(fx.build(), fx.cfg) != 0) fail(name, "200 + 56 words ahead refused");
  fx.cal[1].fixed_size = 57;
  if (calendar_refusal(fx.build(), fx.cfg) != kRefuseFixedJitter) fail(name, "200 + 57 words ahead accepted");

  // A large periodic entry counts as 257 words ahead of the next one
  fx.cal[0].fixed_size = 20000;
  fx.cal[1].fixed_size = 1;
  fx.cal[2].valid = false;
  if (calendar_refusal(fx.build(), fx.cfg) != kRefuseFixedJitter) fail(name, "a large entry ahead accepted");
  fx.cal[1].valid = false;
  if (calendar_refusal(fx.build(), fx.cfg) != 0) fail(name, "a lone large periodic entry refused");

  // Constant and low-latency entries are not counted, periodic ones on other ONUs neither
  fx.cal[0].fixed_size = 250;
  fx.cal[1] = CalEntry();
  fx.add(3, 13, 5, 1, 0, 5000, 0);
  fx.add(4, 14, 5, 2, 0, 0, 0, 10, 5000);
  fx.add(5, 15, 2, 1, 3, 250, 2);
  fx.add(6, 16, 5, 1, 4, 5, 9);
  if (calendar_refusal(fx.build(), fx.cfg) != 0) fail(name, "250 periodic words ahead refused");

  // FEC wire size: 215 payload words are 247 wire words, 216 are 248
  fx.add(7, 17, 2, 1, 3, 215, 0);
  fx.add(8, 18, 2, 1, 4, 1, 0);
  fx.cal[5].fixed_size = 1;
  if (calendar_refusal(fx.build(), fx.cfg) != 0) fail(name, "FEC 9 + 247 wire words ahead refused");
  fx.cal[7].fixed_size = 216;
  if (calendar_refusal(fx.build(), fx.cfg) != kRefuseFixedJitter) fail(name, "FEC 9 + 248 wire words accepted");
  fx.cal[7].fixed_size = 215;

  // Region against the frame length of the rate, reason 1 ahead of reason 2
  fx.cal[3].fixed_size = 100;
  Calendar cal = fx.build();
  printf("  region %u words with a constant entry of 100\n", cal.region);
  fx.cfg.rate = 1;
  const uint32_t room = 9720 - cal.region;
  fx.cal[3].fixed_size = uint16_t(fx.cal[3].fixed_size + room);
  if (calendar_refusal(fx.build(), fx.cfg) != 0) fail(name, "a region of exactly the frame refused");
  fx.cal[3].fixed_size++;
  if (calendar_refusal(fx.build(), fx.cfg) != kRefuseRegionFit) fail(name, "a region above 2.5G frame accepted");
  fx.cfg.rate = 2;
  if (calendar_refusal(fx.build(), fx.cfg) != 0) fail(name, "the same region at 10G refused");
  fx.cfg.rate = 1;
  fx.cal[7].fixed_size = 216;
  if (calendar_refusal(fx.build(), fx.cfg) != kRefuseRegionFit) fail(name, "reason 1 not ahead of reason 2");
  printf("test calendar refusal: done\n");
}

// Check the hint judgement and its priority
void test_hint_judge() {
  printf("test hint judgement: reasons and priority\n");
  const std::string name = "hint judgement";
  CalFixture fx;
  fx.add(5, 10, 5, 2, 0, 0, 0, 20, 100);
  fx.add(2, 11, 2, 2, 0, 0, 0, 20, 300);
  fx.add(9, 12, 5, 1, 0, 30, 0);
  fx.sla[11].alloc_id = fx.sla[10].alloc_id;
  const Calendar cal = fx.build();
  struct Case {
    unsigned type;
    unsigned port;
    uint16_t alloc_id;
    uint16_t target;
    uint16_t size;
    bool on;
    int code;
    int entry;
  };
  const uint16_t m = 0xFFF8;
  const Case cases[] = {
      {3, 1, 3010, uint16_t(m + 1), 100, true, kHintStored, 2},
      {3, 1, 3010, uint16_t(m + 15), 300, true, kHintStored, 2},
      {3, 1, 3010, uint16_t(m + 15), 301, true, kHintSize, -1},
      {3, 1, 3010, m, 0, true, kHintLate, -1},
      {3, 1, 3010, uint16_t(m + 16), 0, true, kHintFar, -1},
      {3, 1, 3010, uint16_t(m + 0x7FFF), 0, true, kHintFar, -1},
      {3, 1, 3010, uint16_t(m + 0x8000), 0, true, kHintLate, -1},
      {3, 1, 3010, uint16_t(m - 1), 999, true, kHintLate, -1},
      {3, 1, 3012, uint16_t(m + 2), 1, true, kHintUnknown, -1},
      {3, 1, 3010, uint16_t(m + 2), 1, false, kHintUnknown, -1},
      {3, 1, 4444, m, 999, true, kHintUnknown, -1},
      {2, 1, 3010, uint16_t(m + 2), 1, true, kHintType, -1},
      {3, 3, 3010, uint16_t(m + 2), 1, true, kHintType, -1},
  };
  for (const Case& c : cases) {
    const uint64_t beat = (HintFields::encode(c.port, c.alloc_id, c.target, c.size) & ~(0xFull << 60)) |
                          (uint64_t(c.type) << 60);
    const HintFields hint = HintFields::decode(beat);
    int entry = -1;
    const int code = judge_hint(hint, 3, c.on, cal, m, entry);
    if (code != c.code || entry != c.entry) {
      fail(name, "type " + std::to_string(c.type) + " port " + std::to_string(c.port) + " alloc-ID " +
                     std::to_string(c.alloc_id) + " d " + std::to_string(uint16_t(c.target - m)) + ": code " +
                     std::to_string(code) + " entry " + std::to_string(entry));
    }
  }
  printf("test hint judgement: done\n");
}

// Drive the block model through commits, hints and maps of one port
void test_calendar_block() {
  printf("test calendar block: refusals, hint store, stale hints and maps\n");
  const std::string name = "calendar block";
  Model model(4, 256, 1024);
  ModelBus bus{model, name};
  uint64_t& cycle = bus.cycle;
  auto write = [&](uint16_t addr, uint32_t data) { bus.write(addr, data); };
  auto table = [&](unsigned tbl, unsigned index, const uint32_t words[4]) {
    write(0x20, (index << 16) | (1u << 8) | tbl);
    for (int w = 0; w < 4; w++) write(uint16_t(0x30 + 4 * w), words[w]);
    write(0x24, 2);
  };
  auto read = [&](uint16_t addr) { return bus.read(addr); };
  const uint16_t base = 0x200;
  write(base + 0x00, 1);
  write(base + 0x14, 4 | (6 << 8));
  OnuEntry onu;
  onu.valid = true;
  onu.calendar = true;
  uint32_t words[4];
  onu.encode(words);
  table(1, 3, words);
  SlaEntry sla;
  sla.valid = true;
  sla.onu = 3;
  sla.maximum = 1;
  auto write_sla = [&](unsigned index, uint8_t timing, uint16_t alloc_id) {
    sla.timing = timing;
    sla.alloc_id = alloc_id;
    sla.encode(words);
    table(0, index, words);
  };
  write_sla(40, 1, 500);
  write_sla(41, 2, 501);
  CalEntry fixed;
  fixed.valid = true;
  fixed.alloc = 40;
  fixed.fixed_size = 9720;
  fixed.encode(words);
  table(2, 0, words);
  CalEntry low;
  low.valid = true;
  low.alloc = 41;
  low.default_size = 8;
  low.max_size = 64;
  low.encode(words);
  table(2, 1, words);
  write(base + 0x04, 1);

  // Reason 1 at the first boundary: 10 + 9720 + 64 words at 2.5G
  uint64_t at = cycle + 10;
  uint16_t frame = 1;
  SnapInfo info = model.snapshot(1, at, frame);
  uint32_t commit = read(base + 0x04);
  printf("  first boundary: COMMIT 0x%08x, CNT_REFUSED %u, STATUS 0x%x\n", commit, read(base + 0x60),
         model.counters(1).status);
  if (!info.commit_refused || commit != ((1u << 4) | 2u) || read(base + 0x60) != 1 ||
      !(model.counters(1).status & 0x20)) {
    fail(name, "reason 1 refusal");
  }
  if (model.has_map(1, frame)) fail(name, "map of a port whose commit was refused");

  // Reason 2: two periodic entries of 250 words on one slot
  cycle = at + 10;
  fixed.fixed_size = 250;
  fixed.interval = 1;
  fixed.encode(words);
  table(2, 0, words);
  fixed.alloc = 42;
  fixed.phase = 1;
  fixed.fixed_size = 7;
  write_sla(42, 1, 502);
  fixed.encode(words);
  table(2, 2, words);
  CalEntry third = fixed;
  third.alloc = 43;
  third.interval = 2;
  third.phase = 0;
  write_sla(43, 1, 503);
  third.encode(words);
  table(2, 3, words);
  write(base + 0x04, 1);
  at += kNominalPeriod;
  info = model.snapshot(1, at, ++frame);
  commit = read(base + 0x04);
  if (!info.commit_refused || commit != ((2u << 4) | 2u) || read(base + 0x60) != 2) fail(name, "reason 2 refusal");

  // Drop the third entry and commit: 10 + 250 + 7 + 64 words
  cycle = at + 10;
  third.valid = false;
  third.encode(words);
  table(2, 3, words);
  write(base + 0x04, 1);
  at += kNominalPeriod;
  info = model.snapshot(1, at, ++frame);
  commit = read(base + 0x04);
  const Calendar& cal = model.calendar(1);
  printf("  third boundary: COMMIT 0x%08x, region %u\n", commit, cal.region);
  if (!info.commit_applied || commit != ((1u << 16) | (2u << 4)) || cal.region != 331) fail(name, "applied commit");
  std::vector<uint64_t> map = model.expected_map(1, frame);
  if (map.size() < 3 || GrantDesc::decode(map[1]).start != 10 || GrantDesc::decode(map[1]).size != 7 ||
      GrantDesc::decode(map[2]).start != 17 || GrantDesc::decode(map[2]).size != 8) {
    fail(name, "map of frame 3 with the entry of phase 1 and the default low-latency size");
  }

  // Hints judged in the cycle of acceptance: one 16 ahead is far, one 15 ahead is stored
  const uint64_t hint_cycle = at + 100;
  model.hint_accepted(HintFields::encode(1, 501, uint16_t(frame + 1), 33), hint_cycle);
  model.hint_accepted(HintFields::encode(1, 501, uint16_t(frame + 15), 44), hint_cycle + 1);
  model.hint_accepted(HintFields::encode(1, 501, uint16_t(frame + 16), 44), hint_cycle + 2);
  model.hint_accepted(HintFields::encode(1, 501, uint16_t(frame + 2), 65), hint_cycle + 3);
  model.hint_accepted(HintFields::encode(1, 501, uint16_t(frame + 2), 20), hint_cycle + 4);
  model.hint_accepted(HintFields::encode(1, 501, uint16_t(frame + 2), 21), hint_cycle + 5);
  model.hint_accepted(HintFields::encode(1, 501, frame, 21), hint_cycle + 6);
  model.hint_accepted(HintFields::encode(1, 502, uint16_t(frame + 3), 21), hint_cycle + 7);
  // Accepted in the snapshot cycle of frame + 1, so late
  model.hint_accepted(HintFields::encode(1, 501, uint16_t(frame + 1), 5), at + kNominalPeriod);
  at += kNominalPeriod;
  model.snapshot(1, at, ++frame);
  map = model.expected_map(1, frame);
  if (map.size() < 3 || GrantDesc::decode(map[2]).size != 33) fail(name, "hint of the next frame not used");
  at += kNominalPeriod;
  model.snapshot(1, at, ++frame);
  map = model.expected_map(1, frame);
  if (map.size() < 3 || GrantDesc::decode(map[2]).size != 21) fail(name, "later hint did not replace the earlier");
  const GlobalCounters& glb = model.global();
  printf("  counters late %llu far %llu unknown %llu size %llu, IRQ_GLB 0x%02x\n",
         (unsigned long long)glb.hint[kHintLate], (unsigned long long)glb.hint[kHintFar],
         (unsigned long long)glb.hint[kHintUnknown], (unsigned long long)glb.hint[kHintSize], glb.irq_glb);
  if (glb.hint[kHintLate] != 2 || glb.hint[kHintFar] != 1 || glb.hint[kHintUnknown] != 1 ||
      glb.hint[kHintSize] != 1 || glb.irq_glb != 0x0F) {
    fail(name, "hint counters");
  }

  // A commit moves alloc 41 to another alloc-ID: the stored hint of frame + 13 is stale at use
  cycle = at + 10;
  write_sla(41, 2, 777);
  write(base + 0x04, 1);
  // A hint accepted in the boundary cycle is judged with the old calendar
  const uint64_t boundary = at + kNominalPeriod;
  model.hint_accepted(HintFields::encode(1, 501, uint16_t(frame + 5), 9), boundary);
  model.hint_accepted(HintFields::encode(1, 777, uint16_t(frame + 6), 9), boundary);
  for (int f = 0; f < 14; f++) {
    at += kNominalPeriod;
    model.snapshot(1, at, ++frame);
  }
  model.advance(at + 10);
  const uint32_t stale = read(0x50);
  const uint32_t unknown = read(0x48);
  printf("  after the move: HINT_STALE %u HINT_UNKNOWN %u IRQ_GLB 0x%02x\n", stale, unknown, read(0x18));
  if (stale != 2 || unknown != 2 || read(0x18) != 0x2F) fail(name, "stale hints after the commit");
  write(0x18, 0x20);
  write(0x50, 0);
  model.advance(cycle + 10);
  if (read(0x18) != 0x0F || read(0x50) != 0) fail(name, "IRQ_GLB and HINT_STALE clears");
  printf("test calendar block: done\n");
}

// Check that a record reads no history older than eight frames before the newest cycle's last frame,
// also while the last write-back has not landed
void test_history_window() {
  printf("test history window: record for frame F - 8 at N = 1 before the write-back lands\n");
  Model model(4, 256, 1024);
  model.report_writebacks(true);
  uint64_t cycle = 100;
  provision(model, cycle, "history window", 100);
  uint64_t at = cycle + 10;
  for (uint16_t frame = 1; frame <= 12; frame++) {
    model.snapshot(1, at, frame);
    at += kNominalPeriod;
  }
  const EstEntry& entry = model.est(1, 0);
  printf("  before the record: hist_last %u, granted(4) %u, tm %u\n", entry.hist_last, entry.granted(4),
         entry.live.tm);
  if (entry.hist_last != 11 || entry.granted(4) != 100) fail("history window", "the history is not as set up");
  model.rpt_accepted(1, report_record(model, 0, 4, 0, 100) & ~(1ull << 58), at - kNominalPeriod + 5);
  model.advance(at - kNominalPeriod + 10);
  printf("  after the record: tm %u\n", entry.live.tm);
  if (entry.live.tm != 200) fail("history window", "a record for frame F - 8 was boosted");
  printf("test history window: done\n");
}

// Check that the sweep keeps the stored epochs within 128 and 256 snapshots of the port's epoch
void test_epoch_refresh() {
  printf("test epoch refresh: 1500 snapshots at poll interval 7\n");
  Model model(4, 256, 1024);
  uint64_t cycle = 100;
  provision(model, cycle, "epoch refresh", 0, 7);
  uint64_t at = cycle + 10;
  int snap_worst = 0;
  int grant_worst = 0;
  for (uint16_t frame = 1; frame <= 1500; frame++) {
    model.snapshot(1, at, frame);
    at += kNominalPeriod;
    for (int i = 0; i < 1024; i++) {
      snap_worst = std::max(snap_worst, int(uint16_t(model.epoch(1) - model.est(1, i).snap_epoch)));
      grant_worst = std::max(grant_worst, int(uint16_t(model.epoch(1) - model.est(1, i).last_grant_epoch)));
    }
  }
  printf("  largest distance: snapshot copy %d, last grant %d\n", snap_worst, grant_worst);
  if (snap_worst > 128 || grant_worst > 256) fail("epoch refresh", "a stored epoch fell too far behind");
  printf("test epoch refresh: done\n");
}


// Report grants and trims of dynamic grants, computed by hand
void test_report_trim() {
  printf("test report trim: extra slots, trims of best-effort then non-assured grants, refusals\n");
  const std::string name = "report trim";
  PortCfg cfg;
  cfg.rate = 1;
  cfg.report_words = 4;
  cfg.profile[0].guard = 4;
  cfg.profile[0].preamble = 8;
  std::vector<GrantDesc> dynamic(2);
  dynamic[0].onu = 1;
  dynamic[0].burst_first = true;
  dynamic[0].start = 1012;
  dynamic[0].size = 3000;
  dynamic[1].onu = 2;
  dynamic[1].burst_first = true;
  dynamic[1].start = 4024;
  dynamic[1].size = 5000;
  std::vector<GrantOrigin> origins(2);
  origins[0].payload = 3000;
  origins[0].fill = 2000;
  origins[1].payload = 5000;
  origins[1].fill = 100;
  const std::vector<uint8_t> elig = {2, 1};
  auto wants_of = [](int extra) {
    std::vector<ReportWant> wants;
    ReportWant planned;
    planned.planned_start = 500;
    wants.push_back(planned);
    for (int i = 0; i < extra; i++) {
      ReportWant want;
      want.onu = uint8_t(3 + i);
      wants.push_back(want);
    }
    return wants;
  };

  // 50 extra slots of 16 words: 104 words trimmed off the best-effort grant
  FrameAssembly small = assemble_reports(cfg, 1000, wants_of(50), dynamic, origins, elig);
  printf("  50 extra: %zu report grants, extra %u words, trims %u %u, starts %u %u\n", small.report.size(),
         small.extra_words, small.trim[0], small.trim[1], small.dynamic[0].start, small.dynamic[1].start);
  if (small.report.size() != 51 || small.report[0].start != 500 || small.report[1].start != 1012 ||
      small.extra_words != 800 || small.trim[0] != 104 || small.trim[1] != 0 || small.dynamic[0].start != 1812 ||
      small.dynamic[0].size != 2896 || small.dynamic[1].start != 4720 || !small.refused.empty()) {
    fail(name, "50 extra slots");
  }

  // 200 extra slots: 174 fit in 696 free words and 2,100 fill words, both classes trimmed
  FrameAssembly big = assemble_reports(cfg, 1000, wants_of(200), dynamic, origins, elig);
  printf("  200 extra: %zu report grants, %zu refused, trims %u %u, starts %u %u, sizes %u %u\n",
         big.report.size(), big.refused.size(), big.trim[0], big.trim[1], big.dynamic[0].start,
         big.dynamic[1].start, big.dynamic[0].size, big.dynamic[1].size);
  if (big.report.size() != 175 || big.refused.size() != 26 || big.refused[0] != 177 || big.trim[0] != 2000 ||
      big.trim[1] != 88 || big.dynamic[0].start != 3796 || big.dynamic[1].start != 4808 ||
      big.dynamic[1].start + big.dynamic[1].size != 9720) {
    fail(name, "200 extra slots");
  }
  printf("test report trim: done\n");
}

// Power states of one port: timers, a wake, report grants and PWR_STATE
void test_power_block() {
  printf("test power block: cyclic sleep timers, wake, report grants and PWR_STATE\n");
  const std::string name = "power block";
  Model model(4, 256, 1024);
  ModelBus bus{model, name};
  uint64_t& cycle = bus.cycle;
  auto write = [&](uint16_t addr, uint32_t data) { bus.write(addr, data); };
  auto read = [&](uint16_t addr) { return bus.read(addr); };
  const uint16_t base = 0x100;
  write(base + 0x00, 2);
  write(base + 0x14, 4 | (8 << 8));
  OnuEntry onu;
  onu.valid = true;
  onu.report_alloc = 7;
  onu.sleep_frames = 2;
  onu.aware_frames = 0;
  uint32_t words[4];
  onu.encode(words);
  for (int w = 0; w < 4; w++) write(uint16_t(0x30 + 4 * w), words[w]);
  write(0x20, (5u << 16) | 1u);
  write(0x24, 2);
  write(base + 0x04, 1);
  write(base + 0x80, 5 | (2u << 8));
  write(base + 0x84, 5);

  // Sleep phases of two frames and aware phases of one, the first frame a boundary
  const char* expected = "SSASSASSA";
  std::string seen;
  uint32_t reports = 0;
  for (uint16_t frame = 1; frame <= 9; frame++) {
    cycle += 1000;
    model.snapshot(0, cycle, frame);
    cycle += 10;
    const uint32_t state = read(base + 0x84);
    seen += ((state >> 8) & 3) != 2 ? '?' : (state >> 10) & 1 ? 'A' : 'S';
    for (uint64_t beat : model.expected_map(0, frame)) {
      const GrantDesc grant = GrantDesc::decode(beat);
      if ((beat >> 60) == kDescGrant && grant.kind == 2 && grant.onu == 5) reports++;
    }
  }
  printf("  phases %s, %u report grants\n", seen.c_str(), reports);
  if (seen != expected || reports != 3) fail(name, "cyclic sleep phases");

  // A wake, then the woken ONU's report grant in the planned slot of the next frame
  model.wake_accepted((uint64_t(kDescWake) << 60) | (uint64_t(5) << 48), cycle);
  cycle += 1000;
  model.snapshot(0, cycle, 10);
  cycle += 10;
  const uint32_t woken = read(base + 0x84);
  const std::vector<uint64_t> map = model.expected_map(0, 10);
  printf("  after the wake: PWR_STATE 0x%08x, map of %zu beats\n", woken, map.size());
  if (woken != (5u | (1u << 11)) || map.size() != 2 || GrantDesc::decode(map[1]).kind != 2 ||
      GrantDesc::decode(map[1]).start != 12 || model.map_info(0, 10).dyn_start != 16) {
    fail(name, "woken ONU's report grant");
  }
  printf("test power block: done\n");
}

// Report plan at 2.5G with 20 slots of 514 words ahead of one of 6 words, computed by hand
void test_report_plan() {
  printf("test report plan: slots that do not fit are left out and a later slot that fits is planned\n");
  const std::string name = "report plan";
  Model model(4, 256, 1024);
  ModelBus bus{model, name};
  uint64_t& cycle = bus.cycle;
  auto write = [&](uint16_t addr, uint32_t data) { bus.write(addr, data); };
  const uint16_t base = 0x100;
  constexpr int kLarge = 20;
  write(base + 0x00, 1);
  write(base + 0x14, 255 | (255u << 8));
  write(base + 0x18, 1 | (1u << 8));
  for (int i = 0; i <= kLarge; i++) {
    OnuEntry onu;
    onu.valid = true;
    onu.profile = uint8_t(i < kLarge ? 0 : 1);
    onu.report_alloc = uint16_t(i);
    onu.doze_frames = 1;
    onu.aware_frames = 100;
    uint32_t words[4];
    onu.encode(words);
    for (int w = 0; w < 4; w++) write(uint16_t(0x30 + 4 * w), words[w]);
    write(0x20, (uint32_t(i) << 16) | 1u);
    write(0x24, 2);
  }
  write(base + 0x04, 1);
  for (int i = 0; i <= kLarge; i++) write(base + 0x80, uint32_t(i) | (1u << 8));

  // Slots of 514 words end at 514 (i + 1), so ONUs 0 to 17 fit in 9,720 words and 18 and 19 do not
  int planned_frames = 0;
  for (uint16_t frame = 1; frame <= 4; frame++) {
    cycle += 1000;
    model.snapshot(0, cycle, frame);
    cycle += 10;
    const MapInfo info = model.map_info(0, frame);
    std::vector<GrantDesc> reports;
    for (uint64_t beat : model.expected_map(0, frame)) {
      const GrantDesc grant = GrantDesc::decode(beat);
      if ((beat >> 60) == kDescGrant && grant.kind == 2) reports.push_back(grant);
    }
    printf("  frame %u: %zu report grants, %u refused, ds %u\n", frame, reports.size(), info.refused_reports,
           info.dyn_start);
    if (info.dyn_start == 0) continue;
    planned_frames++;
    bool slots_ok = reports.size() == 19 && info.dyn_start == 18 * 514 + 6 && info.refused_reports == 2;
    for (size_t r = 0; slots_ok && r < 18; r++) {
      slots_ok = reports[r].onu == r && reports[r].start == 514 * r + 510;
    }
    if (!slots_ok || reports.back().onu != kLarge || reports.back().start != 18 * 514 + 2) {
      fail(name, "plan of frame " + std::to_string(frame));
    }
  }
  if (planned_frames == 0) fail(name, "no frame planned the aware ONUs");
  printf("test report plan: done\n");
}

// Place windows by hand: fit, spill into the next frame, spill into the next cycle, carry and skips
void test_window_placement() {
  printf("test window placement: fits, spills, moves and skips at 2.5G\n");
  const std::string name = "window placement";
  PlaceInput in;
  in.cfg.rate = 1;
  in.cfg.cycle_len = 2;
  in.cfg.profile[0].guard = 4;
  in.cfg.profile[0].preamble = 8;
  in.cfg.report_words = 4;
  in.cal_region = 400;
  in.first_frame = 8;
  in.plan_end = {600, 600, 600, 600};
  std::array<bool, kMaxCycleFrames + 1> even{};
  for (int k = 0; k <= kMaxCycleFrames; k++) even[k] = k % 2 == 0;
  in.slots.push_back({0, even});

  // A window that fits ends the report region of its frame
  in.cfg.discovery_words = 2000;
  in.discovery_due = {true, false, false, false};
  PlaceResult out = place_windows(in);
  printf("  fit: w %u, ds %u %u, opened %d\n", out.windows[0].start, out.dyn_start[0], out.dyn_start[1],
         out.opened);
  if (!out.windows[0].valid || out.windows[0].start != 600 || out.dyn_start[0] != 2600 ||
      out.dyn_start[1] != 600 || out.opened != 1 || out.moved != 0 || out.skipped != 0) {
    fail(name, "window that fits");
  }

  // Spills of 580 words into odd frames, where the slot at word 0 is not due
  in.cfg.discovery_words = 9700;
  in.discovery_due = {true, true, true, true};
  in.ranging_onu = 5;
  out = place_windows(in);
  printf("  spill: windows %d %d %d %d, rs %u %u %u %u, ds %u %u %u %u, opened %d moved %d skipped %d\n",
         out.windows[0].valid, out.windows[1].valid, out.windows[2].valid, out.windows[3].valid,
         out.report_start[0], out.report_start[1], out.report_start[2], out.report_start[3], out.dyn_start[0],
         out.dyn_start[1], out.dyn_start[2], out.dyn_start[3], out.opened, out.moved, out.skipped);
  if (!out.windows[0].valid || out.windows[1].valid || !out.windows[2].valid || out.windows[3].valid ||
      out.windows[0].spill != 580 || out.windows[2].due_frame != 1 || out.report_start[1] != 580 ||
      out.report_start[3] != 580 || out.dyn_start[0] != 9720 || out.dyn_start[1] != 780 ||
      out.dyn_start[2] != 9720 || out.dyn_start[3] != 780 || out.opened != 2 || out.moved != 1 ||
      out.skipped != 3 || out.ranging_frame != -1 || out.carry != 0) {
    fail(name, "spills inside the cycle");
  }

  // The slot due in even frames keeps a window of frame 1 out, so it moves to frame 2
  in.discovery_due = {false, true, false, false};
  in.ranging_onu = -1;
  out = place_windows(in);
  printf("  slot: windows %d %d, moved %d\n", out.windows[1].valid, out.windows[2].valid, out.moved);
  if (out.windows[1].valid || !out.windows[2].valid || out.moved != 1 || out.skipped != 0) {
    fail(name, "due calendar slot under a spill");
  }

  // A spill into the next cycle, unless a commit is pending after the boundary
  in.cfg.cycle_len = 0;
  in.slots.clear();
  in.discovery_due = {true, false, false, false};
  out = place_windows(in);
  in.commit_after = true;
  const PlaceResult held = place_windows(in);
  printf("  next cycle: carry %u, with a commit after the boundary %d skipped\n", out.carry, held.skipped);
  if (!out.windows[0].valid || out.carry != 580 || held.windows[0].valid || held.skipped != 1) {
    fail(name, "spill into the next cycle");
  }

  // A carried window takes frame 0, so the discovery window of frame 0 moves to frame 1
  in.commit_after = false;
  in.cfg.cycle_len = 1;
  in.cfg.discovery_words = 1000;
  in.carry = 580;
  in.plan_end = {780, 600, 600, 600};
  in.ranging_onu = 9;
  out = place_windows(in);
  printf("  carry: rs %u, windows %d %d, ranging frame %d, moved %d, skipped %d\n", out.report_start[0],
         out.windows[0].valid, out.windows[1].valid, out.ranging_frame, out.moved, out.skipped);
  if (out.report_start[0] != 580 || out.windows[0].valid || !out.windows[1].valid ||
      out.windows[1].onu != kDiscoveryOnu || out.ranging_frame != -1 || out.moved != 1 || out.skipped != 1) {
    fail(name, "carried window");
  }
  printf("test window placement: done\n");
}

// Commit hold, window grants, ranging results, saturation, the ranging queue and EQD_FIFO
void test_window_block() {
  printf("test window block: commit hold, window grants, ranging results and EQD_FIFO\n");
  const std::string name = "window block";
  Model model(1, 256, 1024);
  ModelBus bus{model, name};
  uint64_t& cycle = bus.cycle;
  auto write = [&](uint16_t addr, uint32_t data) { bus.write(addr, data); };
  auto read = [&](uint16_t addr) { return bus.read(addr); };
  auto snap = [&](uint16_t frame) {
    cycle += 1000;
    const SnapInfo info = model.snapshot(0, cycle, frame);
    cycle += 10;
    return info;
  };
  auto window_of = [&](uint16_t frame) {
    for (uint64_t beat : model.expected_map(0, frame)) {
      if ((beat >> 60) == kDescGrant && GrantDesc::decode(beat).kind == 3) return GrantDesc::decode(beat);
    }
    return GrantDesc();
  };
  const uint16_t base = 0x100;

  // Discovery every other frame at 2.5G with N = 1, each window running 80 words into the next
  write(base + 0x00, 1);
  write(base + 0x14, 4 | (8 << 8));
  write(base + 0x28, 2 | (9800u << 16));
  write(base + 0x04, 1);
  SnapInfo info = snap(1);
  const GrantDesc first = window_of(1);
  write(base + 0x04, 1);
  info = snap(2);
  const uint32_t held = read(base + 0x04);
  const MapInfo second = model.map_info(0, 2);
  printf("  frame 1: window grant kind %u onu 0x%x start %u size %u, carry %u\n", first.kind, first.onu,
         first.start, first.size, model.window_carry(0));
  printf("  frame 2: commit held %d, COMMIT 0x%08x, ds %u\n", info.commit_held, held, second.dyn_start);
  if (first.kind != 3 || first.onu != 0xFF || first.tag != 0 || first.start != 12 || first.size != 4 ||
      !first.burst_first || first.report_request || model.window_carry(0) != 0 || !info.commit_held ||
      (held & 0xF3) != 0x31 || second.dyn_start != 80) {
    fail(name, "discovery window and commit hold");
  }
  info = snap(3);
  if (!info.commit_applied || window_of(3).kind != 3 || read(base + 0x64) != 2) fail(name, "held commit applied");

  // A ranging request finds its frame taken and is skipped, then discovery stops
  write(base + 0x88, 5);
  info = snap(4);
  printf("  frame 4: CNT_WIN_SKIP %u, STATUS 0x%03x\n", read(base + 0x6C), model.counters(0).status);
  if (read(base + 0x6C) != 1 || (model.counters(0).status & (1u << 9)) == 0 || model.range_queue(0) != 1) {
    fail(name, "skipped ranging window");
  }

  // Ranging at 10G without discovery, then results that match, repeat, miss and saturate
  Model ranging(1, 256, 1024);
  ModelBus rbus{ranging, name};
  auto rwrite = [&](uint16_t addr, uint32_t data) { rbus.write(addr, data); };
  auto rread = [&](uint16_t addr) { return rbus.read(addr); };
  auto result = [&](int onu, int frame, int32_t offset) {
    rbus.cycle += 5;
    ranging.rpt_accepted(0, (uint64_t(kDescRanging) << 60) | (uint64_t(onu) << 52) | (uint64_t(frame & 0xFF) << 44) |
                                (uint32_t(offset) & 0xFFFFF), rbus.cycle);
  };
  rwrite(base + 0x00, 2);
  rwrite(base + 0x28, 100u << 16);
  rwrite(base + 0x04, 1);
  const int onus[] = {5, 6, 7, 7, 7, 8, 9, 10, 11};
  for (int i = 0; i < 8; i++) rwrite(base + 0x88, uint32_t(onus[i]));
  rbus.cycle += 5;
  if (ranging.reg_write(base + 0x88, 12, rbus.cycle) != kRespSlvErr) fail(name, "ninth ranging request taken");
  const int32_t offsets[] = {100, -500, 0x7FFFF, 0x7FFFF, 0x7FFFF, 1, 2, 3, 4};
  for (int i = 0; i < 9; i++) {
    const uint16_t frame = uint16_t(0x1FE + i);
    rbus.cycle += 1000;
    ranging.snapshot(0, rbus.cycle, frame);
    if (i == 0) rwrite(base + 0x88, uint32_t(onus[8]));
    if (i == 1) result(6, frame - 1, 7);
    result(onus[i], frame, offsets[i]);
    if (i == 0) result(5, frame, 100);
  }
  rbus.cycle += 10;
  const uint32_t lost = rread(base + 0x70);
  const uint32_t dropped = rread(base + 0x48);
  const uint32_t status = ranging.counters(0).status;
  std::string fifo;
  uint32_t entries[9];
  for (int i = 0; i < 9; i++) {
    entries[i] = rread(base + 0x8C);
    char text[24];
    snprintf(text, sizeof(text), " %08x", entries[i]);
    fifo += text;
  }
  printf("  CNT_EQD_LOST %u, CNT_RANGING %u, STATUS 0x%03x, delay of ONU 7 0x%05x\n", lost, dropped, status,
         ranging.eqd(0, 7));
  printf("  EQD_FIFO%s\n", fifo.c_str());
  if (lost != 1 || dropped != 2 || (status & 0x700) != 0x500 || ranging.eqd(0, 7) != kEqdMax ||
      entries[0] != ((1u << 31) | (5u << 20) | 100) || entries[1] != ((1u << 31) | (6u << 20)) ||
      entries[4] != ((1u << 31) | (7u << 20) | kEqdMax) || entries[7] != ((1u << 31) | (10u << 20) | 3) ||
      entries[8] != 0 || rread(base + 0x64) != 9) {
    fail(name, "ranging results and EQD_FIFO");
  }
  printf("test window block: done\n");
}

// Window grant field and size, ranging frame bits from the map header, and a ranged ONU left out
void test_window_review() {
  printf("test window review: window field, window grant words, ranging frame bits and ranged ONUs\n");
  const std::string name = "window review";
  Model model(1, 256, 1024);
  ModelBus bus{model, name};
  uint64_t& cycle = bus.cycle;
  auto write = [&](uint16_t addr, uint32_t data) { bus.write(addr, data); };
  auto read = [&](uint16_t addr) { return bus.read(addr); };
  auto table = [&](unsigned tbl, unsigned index, const uint32_t words[4]) {
    write(0x20, (index << 16) | tbl);
    for (int w = 0; w < 4; w++) write(uint16_t(0x30 + 4 * w), words[w]);
    write(0x24, 2);
  };
  auto snap = [&](uint16_t frame) {
    cycle += 1000;
    const SnapInfo info = model.snapshot(0, cycle, frame);
    cycle += 10;
    return info;
  };
  auto grants_of = [&](uint16_t frame) {
    std::vector<GrantDesc> grants;
    for (uint64_t beat : model.expected_map(0, frame)) {
      if ((beat >> 60) == kDescGrant) grants.push_back(GrantDesc::decode(beat));
    }
    return grants;
  };
  auto result = [&](int onu, int frame, int32_t offset) {
    cycle += 5;
    model.rpt_accepted(0, (uint64_t(kDescRanging) << 60) | (uint64_t(onu) << 52) | (uint64_t(frame & 0xFF) << 44) |
                              (uint32_t(offset) & 0xFFFFF), cycle);
  };
  const uint16_t base = 0x100;

  // REPORT resets to 0x0404, and a write with no window grant words is refused
  const uint32_t reset_value = read(base + 0x2C);
  cycle += 5;
  const int refused = model.reg_write(base + 0x2C, 0x0004, cycle);
  printf("  REPORT reset 0x%04x, write of 0x0004 answered %d, then 0x%04x\n", reset_value, refused,
         read(base + 0x2C));
  if (reset_value != 0x0404 || refused != kRespSlvErr || read(base + 0x2C) != 0x0404) fail(name, "REPORT field");

  // 10G at N = 2, discovery in the first frame of every cycle, REPORT 0 with 6 window grant words
  write(base + 0x00, 2 | (1u << 4));
  write(base + 0x14, 4 | (8 << 8));
  write(base + 0x28, 2 | (2000u << 16));
  write(base + 0x2C, 0x0600);
  uint32_t words[4];
  OnuEntry onu;
  onu.valid = true;
  onu.calendar = true;
  onu.report_alloc = 40;
  onu.encode(words);
  table(1, 3, words);
  onu.calendar = false;
  onu.report_alloc = 50;
  onu.encode(words);
  table(1, 5, words);
  onu.report_alloc = 60;
  onu.encode(words);
  table(1, 6, words);
  SlaEntry sla;
  sla.valid = true;
  sla.onu = 3;
  sla.alloc_id = 500;
  sla.maximum = 1;
  sla.timing = 1;
  sla.encode(words);
  table(0, 40, words);
  sla.onu = 5;
  sla.alloc_id = 600;
  sla.fixed = 100;
  sla.maximum = 1000;
  sla.timing = 0;
  sla.encode(words);
  table(0, 50, words);
  CalEntry fixed;
  fixed.valid = true;
  fixed.alloc = 40;
  fixed.fixed_size = 20;
  fixed.encode(words);
  table(2, 0, words);
  write(base + 0x04, 1);

  // Refuse the calendar ONU once its entry is active. Range a dynamic ONU instead: its window moves
  // to frame 1, whose number a FRAME_NUM write changes to 40.
  write(base + 0x88, 6);
  snap(1);
  cycle += 5;
  const int calendar_resp = model.reg_write(base + 0x88, 3, cycle);
  const int flag_before = model.range_flag(0, 6);
  const bool ranged_dynamic = model.ranged_onu(0) == 6 && model.ranged_frame(0) == 1;
  snap(40);
  const std::vector<GrantDesc> first = grants_of(1);
  const std::vector<GrantDesc> second = grants_of(40);
  auto find = [](const std::vector<GrantDesc>& grants, uint8_t kind, uint8_t onu_index) {
    for (const GrantDesc& g : grants) {
      if (g.kind == kind && g.onu == onu_index) return g;
    }
    GrantDesc none;
    none.kind = 0xFF;
    return none;
  };
  const GrantDesc discovery = find(first, 3, 0xFF);
  const GrantDesc ranging = find(second, 3, 6);
  const uint32_t range_refused = read(base + 0x74);
  printf("  frame 1: discovery tag 0x%04x size %u start %u, calendar grant %d; frame 40: ranging tag 0x%04x size %u, "
         "calendar grant %d, flag %d then %d; calendar ONU request answered %d, CNT_RANGE_REFUSED %u\n",
         discovery.tag, discovery.size, discovery.start, find(first, 1, 3).kind == 1, ranging.tag, ranging.size,
         find(second, 1, 3).kind == 1, flag_before, model.range_flag(0, 6), calendar_resp, range_refused);
  if (discovery.kind != 3 || discovery.tag != 0 || discovery.size != 6 || discovery.start != 32 + 12 ||
      ranging.kind != 3 || ranging.tag != kWindowRanging || ranging.size != 6 || !ranged_dynamic ||
      find(first, 1, 3).kind != 1 || find(second, 1, 3).kind != 1 || flag_before != -1 ||
      model.range_flag(0, 6) != 40) {
    fail(name, "window grants and the ranged ONU");
  }
  if (calendar_resp != kRespSlvErr || range_refused != 1 || (model.counters(0).status & (1u << 11)) == 0 ||
      model.range_queue(0) != 0) {
    fail(name, "ranging request of the calendar ONU");
  }
  for (const std::vector<GrantDesc>* grants : {&first, &second}) {
    for (const GrantDesc& g : *grants) {
      if (g.kind == 2) fail(name, "report grant with REPORT 0");
    }
  }

  // A result for the boundary's numbering is dropped, one for the header's frame is applied
  result(6, 2, 50);
  result(6, 40, 70);

  // Range the dynamic ONU: no work item in its cycle, its window in the second frame, then served again
  write(base + 0x88, 5);
  snap(41);
  bool item = false;
  for (const auto* lane : {&model.last_job(0).lane0, &model.last_job(0).lane1}) {
    for (const GatherItem& g : *lane) item = item || g.index == 50;
  }
  snap(42);
  const bool dynamic = find(grants_of(41), 0, 5).kind == 0 || find(grants_of(42), 0, 5).kind == 0;
  const GrantDesc ranged = find(grants_of(42), 3, 5);
  snap(43);
  bool served = false;
  for (const auto* lane : {&model.last_job(0).lane0, &model.last_job(0).lane1}) {
    for (const GatherItem& g : *lane) served = served || g.index == 50;
  }
  const uint32_t dropped = read(base + 0x48);
  const uint32_t posted = read(base + 0x8C);
  printf("  ranged dynamic ONU: work item %d, dynamic grant %d, ranging tag 0x%04x, next cycle work item %d; "
         "CNT_RANGING %u, EQD_FIFO 0x%08x\n", item, dynamic, ranged.tag, served, dropped, posted);
  if (item || dynamic || ranged.tag != kWindowRanging || !served || find(grants_of(43), 0, 5).kind != 0) {
    fail(name, "ranged dynamic ONU");
  }
  if (dropped != 1 || posted != ((1u << 31) | (6u << 20) | 70)) fail(name, "ranging result of the header frame");
  printf("test window review: done\n");
}

// Ranging requests for ONUs of the active calendar, refused at the write and at the head of the queue
void test_range_refusal() {
  printf("test range refusal: RANGE_CMD checks, a commit at the boundary cycle and a refused queue head\n");
  const std::string name = "range refusal";
  Model model(1, 16, 64);
  ModelBus bus{model, name};
  uint64_t& cycle = bus.cycle;
  auto write = [&](uint16_t addr, uint32_t data) { bus.write(addr, data); };
  auto read = [&](uint16_t addr) { return bus.read(addr); };
  auto answer = [&](uint16_t addr, uint32_t data) {
    cycle += 5;
    return model.reg_write(addr, data, cycle);
  };
  auto table = [&](unsigned tbl, unsigned index, const uint32_t words[4]) {
    write(0x20, (index << 16) | tbl);
    for (int w = 0; w < 4; w++) write(uint16_t(0x30 + 4 * w), words[w]);
    write(0x24, 2);
  };
  auto snap = [&](uint16_t frame) {
    cycle += 1000;
    const SnapInfo info = model.snapshot(0, cycle, frame);
    cycle += 10;
    return info;
  };
  const uint16_t base = 0x100;
  const uint16_t range = base + 0x88;

  // 10G at N = 1 with ranging windows, calendar ONUs 2 and 3 and dynamic ONUs 4 and 5
  write(base + 0x00, 2);
  write(base + 0x28, 2000u << 16);
  uint32_t words[4];
  for (unsigned onu_index = 2; onu_index <= 5; onu_index++) {
    OnuEntry onu;
    onu.valid = true;
    onu.calendar = onu_index <= 3;
    onu.report_alloc = uint16_t(10 * onu_index);
    onu.encode(words);
    table(1, onu_index, words);
    SlaEntry sla;
    sla.valid = true;
    sla.onu = uint8_t(onu_index);
    sla.alloc_id = uint16_t(100 + onu_index);
    sla.maximum = onu.calendar ? 1 : 500;
    sla.fixed = onu.calendar ? 0 : 20;
    sla.timing = onu.calendar ? 2 : 0;
    sla.encode(words);
    table(0, 10 * onu_index, words);
  }
  CalEntry entry;
  entry.valid = true;
  entry.alloc = 20;
  entry.default_size = 30;
  entry.max_size = 60;
  entry.encode(words);
  table(2, 0, words);
  write(base + 0x04, 1);
  snap(1);

  // ONU 2 holds a used entry and is refused, ONU 3 holds none and is queued
  const int out_of_range = answer(range, 16);
  const int calendar = answer(range, 2);
  const int without_entry = answer(range, 3);
  printf("  ONU 16 answered %d, calendar ONU 2 %d, calendar ONU 3 without an entry %d, CNT_RANGE_REFUSED %u\n",
         out_of_range, calendar, without_entry, read(base + 0x74));
  if (out_of_range != kRespSlvErr || calendar != kRespSlvErr || without_entry != kRespOkay ||
      read(base + 0x74) != 1 || (model.counters(0).status & (1u << 11)) == 0 || model.counters(0).win_skip != 0) {
    fail(name, "checks at the write");
  }

  // A commit gives queued ONU 3 an entry: refused at the head at that boundary, and ONU 4 waits
  write(range, 4);
  entry.alloc = 30;
  entry.encode(words);
  table(2, 1, words);
  write(base + 0x04, 1);
  const SnapInfo applied = snap(2);
  const int head_ranged = model.ranged_onu(0);
  const size_t head_left = model.range_queue(0);
  snap(3);
  const int next_ranged = model.ranged_onu(0);
  printf("  commit applied %d: ranged ONU %d, %zu queued, then ranged ONU %d; CNT_RANGE_REFUSED %u, CNT_WIN_SKIP %u\n",
         applied.commit_applied, head_ranged, head_left, next_ranged, read(base + 0x74), read(base + 0x6C));
  if (!applied.commit_applied || head_ranged != -1 || head_left != 1 || next_ranged != 4 || read(base + 0x74) != 2 ||
      read(base + 0x6C) != 0) {
    fail(name, "refusal at the head of the queue");
  }

  // A write answered in the boundary cycle of a commit that gives ONU 5 an entry is judged with the
  // calendar before it, whether the model hears of it before or after that snapshot
  Model full = model;
  SlaEntry sla;
  sla.valid = true;
  sla.onu = 5;
  sla.alloc_id = 105;
  sla.maximum = 1;
  sla.timing = 2;
  SlaEntry deleted;
  deleted.encode(words);
  table(0, 50, words);
  write(0x20, (5u << 16) | 1);
  OnuEntry calendar_onu;
  calendar_onu.valid = false;
  calendar_onu.encode(words);
  for (int w = 0; w < 4; w++) write(uint16_t(0x30 + 4 * w), words[w]);
  write(0x24, 2);
  calendar_onu.valid = true;
  calendar_onu.calendar = true;
  calendar_onu.report_alloc = 50;
  calendar_onu.encode(words);
  table(1, 5, words);
  sla.encode(words);
  table(0, 50, words);
  entry.alloc = 50;
  entry.encode(words);
  table(2, 2, words);
  write(base + 0x04, 1);
  cycle += 1000;
  const uint64_t boundary = cycle;
  const int before_snap = model.reg_write(range, 5, boundary);
  const SnapInfo commit5 = model.snapshot(0, boundary, 4);
  const int after_snap = model.reg_write(range, 5, boundary);
  const int after_boundary = model.reg_write(range, 5, boundary + 1);
  cycle += 10;
  const size_t queued = model.range_queue(0);
  snap(5);
  printf("  commit applied %d: boundary-cycle writes answered %d and %d, a later one %d, %zu queued, then "
         "%zu queued and ranged ONU %d, CNT_RANGE_REFUSED %u\n", commit5.commit_applied, before_snap, after_snap,
         after_boundary, queued, model.range_queue(0), model.ranged_onu(0), read(base + 0x74));
  if (!commit5.commit_applied || before_snap != kRespOkay || after_snap != kRespOkay ||
      after_boundary != kRespSlvErr || model.range_queue(0) != 1 || model.ranged_onu(0) != -1 ||
      read(base + 0x74) != 4) {
    fail(name, "write in the boundary cycle of a commit");
  }

  // A full queue refuses a dynamic ONU without a count, a calendar ONU with one
  uint64_t full_cycle = cycle;
  for (int i = 0; i < 8; i++) {
    full_cycle += 5;
    if (full.reg_write(range, 4, full_cycle) != kRespOkay) fail(name, "queue of 8 not taken");
  }
  const int dynamic_full = full.reg_write(range, 4, full_cycle + 5);
  const int calendar_full = full.reg_write(range, 2, full_cycle + 10);
  uint32_t counted = 0;
  int resp = 0;
  full.reg_read(base + 0x74, full_cycle + 20, counted, resp);
  printf("  full queue: dynamic ONU answered %d, calendar ONU %d, CNT_RANGE_REFUSED %u\n", dynamic_full, calendar_full,
         counted);
  if (dynamic_full != kRespSlvErr || calendar_full != kRespSlvErr || counted != 3) fail(name, "full queue");

  // A write clears the counter, and STATUS [11] clears by writing 1
  write(base + 0x74, 0);
  write(base + 0x30, 1u << 11);
  cycle += 5;
  model.advance(cycle);
  if (read(base + 0x74) != 0 || (model.counters(0).status & (1u << 11)) != 0) fail(name, "counter and status clear");
  printf("test range refusal: done\n");
}

// Calendar ONU 2 of port 0 with a low-latency entry for alloc 20 (alloc-ID 300, default 10 and
// maximum 90 words), written into the shadow tables
void provision_low_latency(ModelBus& bus) {
  auto table = [&](unsigned tbl, unsigned index, const uint32_t words[4]) {
    bus.write(0x20, (index << 16) | tbl);
    for (int w = 0; w < 4; w++) bus.write(uint16_t(0x30 + 4 * w), words[w]);
    bus.write(0x24, 2);
  };
  uint32_t words[4];
  OnuEntry onu;
  onu.valid = true;
  onu.calendar = true;
  onu.report_alloc = 20;
  onu.encode(words);
  table(1, 2, words);
  SlaEntry sla;
  sla.valid = true;
  sla.onu = 2;
  sla.alloc_id = 300;
  sla.maximum = 1;
  sla.timing = 2;
  sla.encode(words);
  table(0, 20, words);
  CalEntry low;
  low.valid = true;
  low.alloc = 20;
  low.default_size = 10;
  low.max_size = 90;
  low.encode(words);
  table(2, 0, words);
}

// FRAME_NUM writes taken at a boundary, held under a window, and stored hints across a renumbering
void test_frame_load() {
  printf("test frame load: FRAME_NUM at the boundary, a hold under a window and hints across a renumbering\n");
  const std::string name = "frame load";
  Model model(1, 16, 64);
  ModelBus bus{model, name};
  uint64_t& cycle = bus.cycle;
  auto write = [&](uint16_t addr, uint32_t data) { bus.write(addr, data); };
  const uint16_t base = 0x100;
  const uint16_t frame_num = base + 0x08;

  // Take the load at a boundary as the frame timer does, numbering the frames after it
  uint16_t number = 0;
  auto snap = [&](bool boundary) {
    cycle += 1000;
    uint16_t value = 0;
    const bool taken = boundary && model.take_frame_load(0, cycle, 50, value);
    number = taken ? value : uint16_t(number + 1);
    model.snapshot(0, cycle, number);
    cycle += 10;
    return taken;
  };
  auto grant_size = [&](uint16_t frame, uint8_t onu) {
    for (uint64_t beat : model.expected_map(0, frame)) {
      const GrantDesc g = GrantDesc::decode(beat);
      if ((beat >> 60) == kDescGrant && g.kind == 1 && g.onu == onu) return int(g.size);
    }
    return -1;
  };

  // A write before the lock cycle was loaded at once and is not taken again
  model.reg_write(frame_num, 7, 40);

  // 10G at N = 2 with a low-latency entry for calendar ONU 2
  write(base + 0x00, 2 | (1u << 4));
  provision_low_latency(bus);
  write(base + 0x04, 1);
  number = 7;
  const bool first = snap(true);
  snap(false);

  // Hints for the next cycle, then a write taken at its boundary
  cycle += 5;
  model.hint_accepted(HintFields::encode(0, 300, uint16_t(number + 1), 41), cycle);
  cycle += 5;
  model.hint_accepted(HintFields::encode(0, 300, uint16_t(number + 2), 42), cycle);
  write(frame_num, 100);
  write(frame_num, 200);
  const bool taken = snap(true);
  const uint16_t renumbered = number;
  const int hinted = grant_size(renumbered, 2);
  snap(false);
  const int second_hint = grant_size(number, 2);
  printf("  unlocked load taken %d, boundary took %d and numbered frame %u, sizes %d then %d\n", first, taken,
         renumbered, hinted, second_hint);
  if (first || !taken || renumbered != 200 || hinted != 41 || second_hint != 42 || model.frame_load_pending(0)) {
    fail(name, "write taken at the boundary and hints of the old numbering");
  }

  // A write answered in the boundary cycle waits for the next boundary
  cycle += 1000;
  model.reg_write(frame_num, 500, cycle);
  uint16_t value = 0;
  const bool boundary_cycle = model.take_frame_load(0, cycle, 50, value);
  number = uint16_t(number + 1);
  model.snapshot(0, cycle, number);
  cycle += 10;
  snap(false);
  const bool next = snap(true);
  printf("  write in the boundary cycle taken there %d, at the next boundary %d as frame %u\n", boundary_cycle, next,
         number);
  if (boundary_cycle || !next || number != 500) fail(name, "write in the boundary cycle");

  // A hint is used in the frame it was accepted for, not in the later frame that takes its number
  cycle += 5;
  const uint16_t target = uint16_t(number + 3);
  model.hint_accepted(HintFields::encode(0, 300, target, 55), cycle);
  write(frame_num, uint16_t(number + 1));
  snap(false);
  snap(true);
  const int before = grant_size(number, 2);
  snap(false);
  const int named = grant_size(number, 2);
  snap(true);
  const int numbered = grant_size(number, 2);
  printf("  hint for frame %u, renumbered one frame back: sizes %d, %d, then %d in frame %u\n", target, before, named,
         numbered, number);
  if (before != 10 || named != 55 || numbered != 10 || number != target) fail(name, "stored hint across a renumbering");

  // At 2.5G with N = 1 a discovery window every other frame runs 80 words into the next cycle. A
  // write is held at the boundary that the window runs into, and a write pending after a boundary
  // keeps that boundary's window from running into the next cycle.
  Model held(1, 16, 64);
  ModelBus hold_bus{held, name};
  uint64_t& at = hold_bus.cycle;
  hold_bus.write(base + 0x00, 1);
  hold_bus.write(base + 0x14, 4 | (8 << 8));
  hold_bus.write(base + 0x28, 2 | (9800u << 16));
  hold_bus.write(base + 0x04, 1);
  auto hold_snap = [&](uint16_t frame, uint16_t& numbered) {
    at += 1000;
    uint16_t loaded = 0;
    const bool took = held.take_frame_load(0, at, 50, loaded);
    numbered = took ? loaded : frame;
    held.snapshot(0, at, numbered);
    return took;
  };
  uint16_t frame = 0;
  hold_snap(1, frame);
  const uint32_t carry = held.window_carry(0);
  hold_bus.write(frame_num, 900);
  const bool under_window = hold_snap(2, frame);
  held.reg_write(frame_num, 950, at + 1000);
  const bool after_hold = hold_snap(3, frame);
  const uint16_t taken_frame = frame;
  const uint64_t skipped = held.counters(0).win_skip;
  const uint32_t no_carry = held.window_carry(0);
  const bool later = hold_snap(901, frame);
  printf("  carry %u: write taken under the window %d, at the next boundary %d as frame %u with a write in its "
         "boundary cycle, carry %u and %llu skipped, that write taken %d as frame %u\n", carry, under_window,
         after_hold, taken_frame, no_carry, static_cast<unsigned long long>(skipped), later, frame);
  if (carry != 80 || under_window || !after_hold || taken_frame != 900 || no_carry != 0 || skipped != 1 || !later ||
      frame != 950) {
    fail(name, "write held under a window");
  }
  printf("test frame load: done\n");
}


// Stored hints discarded at a commit that changes the rate, kept at one that does not
void test_hint_rate_change() {
  printf("test hint rate change: stored hints at commits that keep, change, turn off and turn on the rate\n");
  const std::string name = "hint rate change";
  Model model(1, 16, 64);
  ModelBus bus{model, name};
  uint64_t& cycle = bus.cycle;
  auto write = [&](uint16_t addr, uint32_t data) { bus.write(addr, data); };
  const uint16_t base = 0x100;
  uint16_t frame = 0;
  auto snap = [&]() {
    cycle += 1000;
    model.snapshot(0, cycle, ++frame);
    return cycle;
  };
  auto hint = [&](uint16_t ahead, uint16_t size) {
    cycle += 5;
    model.hint_accepted(HintFields::encode(0, 300, uint16_t(frame + ahead), size), cycle);
  };
  auto low_latency_size = [&](uint16_t f) {
    for (uint64_t beat : model.expected_map(0, f)) {
      const GrantDesc g = GrantDesc::decode(beat);
      if ((beat >> 60) == kDescGrant && g.kind == 1 && g.onu == 2) return int(g.size);
    }
    return model.has_map(0, f) ? 0 : -1;
  };

  // 10G at N = 1 with a low-latency entry for calendar ONU 2
  write(base + 0x00, 2);
  provision_low_latency(bus);
  write(base + 0x04, 1);
  snap();

  // A commit that keeps the rate discards nothing
  hint(2, 41);
  write(base + 0x2C, 0x0405);
  write(base + 0x04, 1);
  snap();
  snap();
  const int kept = low_latency_size(frame);

  // A switch to 2.5G discards the hints of the next frames, also one accepted in its boundary cycle
  hint(2, 42);
  hint(3, 43);
  write(base + 0x00, 1);
  write(base + 0x04, 1);
  const uint64_t boundary = cycle + 1000;
  model.hint_accepted(HintFields::encode(0, 300, uint16_t(frame + 4), 44), boundary);
  snap();
  int switched[4] = {low_latency_size(frame), 0, 0, 0};
  for (int k = 1; k < 4; k++) switched[k] = (snap(), low_latency_size(frame));

  // Off for two frames, then on at 10G, with hints for frames after the port is on again
  hint(3, 45);
  hint(5, 46);
  write(base + 0x00, 0);
  write(base + 0x04, 1);
  snap();
  const bool off_map = model.has_map(0, frame);
  hint(3, 47);
  write(base + 0x00, 2);
  write(base + 0x04, 1);
  snap();
  int after_on[4];
  for (int& size : after_on) size = (snap(), low_latency_size(frame));
  model.advance(cycle + 10);
  const GlobalCounters& glb = model.global();
  printf("  kept %d; after the switch %d %d %d %d; map while off %d; after on %d %d %d %d; unknown %llu stale %llu\n",
         kept, switched[0], switched[1], switched[2], switched[3], off_map, after_on[0], after_on[1], after_on[2], after_on[3],
         (unsigned long long)glb.hint[kHintUnknown], (unsigned long long)glb.hint[kHintStale]);
  if (kept != 41) fail(name, "hint lost at a commit that keeps the rate");
  for (const int size : switched) {
    if (size != 10) fail(name, "hint used after a rate change");
  }
  if (off_map) fail(name, "map of a port that is off");
  for (const int size : after_on) {
    if (size != 10) fail(name, "hint used after the port was off");
  }
  if (glb.hint[kHintUnknown] != 1 || glb.hint[kHintStale] != 0 || glb.irq_glb != (1u << kHintUnknown)) {
    fail(name, "a discarded hint was counted, or the hint of a port that is off was not");
  }
  printf("test hint rate change: done\n");
}

// STATUS [17] from the cycle after a FRAME_NUM response to the boundary that takes the write
void test_frame_pending() {
  printf("test frame pending: STATUS [17] around the boundaries that take and hold FRAME_NUM writes\n");
  const std::string name = "frame pending";
  const uint16_t base = 0x100;
  const uint16_t frame_num = base + 0x08;
  constexpr uint64_t kLock = 50;

  // Bits of cycles first to last, as a string of 0 and 1
  auto bits_of = [&](Model& model, uint64_t first, uint64_t last) {
    std::string line;
    for (uint64_t c = first; c <= last; c++) line += model.frame_pending_at(0, c, kLock) ? '1' : '0';
    return line;
  };
  auto boundary = [&](Model& model, uint64_t at, uint16_t frame) {
    uint16_t value = 0;
    const bool taken = model.take_frame_load(0, at, kLock, value);
    model.snapshot(0, at, taken ? value : frame);
    return taken;
  };

  // 10G at N = 1, boundaries every 1000 cycles from cycle 1000
  Model model(1, 16, 64);
  ModelBus bus{model, name};
  bus.write(base + 0x00, 2);
  bus.write(base + 0x04, 1);
  model.reg_write(frame_num, 3, 40);
  boundary(model, 1000, 1);
  const std::string unlocked = bits_of(model, 41, 60);

  // Answered at S - 5, at S - 1, in S and twice before S
  model.reg_write(frame_num, 10, 1995);
  boundary(model, 2000, 2);
  const std::string before = bits_of(model, 1994, 2001);
  model.reg_write(frame_num, 20, 2999);
  boundary(model, 3000, 11);
  const std::string last_cycle = bits_of(model, 2998, 3001);
  model.reg_write(frame_num, 30, 4000);
  boundary(model, 4000, 21);
  boundary(model, 5000, 22);
  const std::string in_boundary = bits_of(model, 3999, 4002) + " " + bits_of(model, 4998, 5001);
  model.reg_write(frame_num, 40, 5500);
  model.reg_write(frame_num, 41, 5700);
  const bool second = boundary(model, 6000, 31);
  const std::string twice = bits_of(model, 5500, 5502) + " " + bits_of(model, 5699, 5702) + " " +
                            bits_of(model, 5998, 6001);
  printf("  unlocked %s, S-5 %s, S-1 %s, in S then at the next %s, twice %s\n", unlocked.c_str(), before.c_str(),
         last_cycle.c_str(), in_boundary.c_str(), twice.c_str());
  if (unlocked != std::string(20, '0')) fail(name, "a write to an unlocked port shows pending");
  if (before != "00111100") fail(name, "write answered at S - 5");
  if (last_cycle != "0000") fail(name, "write answered at S - 1");
  if (in_boundary != "0011 1100") fail(name, "write answered in the boundary cycle");
  if (!second || twice != "011 1111 1100") fail(name, "two writes before one boundary");

  // At 2.5G and N = 1 a discovery window every other frame runs into the next cycle, so a write
  // answered at S - 1 of a boundary that the window runs into is held to the next boundary
  Model held(1, 16, 64);
  ModelBus hold_bus{held, name};
  hold_bus.write(base + 0x00, 1);
  hold_bus.write(base + 0x14, 4 | (8 << 8));
  hold_bus.write(base + 0x28, 2 | (9800u << 16));
  hold_bus.write(base + 0x04, 1);
  boundary(held, 1000, 1);
  const uint32_t carry = held.window_carry(0);
  held.reg_write(frame_num, 900, 1999);
  const bool under_window = boundary(held, 2000, 2);
  const bool next = boundary(held, 3000, 3);
  const std::string hold = bits_of(held, 1998, 2002) + " " + bits_of(held, 2998, 3001);
  printf("  carry %u, write at S - 1 held %d and taken at the next boundary %d: %s\n", carry, !under_window, next,
         hold.c_str());
  if (carry == 0 || under_window || !next || hold != "00111 1100") fail(name, "write held under a window");
  printf("test frame pending: done\n");
}

}  // namespace

int main(int argc, char** argv) {
  const bool verbose = argc > 1 && std::string(argv[1]) == "-v";
  test_words();
  printf("test dr9: 64 jobs\n");
  run_scenario(scenario_dr9(), 64, verbose);
  for (int v = 0; v < 3; v++) {
    printf("test dr10 variant %d: 64 jobs\n", v);
    run_scenario(scenario_dr10(v), 64, verbose);
  }
  for (uint64_t seed = 1; seed <= 40; seed++) {
    const bool fairness = seed % 2 == 0;
    Scenario scen = scenario_random(seed, int(1 + (seed * 37) % 1024), !fairness, fairness);
    printf("test random seed %llu: %zu items, %s\n", (unsigned long long)seed, scen.entries.size(),
           fairness ? "fairness over 64 jobs" : "capacity and layout over 8 jobs");
    run_scenario(scen, fairness ? 64 : 8, verbose);
  }
  test_grant_cases();
  test_grant_shares();
  test_fill_capacity();
  test_block();
  test_registers();
  test_register_refusals();
  test_calendar_bit_rule();
  test_stale_sweep();
  test_writeback_timing();
  test_calendar_layout();
  test_calendar_refusal();
  test_hint_judge();
  test_calendar_block();
  test_history_window();
  test_epoch_refresh();
  test_report_trim();
  test_power_block();
  test_report_plan();
  test_window_placement();
  test_window_block();
  test_window_review();
  test_range_refusal();
  test_frame_load();
  test_hint_rate_change();
  test_frame_pending();
  printf("%s: %d failures\n", failures ? "FAILED" : "PASSED", failures);
  return failures ? 1 : 0;
}
