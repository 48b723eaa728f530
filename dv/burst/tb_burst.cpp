// Burst builder unit testbench

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <deque>
#include <map>
#include <set>
#include <type_traits>

#include "Vgd_burst.h"
#include "burst_bench.h"
#include "verilated.h"
#include "../cover/tb_coverage.h"

using namespace gd;

namespace burst_tb {

namespace {

// Packed struct widths and fields from the package
constexpr unsigned kCreditW = TB_CREDIT_W;
constexpr unsigned kRecW = 65 + kCreditW;
constexpr unsigned kWordsLsb = 1 + kCreditW;
constexpr unsigned kPortEvtShortened = 2;
constexpr unsigned kPortEvtW = 10;
constexpr int kMaxErrors = 12;

template <typename T>
uint64_t get_bits(const T& sig, unsigned lsb, unsigned width) {
  const uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  if constexpr (std::is_integral<T>::value) {
    return lsb >= 64 ? 0 : (uint64_t(sig) >> lsb) & mask;
  } else {
    uint64_t value = 0;
    for (unsigned i = 0; i < width; i++) {
      const unsigned bit = lsb + i;
      value |= uint64_t((sig[bit / 32] >> (bit % 32)) & 1u) << i;
    }
    return value;
  }
}

// Position of the list end flag and the frame tag of a calendar grant beat
constexpr unsigned kCalGrantLastBit = 57;
constexpr unsigned kCalFrameTagLsb = 58;
constexpr unsigned kFrameTagMask = 15;

template <typename T>
void set_bits(T& sig, unsigned lsb, unsigned width, uint64_t value) {
  if constexpr (std::is_integral<T>::value) {
    const uint64_t mask = (width >= 64 ? ~0ull : ((1ull << width) - 1)) << lsb;
    sig = T((uint64_t(sig) & ~mask) | ((value << lsb) & mask));
  } else {
    for (unsigned i = 0; i < width; i++) {
      const unsigned bit = lsb + i;
      const uint32_t one = 1u << (bit % 32);
      if ((value >> i) & 1) {
        sig[bit / 32] |= one;
      } else {
        sig[bit / 32] &= ~one;
      }
    }
  }
}

// port_cfg_t as the package packs it. The window fields are not read by the unit, so they carry
// values that no test relies on.
void put_cfg(Vgd_burst& top, const PortCfg& cfg, uint8_t report_words) {
  set_bits(top.port_cfg_i, 0, 17, cfg.nominal_period);
  set_bits(top.port_cfg_i, 17, 4, cfg.sync_tolerance);
  set_bits(top.port_cfg_i, 21, 16, 0xA5C3);
  set_bits(top.port_cfg_i, 37, 16, 0x3C5A);
  set_bits(top.port_cfg_i, 53, 8, report_words);
  set_bits(top.port_cfg_i, 61, 4, cfg.stale_limit);
  set_bits(top.port_cfg_i, 65, 8, cfg.poll_size);
  set_bits(top.port_cfg_i, 73, 4, cfg.poll_interval_log2);
  set_bits(top.port_cfg_i, 77, 16, cfg.snapshot_offset);
  for (int r = 0; r < kNumProfiles; r++) {
    const unsigned base = 93 + 17 * unsigned(r);
    set_bits(top.port_cfg_i, base, 8, cfg.profile[r].guard);
    set_bits(top.port_cfg_i, base + 8, 8, cfg.profile[r].preamble);
    set_bits(top.port_cfg_i, base + 16, 1, cfg.profile[r].fec);
  }
  set_bits(top.port_cfg_i, 144, 2, cfg.cycle_len);
  set_bits(top.port_cfg_i, 146, 2, cfg.rate);
}

void put_rec(Vgd_burst& top, int lane, const GrantRec& rec, const RecFill& fill) {
  const unsigned base = unsigned(lane) * kRecW;
  set_bits(top.grant_rec_i, base + 0, 1, rec.credit_write);
  set_bits(top.grant_rec_i, base + 1, kCreditW, rec.credit);
  set_bits(top.grant_rec_i, base + kWordsLsb, 2, fill.elig);
  set_bits(top.grant_rec_i, base + kWordsLsb + 2, 19, fill.fill);
  set_bits(top.grant_rec_i, base + kWordsLsb + 21, 19, rec.payload);
  set_bits(top.grant_rec_i, base + kWordsLsb + 40, 2, rec.profile);
  set_bits(top.grant_rec_i, base + kWordsLsb + 42, 8, rec.onu);
  set_bits(top.grant_rec_i, base + kWordsLsb + 50, 4, rec.gen);
  set_bits(top.grant_rec_i, base + kWordsLsb + 54, 10, rec.index);
}

// cal_grant_t, rep_grant_t and hist_trim_t as the package packs them
uint64_t cal_beat(const CalBeat& c) {
  return uint64_t(c.size) | uint64_t(c.start) << 16 | uint64_t(c.onu) << 32 | uint64_t(c.tag & 0x3FFF) << 40 |
         uint64_t(c.burst_first) << 54 | uint64_t(c.profile & 3) << 55;
}

constexpr uint64_t kCalLast = 1ull << kCalGrantLastBit;

// win_grant_t of one frame
constexpr unsigned kWinW = 42;

// Window field of a window grant in place of its tag, bit 53 of the grant set for ranging
uint16_t window_field(const WindowPlan& w) { return w.discovery ? 0 : 0x2000; }

uint64_t win_bits(const WindowPlan& w) {
  return uint64_t(w.size) | uint64_t(w.start) << 16 | uint64_t(w.onu) << 32 | uint64_t(w.discovery) << 40 |
         uint64_t(w.present) << 41;
}
constexpr uint64_t kRepLast = 1ull << 41;

uint64_t rep_beat(const RepEntry& r) {
  return uint64_t(r.start) | uint64_t(r.onu) << 16 | uint64_t(r.tag & 0x3FFF) << 24 | uint64_t(r.profile & 3) << 38 |
         uint64_t(r.planned) << 40;
}

// History trim of one dynamic grant
struct Trim {
  uint16_t index = 0;
  uint16_t frame = 0;
  uint16_t words = 0;
  bool operator==(const Trim& o) const { return index == o.index && frame == o.frame && words == o.words; }
  std::string str() const {
    return "index=" + std::to_string(index) + " frame=" + std::to_string(frame) + " words=" + std::to_string(words);
  }
};

Trim get_trim(const Vgd_burst& top) {
  Trim t;
  t.words = uint16_t(get_bits(top.hist_trim_o, 0, 16));
  t.frame = uint16_t(get_bits(top.hist_trim_o, 16, 16));
  t.index = uint16_t(get_bits(top.hist_trim_o, 32, 10));
  return t;
}

void put_summary(Vgd_burst& top, const JobSummary& sum) {
  set_bits(top.grant_summary_i, 0, 1, sum.overcommit);
  set_bits(top.grant_summary_i, 1, 20, sum.guaranteed);
  set_bits(top.grant_summary_i, 21, 20, sum.capacity);
}

HistWb get_wb(const Vgd_burst& top) {
  HistWb wb;
  wb.credit_write = get_bits(top.hist_wb_o, 0, 1);
  wb.credit = uint16_t(get_bits(top.hist_wb_o, 1, kCreditW));
  for (int k = 0; k < kMaxCycleFrames; k++) {
    wb.packed_words[k] = uint16_t(get_bits(top.hist_wb_o, kWordsLsb + 16 * unsigned(k), 16));
  }
  wb.cycle_len = uint8_t(get_bits(top.hist_wb_o, kWordsLsb + 64, 2));
  wb.first_frame = uint16_t(get_bits(top.hist_wb_o, kWordsLsb + 66, 16));
  wb.index = uint16_t(get_bits(top.hist_wb_o, kWordsLsb + 82, 10));
  return wb;
}

std::string wb_str(const HistWb& wb) {
  char text[160];
  std::snprintf(text, sizeof(text), "index=%u first=%u len=%u words=[%u %u %u %u] credit=%u cw=%d", wb.index,
                wb.first_frame, wb.cycle_len, wb.packed_words[0], wb.packed_words[1], wb.packed_words[2],
                wb.packed_words[3], wb.credit, wb.credit_write);
  return text;
}

std::string beat_str(uint64_t beat) {
  char text[200];
  const unsigned type = unsigned(beat >> 60);
  if (type == kDescGrant) return GrantDesc::decode(beat).str();
  if (type == kDescMapHeader) {
    std::snprintf(text, sizeof(text), "header port=%u frame=%u count=%u", unsigned(beat >> 58) & 3,
                  unsigned(beat >> 40) & 0xFFFF, unsigned(beat >> 24) & 0xFFFF);
    return text;
  }
  if (type == kDescTruncated) {
    std::snprintf(text, sizeof(text), "marker port=%u frame=%u sent=%u no_job=%u missed=%u", unsigned(beat >> 58) & 3,
                  unsigned(beat >> 40) & 0xFFFF, unsigned(beat >> 24) & 0xFFFF, unsigned(beat >> 16) & 1,
                  unsigned(beat) & 0xFFFF);
    return text;
  }
  std::snprintf(text, sizeof(text), "beat %016" PRIx64, beat);
  return text;
}

unsigned bit_rev(unsigned value, unsigned bits) {
  unsigned result = 0;
  for (unsigned i = 0; i < bits; i++) result |= ((value >> i) & 1u) << (bits - 1 - i);
  return result;
}

unsigned log2_of(unsigned value) {
  unsigned bits = 0;
  while ((1u << bits) < value) bits++;
  return bits;
}

// Wire words of a payload, written out apart from the model
uint32_t wire_of(uint32_t payload, bool fec) { return fec ? payload + 8 * ((payload + 53) / 54) : payload; }

bool has(const std::vector<uint64_t>& list, uint64_t value) {
  return std::find(list.begin(), list.end(), value) != list.end();
}

// One record step as it goes on the two lanes
struct Step {
  bool valid[2] = {false, false};
  GrantRec rec[2];
  bool last = false;
};

// Expected map of one frame
struct ExpMap {
  int job = 0;
  int frame_index = 0;
  uint16_t frame = 0;
  uint64_t snapshot_cycle = 0;
  uint64_t deadline_cycle = 0;
  bool late_reported = false;
  std::vector<uint64_t> beats;
  // Power side of the map
  std::vector<uint64_t> cal_list;
  std::vector<uint8_t> asleep;
  std::set<unsigned> burst_onus;
  std::vector<uint64_t> rep_list;
  std::vector<Trim> trims;
  std::vector<uint32_t> dyn_cut;
  // Place of the map in the stream, its frame tag, and the outcome of its tag checks
  uint64_t serial = 0;
  unsigned tag = 0;
  bool list_lost = false;
  bool dropped = false;
  bool pulsed = false;
};

// Calendar list as the bench offers it, of its map or of an earlier frame that has no map
struct CalList {
  uint64_t serial = 0;
  bool stale = false;
  std::vector<uint64_t> beats;
};

// Ranging grant of a built map header, as the window unit is told of it
struct Mark {
  uint8_t onu = 0;
  uint8_t frame = 0;
  bool operator==(const Mark& o) const { return onu == o.onu && frame == o.frame; }
  std::string str() const { return "ONU " + std::to_string(onu) + " frame bits " + std::to_string(frame); }
};

// One job from its boundary to its last map and write-back
struct Job {
  int id = 0;
  uint32_t k = 0;
  uint16_t first_frame = 0;
  int frames = 1;
  CyclePlan plan;
  std::vector<GrantRec> records;
  PackResult expect;
  std::vector<Step> steps;
  size_t next_step = 0;
  uint64_t start_cycle = 0;
  uint64_t place_cycle = ~0ull;
  std::map<uint16_t, HistWb> wb_due;
  std::map<uint16_t, HistWb> wb_seen;
  std::map<uint16_t, size_t> by_tag;
  // Payload words seen per record and frame in the received maps
  std::vector<std::array<uint32_t, kMaxCycleFrames>> seen_words;
  // Payload offset of each placed piece in its record, per frame
  std::array<std::vector<uint32_t>, kMaxCycleFrames> offsets;
  int maps_seen = 0;
  int shortened_seen = 0;
  bool late_reported = false;
  bool closed = false;
  // Held back for the next boundary, and then skipped as late
  bool late = false;
  bool skipped = false;
};

}  // namespace

struct Bench::Impl {
  ~Impl() {
    if (top) gd_cover::write(context.get());
  }

  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vgd_burst> top;
  uint64_t cycle = 0;
  int errors = 0;
  int printed = 0;
  std::string test;
  Timing timing;
  Rng rng{1};

  std::deque<Job> jobs;
  std::deque<ExpMap> maps;
  std::vector<uint64_t> rx_beats;

  // Held output beats while not ready
  bool map_held = false;
  uint64_t map_held_data = 0;
  bool map_held_last = false;
  bool wb_held = false;
  HistWb wb_held_value;

  uint64_t maps_checked = 0;
  uint64_t wbs_checked = 0;
  uint64_t grants_checked = 0;
  uint64_t pulses_seen = 0;
  uint64_t credit_width_errors = 0;
  uint64_t cycles_skipped = 0;
  uint64_t release_cycle = 0;

  // Power side
  std::deque<CalList> cal_lists;
  size_t cal_pos = 0;
  uint64_t next_serial = 0;
  uint64_t judge_serial = 0;
  unsigned awake_tag_next = 0;
  uint64_t maps_dropped = 0;
  uint64_t jobs_skipped = 0;
  uint64_t lists_discarded = 0;
  uint64_t pwr_ready_at = 0;
  std::vector<uint8_t> asleep_next;
  size_t maps_pulsed = 0;
  size_t maps_done = 0;
  std::deque<uint64_t> rep_beats;
  bool rep_offering = false;
  std::deque<std::pair<uint64_t, Trim>> trims_due;
  bool trim_held = false;
  Trim trim_held_value;
  uint64_t pulses_checked = 0;
  uint64_t trims_checked = 0;
  uint64_t reports_sent = 0;
  uint64_t cal_masked = 0;
  uint64_t windows_sent = 0;
  uint64_t ranged_dropped = 0;
  uint64_t marks_checked = 0;
  std::deque<std::pair<uint64_t, Mark>> marks_due;
  uint32_t covered = 0;

  void set_awake(const std::vector<uint8_t>& asleep) {
    for (int o = 0; o < kOnus; o++) set_bits(top->onu_awake_i, unsigned(o), 1, 1);
    for (uint8_t o : asleep) {
      if (o < kOnus) set_bits(top->onu_awake_i, o, 1, 0);
    }
  }

  void error(const std::string& text) {
    errors++;
    printed++;
    if (printed <= kMaxErrors) {
      std::printf("burst: %s: ERROR at cycle %" PRIu64 ": %s\n", test.c_str(), cycle, text.c_str());
    } else if (printed == kMaxErrors + 1) {
      std::printf("burst: %s: further errors are not printed\n", test.c_str());
    }
  }

  void tick() {
    top->clk_i = 1;
    top->eval();
    top->clk_i = 0;
    top->eval();
    cycle++;
  }

  void scramble_inputs() {
    for (int l = 0; l < 2; l++) {
      GrantRec junk;
      junk.index = uint16_t(rng.below(1024));
      junk.gen = uint8_t(rng.below(16));
      junk.onu = uint8_t(rng.below(256));
      junk.profile = uint8_t(rng.below(4));
      junk.payload = rng.below(1u << 19);
      junk.credit = uint16_t(rng.below(1u << kCreditW));
      junk.credit_write = rng.chance(0.5);
      RecFill junk_fill;
      junk_fill.fill = rng.below(1u << 19);
      junk_fill.elig = uint8_t(rng.below(4));
      put_rec(*top, l, junk, junk_fill);
    }
    JobSummary junk_sum;
    junk_sum.capacity = rng.below(1u << 20);
    junk_sum.guaranteed = rng.below(1u << 20);
    junk_sum.overcommit = rng.chance(0.5);
    put_summary(*top, junk_sum);
  }

  // Regions and window grants that no placement has ended with
  void put_junk_regions() {
    for (int k = 0; k < kMaxCycleFrames; k++) {
      set_bits(top->dyn_start_i, 16 * unsigned(k), 16, rng.below(1u << 16));
      WindowPlan win;
      win.present = rng.chance(0.5);
      win.discovery = rng.chance(0.5);
      win.onu = uint8_t(rng.below(256));
      win.start = uint16_t(rng.below(1u << 16));
      win.size = uint16_t(rng.below(1u << 16));
      set_bits(top->win_plan_i, kWinW * unsigned(k), kWinW, win_bits(win));
    }
  }

  void reset(const PortCfg& cfg) {
    if (top) gd_cover::write(context.get());
    top.reset();
    context = std::make_unique<VerilatedContext>();
    context->randReset(2);
    context->randSeed(int(timing.seed & 0x7FFFFFFF));
    top = std::make_unique<Vgd_burst>(context.get(), "tb");
    cycle = 0;
    top->clk_i = 0;
    top->rst_ni = 0;
    top->frame_evt_i = 0;
    put_cfg(*top, cfg, 0);
    for (int k = 0; k < kMaxCycleFrames; k++) set_bits(top->dyn_start_i, 16 * unsigned(k), 16, 0);
    for (int k = 0; k < kMaxCycleFrames; k++) set_bits(top->win_plan_i, kWinW * unsigned(k), kWinW, 0);
    top->place_done_i = 0;
    top->job_late_i = 0;
    top->grant_rec_valid_i = 0;
    top->grant_job_last_i = 0;
    top->hist_wb_ready_i = 0;
    top->map_tready_i = 0;

    // Calendar lists, power states and report lists follow the maps
    top->cal_grant_i = kCalLast;
    top->cal_grant_valid_i = 0;
    set_awake({});
    top->onu_awake_tag_i = 0;
    top->pwr_frame_ready_i = 0;
    top->rep_grant_i = kRepLast;
    top->rep_grant_valid_i = 0;
    top->hist_trim_ready_i = 0;
    scramble_inputs();
    top->eval();
    for (int i = 0; i < 5; i++) tick();
    top->rst_ni = 1;
    top->eval();
    for (int i = 0; i < 5; i++) tick();
  }

  // Put the records of a job into work-list order and steps
  void order_records(Job& job) {
    const CyclePlan& plan = job.plan;
    std::vector<GrantRec> lanes[2];
    if (!plan.lane.empty()) {
      int steps = 0;
      for (size_t i = 0; i < plan.records.size(); i++) steps = std::max(steps, plan.step[i] + 1);
      job.steps.assign(size_t(steps), Step());
      for (size_t i = 0; i < plan.records.size(); i++) {
        Step& step = job.steps[size_t(plan.step[i])];
        step.valid[plan.lane[i]] = true;
        step.rec[plan.lane[i]] = plan.records[i];
      }
    } else {
      const unsigned half = unsigned(kAllocs / 2);
      const unsigned rot = bit_rev(job.k % half, log2_of(half));
      for (const GrantRec& rec : plan.records) lanes[rec.index & 1].push_back(rec);
      for (auto& lane : lanes) {
        std::stable_sort(lane.begin(), lane.end(), [&](const GrantRec& a, const GrantRec& b) {
          return ((unsigned(a.index >> 1) - rot) % half) < ((unsigned(b.index >> 1) - rot) % half);
        });
      }
      const size_t steps = std::max(lanes[0].size(), lanes[1].size());
      job.steps.assign(steps, Step());
      for (int l = 0; l < 2; l++) {
        for (size_t s = 0; s < lanes[l].size(); s++) {
          job.steps[s].valid[l] = true;
          job.steps[s].rec[l] = lanes[l][s];
        }
      }
    }
    if (job.steps.empty()) job.steps.push_back(Step());
    job.steps.back().last = true;
    for (const Step& step : job.steps) {
      for (int l = 0; l < 2; l++) {
        if (step.valid[l]) job.records.push_back(step.rec[l]);
      }
    }
  }

  void open_job(CyclePlan& plan, uint32_t k, uint16_t first_frame, int id) {
    Job job;
    job.id = id;
    job.k = k;
    job.first_frame = first_frame;
    job.plan = plan;
    job.frames = plan.cfg.frames();
    order_records(job);
    PackParams params;
    params.cfg = plan.cfg;
    params.dyn_start = plan.dyn_start;
    params.first_frame = first_frame;
    params.k = k;
    params.num_onus = kOnus;
    job.expect = pack(job.records, params);
    for (const HistWb& wb : job.expect.writebacks) job.wb_due[wb.index] = wb;
    for (size_t i = 0; i < job.records.size(); i++) {
      job.by_tag[uint16_t((job.records[i].gen & 0xF) << 10 | job.records[i].index)] = i;
    }
    job.seen_words.assign(job.records.size(), std::array<uint32_t, kMaxCycleFrames>{});

    // Offset of each placed piece in its record's payload
    std::vector<uint32_t> consumed(job.records.size(), 0);
    for (int f = 0; f < kMaxCycleFrames; f++) {
      for (const GrantDesc& g : job.expect.frame_grants[f]) {
        auto found = job.by_tag.find(g.tag);
        const size_t at = found == job.by_tag.end() ? 0 : found->second;
        job.offsets[f].push_back(consumed[at]);
        consumed[at] += g.size;
      }
    }
    job.start_cycle = cycle + 1 + rng.range(timing.record_delay_min, timing.record_delay_max);
    job.late = std::find(timing.late_jobs.begin(), timing.late_jobs.end(), id) != timing.late_jobs.end();
    if (job.late) job.start_cycle = ~0ull;
    uint32_t grants = 0;
    for (int f = 0; f < job.frames; f++) grants += uint32_t(job.expect.frame_grants[f].size());
    std::printf("burst: %s: job %d K=%u F=%u N=%d rate=%u records=%zu steps=%zu grants=%u write-backs=%zu shortened=%zu\n",
                test.c_str(), id, k, first_frame, job.frames, plan.cfg.rate, job.records.size(), job.steps.size(),
                grants, job.expect.writebacks.size(), job.expect.shortened.size());
    jobs.push_back(std::move(job));
  }

  // Reference map of one frame with the power view of its plan: calendar grants of sleeping
  // ONUs left out, planned and extra report slots, and dynamic grants trimmed and shifted
  void plan_map(Job& job, int k, uint16_t frame, ExpMap& exp) {
    const CyclePlan& plan = job.plan;
    const PortCfg& cfg = plan.cfg;
    const FramePower& pw = plan.power[size_t(k)];
    const int64_t frame_len = cfg.frame_words();
    const int64_t region = plan.dyn_start[size_t(k)];
    const std::set<unsigned> asleep(pw.asleep.begin(), pw.asleep.end());
    exp.asleep = pw.asleep;

    // The ONU of a ranging window loses its report grant in the window's frame. It holds no
    // calendar entry, so it has no calendar grant to lose.
    const WindowPlan& win = plan.window[size_t(k)];
    const bool ranging = win.present && !win.discovery;
    const auto ranged = [&](unsigned onu) { return ranging && onu == win.onu; };
    if (ranging) marks_due.push_back({exp.serial, Mark{win.onu, uint8_t(frame & 0xFF)}});

    // Calendar list and the grants kept
    std::vector<GrantDesc> cal;
    for (const CalBeat& c : pw.cal) {
      exp.cal_list.push_back(cal_beat(c));
      if (asleep.count(c.onu)) {
        cal_masked++;
        covered |= kCoverMasked;
        continue;
      }
      if (ranged(c.onu)) error("calendar grant of the ranged ONU " + std::to_string(c.onu) + " in the stimulus");
      GrantDesc g;
      g.kind = 1;
      g.profile = c.profile;
      g.burst_first = c.burst_first;
      g.tag = c.tag;
      g.onu = c.onu;
      g.start = c.start;
      g.size = c.size;
      cal.push_back(g);
      exp.burst_onus.insert(c.onu);
    }
    exp.cal_list.push_back(kCalLast);

    // Trimmable words of each dynamic grant, from the fill words of its record
    const std::vector<GrantDesc>& dyn = job.expect.frame_grants[size_t(k)];
    std::vector<int64_t> trim(dyn.size(), 0);
    std::vector<int> elig(dyn.size(), 0);
    std::vector<uint16_t> index(dyn.size(), 0);
    int64_t end = region;
    int64_t trim_be = 0;
    int64_t trim_na = 0;
    for (size_t i = 0; i < dyn.size(); i++) {
      const GrantDesc& g = dyn[i];
      const GrantRec& rec = job.records[job.by_tag.at(g.tag)];
      auto f = plan.fills.find(rec.index);
      const int64_t fill = f == plan.fills.end() ? 0 : f->second.fill;
      elig[i] = f == plan.fills.end() ? 0 : f->second.elig;
      index[i] = rec.index;
      const int64_t size = g.size;
      const int64_t offset = job.offsets[size_t(k)][i];
      const int64_t from_fill = std::max<int64_t>(0, std::min<int64_t>(size, offset + size - (int64_t(rec.payload) - fill)));
      trim[i] = std::min<int64_t>(size - 1, from_fill);
      const bool fec = cfg.profile[g.profile].fec;
      const int64_t words = int64_t(wire_of(uint32_t(size), fec)) - int64_t(wire_of(uint32_t(size - trim[i]), fec));
      if (elig[i] == 2) trim_be += words;
      if (elig[i] == 1) trim_na += words;
      end = int64_t(g.start) + wire_of(g.size, fec);
      exp.burst_onus.insert(g.onu);
    }

    // Planned slots, then extra slots while they fit the room behind the last grant and the trims
    std::vector<GrantDesc> planned;
    std::vector<GrantDesc> extra;
    int64_t extra_words = 0;
    bool fit = true;
    for (const RepEntry& r : pw.reports) {
      exp.rep_list.push_back(rep_beat(r));
      if (ranged(r.onu)) {
        ranged_dropped++;
        covered |= kCoverRanged;
        continue;
      }
      GrantDesc g;
      g.kind = 2;
      g.profile = r.profile;
      g.burst_first = true;
      g.report_request = true;
      g.tag = r.tag;
      g.onu = r.onu;
      g.size = plan.report_words;
      if (r.planned) {
        g.start = r.start;
        planned.push_back(g);
        continue;
      }
      const int64_t slot = cfg.overhead(r.profile) + wire_of(plan.report_words, cfg.profile[r.profile].fec);
      if (fit && extra_words + slot <= (frame_len - end) + trim_be + trim_na) {
        g.start = uint16_t(region + extra_words + cfg.overhead(r.profile));
        extra.push_back(g);
        extra_words += slot;
      } else {
        fit = false;
        covered |= kCoverExtraDropped;
      }
    }
    exp.rep_list.push_back(kRepLast);
    if (!planned.empty()) covered |= kCoverPlanned;
    if (!extra.empty()) covered |= kCoverExtra;

    // Window grant, after the planned slots and before the extra slots behind the window
    std::vector<GrantDesc> window;
    if (win.present) {
      GrantDesc g;
      g.kind = 3;
      g.burst_first = true;
      g.tag = window_field(win);
      g.onu = win.discovery ? 0xFF : win.onu;
      g.start = win.start;
      g.size = win.size;
      window.push_back(g);
      windows_sent++;
      covered |= kCoverWindow;
      if (region == frame_len) covered |= kCoverWindowFull;
      if (win.start - cfg.overhead(0) + int64_t(win.length) > frame_len) covered |= kCoverWindowSpill;
      if (!extra.empty()) covered |= kCoverExtraAfterWindow;
      if (region == frame_len && !fit) covered |= kCoverFullExtraDropped;
    }
    if (k == 0 && plan.window_in) covered |= kCoverWindowIn;

    // Trim best-effort, then non-assured grants, and shift every grant behind the extra slots
    const int64_t need = std::max<int64_t>(0, extra_words - (frame_len - end));
    if (!extra.empty() && need == 0) covered |= kCoverNoTrim;
    if (need > 0 && need == trim_be + trim_na) covered |= kCoverEveryFill;
    int64_t need_class[3] = {0, std::max<int64_t>(0, need - trim_be), need};
    int64_t freed_before = 0;
    std::vector<GrantDesc> shifted;
    for (size_t i = 0; i < dyn.size(); i++) {
      GrantDesc g = dyn[i];
      const bool fec = cfg.profile[g.profile].fec;
      int64_t cut = 0;
      int64_t freed = 0;
      if (elig[i] == 1 || elig[i] == 2) {
        int64_t& left = need_class[elig[i]];
        cut = std::min<int64_t>(trim[i], left);
        freed = int64_t(wire_of(g.size, fec)) - int64_t(wire_of(uint32_t(g.size - cut), fec));
        left = std::max<int64_t>(0, left - freed);
      }
      g.start = uint16_t(int64_t(g.start) + extra_words - freed_before);
      g.size = uint16_t(g.size - cut);
      freed_before += freed;
      shifted.push_back(g);
      exp.dyn_cut.push_back(uint32_t(cut));
      if (cut) {
        exp.trims.push_back(Trim{index[i], uint16_t(job.first_frame + k), uint16_t(cut)});
        covered |= elig[i] == 2 ? kCoverTrimBestEffort : kCoverTrimNonAssured;
        if (cut < trim[i]) covered |= kCoverTrimPart;
        if (fec) covered |= kCoverTrimFec;
      }
    }

    const size_t count = cal.size() + planned.size() + window.size() + extra.size() + shifted.size();
    exp.beats.push_back(encode_map_header(kPort, frame, uint16_t(count)));
    for (const auto* list : {&cal, &planned, &window, &extra, &shifted}) {
      for (const GrantDesc& g : *list) exp.beats.push_back(g.encode());
    }
    reports_sent += planned.size() + extra.size();
  }

  Job* job_by_id(int id) {
    for (Job& job : jobs) {
      if (job.id == id) return &job;
    }
    return nullptr;
  }

  // Check that the grants of one received map are laid out as bursts
  void check_layout(Job& job, int frame_index, const std::vector<uint64_t>& beats, const ExpMap& exp) {
    const PortCfg& cfg = job.plan.cfg;
    const int64_t frame_len = cfg.frame_words();
    const int64_t region = job.plan.dyn_start[frame_index];
    int64_t prev_end = region;
    bool have_prev = false;
    GrantDesc prev;
    std::set<unsigned> onus;
    size_t dyn_seen = 0;
    int64_t prev_start = -1;
    const std::string where = "frame index " + std::to_string(frame_index) + " of job " + std::to_string(job.id);

    // Words of the frame that windows keep quiet
    std::vector<std::pair<int64_t, int64_t>> quiet;
    const WindowPlan& win = job.plan.window[size_t(frame_index)];
    if (win.present) {
      const int64_t w = int64_t(win.start) - cfg.overhead(0);
      quiet.push_back({w, std::min<int64_t>(frame_len, w + win.length)});
    }
    if (frame_index > 0) {
      const WindowPlan& before = job.plan.window[size_t(frame_index - 1)];
      const int64_t over = int64_t(before.start) - cfg.overhead(0) + int64_t(before.length) - frame_len;
      if (before.present && over > 0) quiet.push_back({0, over});
    } else if (job.plan.window_in) {
      quiet.push_back({0, int64_t(job.plan.window_in)});
    }

    for (size_t i = 1; i < beats.size(); i++) {
      if ((beats[i] >> 60) != kDescGrant) {
        error("beat " + std::to_string(i) + " of the map is not a grant, " + where);
        continue;
      }
      const GrantDesc g = GrantDesc::decode(beats[i]);
      grants_checked++;
      const std::string id = where + ", grant " + std::to_string(i - 1) + " " + g.str();
      if (int64_t(g.start) <= prev_start) error("grant start not after the one before in " + id);
      prev_start = g.start;

      // The window grant opens its window, and no other burst has a word in a quiet span
      if (g.kind == 3) {
        if (!win.present || g.profile != 0 || !g.burst_first || g.report_request || g.tag != window_field(win) ||
            g.onu != (win.discovery ? 0xFF : win.onu) || g.start != win.start || g.size != win.size) {
          error("window grant out of place in " + id);
        }
        continue;
      }
      if (g.profile < kNumProfiles) {
        const int64_t open = int64_t(g.start) - (g.burst_first ? cfg.overhead(g.profile) : 0);
        const int64_t close = int64_t(g.start) + wire_of(g.size, cfg.profile[g.profile].fec);
        for (const auto& span : quiet) {
          if (open < span.second && close > span.first) {
            error("grant has words in the quiet span [" + std::to_string(span.first) + ", " +
                  std::to_string(span.second) + ") in " + id);
          }
        }
      }

      // Calendar grants keep their slots, and report grants form bursts of their own
      if (g.kind == 1) {
        if (std::find(exp.asleep.begin(), exp.asleep.end(), g.onu) != exp.asleep.end()) {
          error("calendar grant of a sleeping ONU in " + id);
        }
        if (!onus.insert(g.onu).second) error("second burst of one ONU in one frame in " + id);
        continue;
      }
      if (g.kind == 2) {
        if (!g.report_request || !g.burst_first || g.size != job.plan.report_words) {
          error("report grant fields out of place in " + id);
        }
        if (!onus.insert(g.onu).second) error("second burst of one ONU in one frame in " + id);
        if (g.start >= region) {
          const int64_t open = int64_t(g.start) - cfg.overhead(g.profile);
          if (open < prev_end) error("extra report slot overlaps the one before it in " + id);
          prev_end = int64_t(g.start) + wire_of(g.size, cfg.profile[g.profile].fec);
        } else if (int64_t(g.start) + wire_of(g.size, cfg.profile[g.profile].fec) > region) {
          error("planned report slot runs into the dynamic region in " + id);
        }
        continue;
      }
      const uint32_t cut = dyn_seen < exp.dyn_cut.size() ? exp.dyn_cut[dyn_seen] : 0;
      dyn_seen++;
      if (g.kind != 0 || !g.report_request || g.size == 0 || g.profile >= kNumProfiles) {
        error("grant fields out of place in " + id);
      }
      auto found = job.by_tag.find(g.tag);
      if (found == job.by_tag.end()) {
        error("grant for a tag that has no record in " + id);
        continue;
      }
      const GrantRec& rec = job.records[found->second];
      if (rec.onu != g.onu || rec.profile != g.profile) error("grant ONU or profile differs from its record in " + id);
      job.seen_words[found->second][frame_index] += g.size + cut;
      const bool fec = cfg.profile[g.profile].fec;
      const int64_t end = int64_t(g.start) + wire_of(g.size, fec);
      if (g.burst_first) {
        const int64_t open = int64_t(g.start) - cfg.overhead(g.profile);
        if (open < prev_end) error("burst overlaps the previous burst or the region start in " + id);
        if (!onus.insert(g.onu).second) error("second burst of one ONU in one frame in " + id);
      } else if (!have_prev || prev.onu != g.onu || int64_t(g.start) != prev_end) {
        error("grant does not continue the burst before it in " + id);
      }
      if (end > frame_len) error("burst runs past the frame end in " + id);
      prev_end = end;
      prev = g;
      have_prev = true;
    }
  }

  // Compare one received map with the expected one
  void finish_map(const std::vector<uint64_t>& beats) {
    if (maps.empty()) {
      error("a whole map arrived with no map due, header " + beat_str(beats[0]));
      return;
    }
    ExpMap exp = maps.front();
    maps.pop_front();
    maps_done++;
    const std::string where = "map of frame " + std::to_string(exp.frame) + " (job " + std::to_string(exp.job) +
                              ", frame index " + std::to_string(exp.frame_index) + ")";

    // A dropped map is one truncation marker that names its frame. Its grants stay granted, so the
    // job's own checks count them from the reference map.
    if (exp.dropped) {
      const uint64_t marker = uint64_t(kDescTruncated) << 60 | uint64_t(kPort) << 58 | uint64_t(exp.frame) << 40 | 1;
      if (beats.size() != 1 || beats[0] != marker) {
        error(where + " was dropped, so one marker " + beat_str(marker) + " is expected, seen " + beat_str(beats[0]) +
              " and " + std::to_string(beats.size() - 1) + " more beats");
      }
      Job* job = job_by_id(exp.job);
      if (job) {
        check_layout(*job, exp.frame_index, exp.beats, exp);
        job->maps_seen++;
      }
      return;
    }
    maps_checked++;

    // Header
    const uint64_t header = beats[0];
    const unsigned count = unsigned(header >> 24) & 0xFFFF;
    if ((header >> 60) != kDescMapHeader || ((header >> 58) & 3) != unsigned(kPort) ||
        ((header >> 40) & 0xFFFF) != exp.frame || (header & 0xFFFFFF) != 0 || ((header >> 56) & 3) != 0) {
      error(where + " has header " + beat_str(header));
    }
    if (count + 1 != beats.size()) {
      error(where + " has grant_count " + std::to_string(count) + " but " + std::to_string(beats.size() - 1) +
            " grant beats");
    }
    Job* job = job_by_id(exp.job);
    if (job) {
      check_layout(*job, exp.frame_index, beats, exp);
      job->maps_seen++;
    }

    // Model
    if (beats != exp.beats) {
      size_t i = 0;
      while (i < beats.size() && i < exp.beats.size() && beats[i] == exp.beats[i]) i++;
      std::string text = where + " differs from the model at beat " + std::to_string(i) + ": expected " +
                         (i < exp.beats.size() ? beat_str(exp.beats[i]) : std::string("end of map")) + ", seen " +
                         (i < beats.size() ? beat_str(beats[i]) : std::string("end of map")) + " (" +
                         std::to_string(exp.beats.size()) + " beats expected, " + std::to_string(beats.size()) +
                         " seen)";
      error(text);
    }
  }

  void take_map_beat(uint64_t data, bool last) {
    if (rx_beats.empty()) {
      if (maps.empty() || maps.front().snapshot_cycle >= cycle) {
        error("map beat before the snapshot of its frame: " + beat_str(data));
      }
    }
    rx_beats.push_back(data);
    if (rx_beats.size() > 4096) {
      error("map runs on without tlast");
      rx_beats.clear();
      return;
    }
    if (last) {
      finish_map(rx_beats);
      rx_beats.clear();
    }
  }

  void take_wb(const HistWb& wb) {
    wbs_checked++;
    Job* owner = nullptr;
    for (Job& job : jobs) {
      if (!job.closed && job.wb_due.size() > job.wb_seen.size()) {
        owner = &job;
        break;
      }
    }
    if (!owner) {
      error("write-back with none due: " + wb_str(wb));
      return;
    }
    auto due = owner->wb_due.find(wb.index);
    if (due == owner->wb_due.end() || owner->wb_seen.count(wb.index)) {
      error("write-back of job " + std::to_string(owner->id) + " for an entry with none due or a second one: " +
            wb_str(wb));
      return;
    }
    owner->wb_seen[wb.index] = wb;
    const HistWb& exp = due->second;
    bool same = exp.first_frame == wb.first_frame && exp.cycle_len == wb.cycle_len &&
                exp.credit_write == wb.credit_write;
    for (int k = 0; k < owner->frames; k++) same = same && exp.packed_words[k] == wb.packed_words[k];
    if (!same) error("write-back differs from the model: expected " + wb_str(exp) + ", seen " + wb_str(wb));

    // A credit above the field of the package is reported on its own, so that other errors stay visible
    if (same && exp.credit_write && exp.credit != wb.credit) {
      if (exp.credit >> kCreditW && wb.credit == (exp.credit & ((1u << kCreditW) - 1))) {
        credit_width_errors++;
        if (credit_width_errors <= 3) {
          error("write-back credit " + std::to_string(exp.credit) + " of the model does not fit the " +
                std::to_string(kCreditW) + "-bit credit_t of gd_pkg: " + wb_str(wb));
        } else {
          errors++;
        }
      } else {
        error("write-back credit differs from the model: expected " + wb_str(exp) + ", seen " + wb_str(wb));
      }
    }
  }

  // Check a finished job against its own maps, apart from the model
  void close_job(Job& job) {
    if (job.closed) return;
    job.closed = true;
    if (job.skipped) return;
    int lost = 0;
    for (size_t i = 0; i < job.records.size(); i++) {
      const GrantRec& rec = job.records[i];
      uint32_t sum = 0;
      for (int f = 0; f < kMaxCycleFrames; f++) sum += job.seen_words[i][f];
      if (sum > rec.payload) error("record " + rec.str() + " got more words in the maps than its payload");
      if (sum < rec.payload) lost++;
      auto wb = job.wb_seen.find(rec.index);
      if (wb != job.wb_seen.end()) {
        for (int f = 0; f < job.frames; f++) {
          if (wb->second.packed_words[f] != job.seen_words[i][f]) {
            error("write-back " + wb_str(wb->second) + " does not match the words of its grants in frame index " +
                  std::to_string(f));
          }
        }
      }
    }
    if (job.shortened_seen != lost) {
      error("job " + std::to_string(job.id) + " gave " + std::to_string(job.shortened_seen) +
            " burst_shortened pulses for " + std::to_string(lost) + " allocs that lost words (model " +
            std::to_string(job.expect.shortened.size()) + ")");
    }
    if (job.plan.fits && lost != 0) {
      error("job " + std::to_string(job.id) + " fits its capacity but shortened " + std::to_string(lost) + " allocs");
    }
  }

  ExpMap* map_by_serial(uint64_t serial) {
    for (ExpMap& exp : maps) {
      if (exp.serial == serial) return &exp;
    }
    return nullptr;
  }

  // Expect the marker of a dropped map in place of its beats, with no trim and no ranging mark
  void drop_map(ExpMap& exp, const char* why) {
    exp.dropped = true;
    maps_dropped++;
    std::printf("burst: %s: map of frame %u is expected dropped at cycle %" PRIu64 ", %s\n", test.c_str(), exp.frame,
                cycle, why);
    for (auto it = trims_due.begin(); it != trims_due.end();) {
      it = it->first == exp.serial ? trims_due.erase(it) : it + 1;
    }
    for (auto it = marks_due.begin(); it != marks_due.end();) {
      it = it->first == exp.serial ? marks_due.erase(it) : it + 1;
    }
  }

  // Judge a calendar list by the tag of its first beat as the unit must, from the oldest map whose
  // list has not been taken: a list of an earlier frame is dropped, and a map whose own list is
  // gone or whose awake bits belong to another frame is dropped
  void judge_list(const CalList& list, uint64_t beat) {
    const unsigned list_tag = unsigned(beat >> kCalFrameTagLsb) & kFrameTagMask;
    const unsigned awake_tag = unsigned(top->onu_awake_tag_i) & kFrameTagMask;
    {
      ExpMap* exp = map_by_serial(judge_serial);
      if (!exp) {
        error("calendar list with tag " + std::to_string(list_tag) + " taken with no map waiting for one");
        return;
      }
      const unsigned step = (list_tag - exp->tag) & kFrameTagMask;
      if (step >= 8) {
        lists_discarded++;
        if (!list.stale) error("calendar list of the map of frame " + std::to_string(exp->frame) + " judged stale");
        return;
      }
      if (step != 0) {
        error("calendar list with tag " + std::to_string(list_tag) + " taken by the map of frame " +
              std::to_string(exp->frame) + ", which is behind it");
        return;
      }
      if (list.stale || list.serial != exp->serial) {
        error("calendar list taken for the map of frame " + std::to_string(exp->frame) + " is not its own");
      }
      if (awake_tag != exp->tag && !exp->dropped) drop_map(*exp, "its awake bits belong to another frame");
      judge_serial++;
      return;
    }
  }

  // Drop each map behind the list on offer, since its own list is gone and the unit does not wait
  // for it once a later list is there
  void pass_lost_lists() {
    if (cal_pos != 0 || cal_lists.empty()) return;
    const unsigned list_tag = unsigned(cal_lists.front().beats[0] >> kCalFrameTagLsb) & kFrameTagMask;
    for (ExpMap* exp = map_by_serial(judge_serial); exp; exp = map_by_serial(judge_serial)) {
      const unsigned step = (list_tag - exp->tag) & kFrameTagMask;
      if (step == 0 || step >= 8) return;
      if (!exp->list_lost) error("map of frame " + std::to_string(exp->frame) + " passed over for a later list");
      if (!exp->dropped) drop_map(*exp, "its calendar list is lost");
      judge_serial++;
    }
  }

  bool job_done(const Job& job) const {
    return job.maps_seen == job.frames && job.wb_seen.size() == job.wb_due.size() && job.next_step == job.steps.size();
  }

  int run(const std::string& name, const Timing& run_timing, const PlanSource& source) {
    test = name;
    timing = run_timing;
    rng = Rng(timing.seed);
    errors = 0;
    printed = 0;
    jobs.clear();
    maps.clear();
    rx_beats.clear();
    map_held = wb_held = false;
    maps_checked = wbs_checked = grants_checked = pulses_seen = credit_width_errors = cycles_skipped = 0;
    release_cycle = 0;
    cal_lists.clear();
    cal_pos = 0;
    next_serial = judge_serial = 0;
    awake_tag_next = 0;
    maps_dropped = lists_discarded = jobs_skipped = 0;
    pwr_ready_at = ~0ull;
    asleep_next.clear();
    maps_pulsed = maps_done = 0;
    rep_beats.clear();
    rep_offering = false;
    trims_due.clear();
    trim_held = false;
    pulses_checked = trims_checked = reports_sent = cal_masked = windows_sent = 0;
    ranged_dropped = marks_checked = 0;
    marks_due.clear();
    covered = 0;

    // Reset with a configuration that no cycle uses
    PortCfg idle;
    idle.rate = 1;
    idle.cycle_len = 2;
    for (auto& prof : idle.profile) prof = Profile{true, 200, 200};
    reset(idle);
    std::printf("burst: %s: start (NUM_ONUS=%d NUM_ALLOCS=%d PORT=%d seed=%" PRIu64 ")\n", name.c_str(), kOnus,
                kAllocs, kPort, timing.seed);

    const uint32_t period = timing.period;
    uint32_t count = 0;
    uint16_t next_map_frame = timing.first_frame;
    uint16_t epoch = timing.first_epoch;
    uint16_t cycle_count = timing.first_count;
    uint16_t boundaries = timing.first_count;
    int frames_left = 0;
    int frame_index = 0;
    int job_ids = 0;
    bool issuing = true;
    bool offering = false;
    uint64_t apply_at = ~0ull;
    CyclePlan apply_plan;
    uint64_t limit = 0;
    uint64_t quiet_until = 0;
    uint64_t last_snapshot = 0;
    bool stalled_map = false;
    bool stalled_wb = false;
    uint64_t last_progress = 0;
    uint64_t frames_started = 0;
    bool holding = false;
    bool cycle_skipped = false;
    uint64_t place_at = ~0ull;
    int placing_job = -1;
    uint64_t records_held = 0;

    for (;;) {
      // Frame events of this cycle
      const bool skipped_before = cycle_skipped;
      const bool frame_start = count == 0;
      const bool snapshot = issuing && count == timing.snapshot_offset;
      const bool deadline = count == period - timing.deadline_lead;
      bool boundary = false;
      top->job_late_i = 0;
      if (snapshot) {
        CyclePlan plan;

        // Skip a job whose records are still held at the next boundary. Its maps come as markers
        // of dropped maps, and it has no records, write-backs or shortened allocs.
        if (frames_left == 0 && !jobs.empty() && jobs.back().late && !jobs.back().skipped) {
          Job& job = jobs.back();
          top->job_late_i = 1;
          job.skipped = true;
          job.next_step = job.steps.size();
          job.wb_due.clear();
          job.expect.shortened.clear();
          jobs_skipped++;
          std::printf("burst: %s: job %d is late at the boundary of cycle %" PRIu64 "\n", test.c_str(), job.id, cycle);
          for (ExpMap& exp : maps) {
            if (exp.job == job.id && !exp.dropped) drop_map(exp, "its job is late");
          }
        }

        // Write-backs of a job are due before the next snapshot, except while the map stream is held
        for (Job& job : jobs) {
          if (!job.closed && !job.late && !job.late_reported && job.wb_seen.size() != job.wb_due.size() &&
              job.start_cycle > release_cycle) {
            job.late_reported = true;
            error("job " + std::to_string(job.id) + " has " + std::to_string(job.wb_due.size() - job.wb_seen.size()) +
                  " write-backs missing at the next snapshot");
          }
        }
        if (frames_left == 0) {          if (source(uint32_t(job_ids), boundaries, next_map_frame, plan)) {
            boundary = true;
          } else {
            issuing = false;
          }
        }
        if (issuing) {
          if (boundary) {
            plan.cfg.nominal_period = period;
            plan.cfg.snapshot_offset = uint16_t(timing.snapshot_offset);
            if (plan.frame_load_at == 0) next_map_frame = plan.frame_load_value;
            cycle_count = boundaries;

            // Open the job only when the unit opens a context for it
            set_bits(top->frame_evt_i, 0, 16, cycle_count);
            set_bits(top->frame_evt_i, 50, 1, 1);
            set_bits(top->frame_evt_i, 49, 1, 1);
            top->eval();
            cycle_skipped = !top->job_open_o;
            if (cycle_skipped) {
              cycles_skipped++;
              std::printf("burst: %s: cycle K=%u F=%u skipped, no context\n", test.c_str(), boundaries, next_map_frame);
              if (!holding && cycle > release_cycle + 2 * uint64_t(period)) {
                error("cycle skipped while the map stream is not held");
              }
              job_ids++;
              placing_job = -1;
            } else {
              open_job(plan, boundaries, next_map_frame, job_ids++);
              placing_job = jobs.back().id;
            }
            boundaries++;
            frames_left = plan.cfg.frames() - 1;
            frame_index = 0;
            apply_at = cycle + 1;
            apply_plan = plan;
          } else {
            frames_left--;
            frame_index++;
            if (!cycle_skipped && jobs.back().plan.frame_load_at == frame_index) {
              next_map_frame = jobs.back().plan.frame_load_value;
            }
          }
          epoch++;
          last_snapshot = cycle;
        }
        if (issuing && !cycle_skipped) {
          Job& job = jobs.back();
          ExpMap exp;
          exp.serial = next_serial++;
          exp.tag = epoch & kFrameTagMask;
          exp.job = job.id;
          exp.frame_index = frame_index;
          exp.frame = next_map_frame;
          exp.snapshot_cycle = cycle;
          exp.deadline_cycle = cycle + (period - timing.deadline_lead - timing.snapshot_offset);
          plan_map(job, frame_index, next_map_frame, exp);
          for (uint64_t& beat : exp.cal_list) beat |= uint64_t(exp.tag) << kCalFrameTagLsb;

          // Frame tag faults of the test: a list of an earlier frame ahead of the map's own, a
          // lost list, or awake bits tagged with the next frame
          if (has(timing.list_stale, exp.serial)) {
            CalList stale;
            stale.stale = true;
            for (uint64_t beat : exp.cal_list) {
              beat &= ~(uint64_t(kFrameTagMask) << kCalFrameTagLsb);
              stale.beats.push_back(beat | uint64_t((exp.tag - 1) & kFrameTagMask) << kCalFrameTagLsb);
            }
            cal_lists.push_back(stale);
          }
          exp.list_lost = has(timing.list_lost, exp.serial);
          if (exp.list_lost) {
            // The marker of this map can only come once the next map's list is there
            exp.late_reported = true;
          } else {
            cal_lists.push_back(CalList{exp.serial, false, exp.cal_list});
          }
          for (const Trim& trim : exp.trims) trims_due.push_back({exp.serial, trim});
          asleep_next = exp.asleep;
          awake_tag_next = (exp.tag + (has(timing.awake_skew, exp.serial) ? 1 : 0)) & kFrameTagMask;
          maps.push_back(exp);
        } else {
          asleep_next.clear();
          if (issuing) awake_tag_next = epoch & kFrameTagMask;
        }

        // The power states of the frame settle a little after its snapshot
        if (issuing) {
          top->pwr_frame_ready_i = 0;
          pwr_ready_at = cycle + 1 + rng.below(timing.pwr_delay_max + 1);
        }
        if (issuing) {
          set_bits(top->frame_evt_i, 32, 16, next_map_frame);
          set_bits(top->frame_evt_i, 16, 16, epoch);
          if (boundary) set_bits(top->frame_evt_i, 0, 16, cycle_count);
          next_map_frame++;
        } else {
          limit = cycle + 4 * uint64_t(period);
          std::printf("burst: %s: last cycle issued, draining\n", name.c_str());
        }
      }
      set_bits(top->frame_evt_i, 51, 1, frame_start);
      set_bits(top->frame_evt_i, 50, 1, snapshot && issuing);
      set_bits(top->frame_evt_i, 49, 1, boundary);
      set_bits(top->frame_evt_i, 48, 1, deadline);

      // Maps due by this deadline
      if (deadline) {
        for (ExpMap& exp : maps) {
          const Job* owner = job_by_id(exp.job);
          if (owner && owner->late) continue;
          if (exp.deadline_cycle <= cycle && !exp.late_reported && exp.snapshot_cycle > release_cycle) {
            exp.late_reported = true;
            error("map of frame " + std::to_string(exp.frame) + " is not complete at its deadline");
          }
        }
      }

      // Committed settings of the new cycle. The regions come with the end of the window placement,
      // and a late end has junk regions before it and after it.
      top->place_done_i = 0;
      if (cycle == apply_at) {
        put_cfg(*top, apply_plan.cfg, apply_plan.report_words);
        place_at = cycle + timing.place_delay;
        if (timing.place_delay) put_junk_regions();
      }
      if (cycle == place_at) {
        top->place_done_i = 1;
        for (Job& job : jobs) {
          if (job.id == placing_job) job.place_cycle = cycle;
        }
        for (int k = 0; k < kMaxCycleFrames; k++) set_bits(top->dyn_start_i, 16 * unsigned(k), 16, apply_plan.dyn_start[k]);

        // Window grants past the cycle's frames are not read, so they carry junk
        for (int k = 0; k < kMaxCycleFrames; k++) {
          WindowPlan win = apply_plan.window[size_t(k)];
          if (k >= apply_plan.cfg.frames()) {
            win.present = rng.chance(0.5);
            win.onu = uint8_t(rng.below(256));
            win.start = uint16_t(rng.below(1u << 16));
            win.size = uint16_t(rng.below(1u << 16));
          }
          set_bits(top->win_plan_i, kWinW * unsigned(k), kWinW, win_bits(win));
        }
      } else if (timing.place_delay && cycle == place_at + 1) {
        put_junk_regions();
      }

      // Grant record steps with random gaps
      Job* feeding = nullptr;
      for (Job& job : jobs) {
        if (job.next_step < job.steps.size()) {
          feeding = &job;
          break;
        }
      }
      if (!offering) {
        scramble_inputs();
        top->grant_rec_valid_i = 0;
        top->grant_job_last_i = 0;
        const bool wait_hold = timing.records_wait_hold && holding;
        if (feeding && cycle >= feeding->start_cycle && !wait_hold && !rng.chance(timing.record_gap)) {
          const Step& step = feeding->steps[feeding->next_step];
          for (int l = 0; l < 2; l++) {
            if (!step.valid[l]) continue;
            auto fill = feeding->plan.fills.find(step.rec[l].index);
            put_rec(*top, l, step.rec[l], fill == feeding->plan.fills.end() ? RecFill() : fill->second);
          }
          top->grant_rec_valid_i = uint8_t((step.valid[0] ? 1 : 0) | (step.valid[1] ? 2 : 0));
          top->grant_job_last_i = step.last;
          if (step.last) put_summary(*top, feeding->plan.summary);
          offering = true;
        }
      }

      // Power states, calendar lists, report lists and trims
      if (cycle == pwr_ready_at) {
        set_awake(asleep_next);
        top->onu_awake_tag_i = awake_tag_next;
        top->pwr_frame_ready_i = 1;
      }
      pass_lost_lists();
      top->cal_grant_valid_i = !cal_lists.empty();
      top->cal_grant_i = cal_lists.empty() ? kCalLast : cal_lists.front().beats[cal_pos];
      if (!rep_offering && !rep_beats.empty() && rng.chance(timing.rep_valid)) {
        top->rep_grant_i = rep_beats.front();
        rep_offering = true;
      }
      top->rep_grant_valid_i = rep_offering;
      top->hist_trim_ready_i = rng.chance(timing.trim_ready);

      // Output pressure, with rare long stalls and the held frames of the test
      if (frame_start) frames_started++;
      const bool hold_now = timing.hold_frames != 0 && frames_started > timing.hold_from_frame &&
                            frames_started <= uint64_t(timing.hold_from_frame) + timing.hold_frames;
      if (hold_now && !holding) std::printf("burst: %s: map stream held\n", name.c_str());
      if (!hold_now && holding) std::printf("burst: %s: map stream released\n", name.c_str());
      holding = hold_now;
      if (holding) release_cycle = cycle + uint64_t(period);
      if (rng.chance(timing.stall)) stalled_map = !stalled_map;
      if (rng.chance(timing.stall)) stalled_wb = !stalled_wb;
      top->map_tready_i = !holding && !stalled_map && rng.chance(timing.map_ready);
      top->hist_wb_ready_i = !stalled_wb && rng.chance(timing.wb_ready);
      top->eval();

      // Output holds while not ready
      const bool map_valid = top->map_tvalid_o;
      const uint64_t map_data = top->map_tdata_o;
      const bool map_last = top->map_tlast_o;
      if (map_held && (!map_valid || map_data != map_held_data || map_last != map_held_last)) {
        error("map beat changed or dropped while not ready");
      }
      map_held = map_valid && !top->map_tready_i;
      map_held_data = map_data;
      map_held_last = map_last;
      const bool wb_valid = top->hist_wb_valid_o;
      const HistWb wb = get_wb(*top);
      if (wb_held && (!wb_valid || wb_str(wb) != wb_str(wb_held_value))) {
        error("write-back changed or dropped while not ready");
      }
      wb_held = wb_valid && !top->hist_wb_ready_i;
      wb_held_value = wb;

      // Burst set of each map against the reference, answered with the map's report list
      if (top->onu_burst_valid_o) {
        ExpMap* due = nullptr;
        for (ExpMap& exp : maps) {
          if (!exp.dropped && !exp.pulsed) {
            due = &exp;
            break;
          }
        }
        maps_pulsed++;
        if (!due) {
          error("onu_burst pulse with no map due");
        } else {
          ExpMap& exp = *due;
          exp.pulsed = true;
          pulses_checked++;
          for (int o = 0; o < kOnus; o++) {
            const bool seen = get_bits(top->onu_burst_o, unsigned(o), 1);
            if (seen != bool(exp.burst_onus.count(unsigned(o)))) {
              error("onu_burst bit of ONU " + std::to_string(o) + " is " + std::to_string(seen) + " for the map of frame " +
                    std::to_string(exp.frame));
              break;
            }
          }
          rep_beats.insert(rep_beats.end(), exp.rep_list.begin(), exp.rep_list.end());
        }
      }
      // Ranging marks in map order, each with the frame of its map header
      if (top->rng_mark_valid_o) {
        const Mark mark{uint8_t(top->rng_mark_o >> 8), uint8_t(top->rng_mark_o & 0xFF)};
        marks_checked++;
        if (marks_due.empty()) {
          error("ranging mark with none due: " + mark.str());
        } else {
          if (!(mark == marks_due.front().second)) {
            error("ranging mark " + mark.str() + " expected " + marks_due.front().second.str());
          }
          marks_due.pop_front();
        }
      }
      if (rep_offering && top->rep_grant_ready_o) {
        rep_beats.pop_front();
        rep_offering = false;
      }
      if (top->cal_grant_valid_i && top->cal_grant_ready_o) {
        if (cal_pos == 0) judge_list(cal_lists.front(), top->cal_grant_i);
        if (++cal_pos == cal_lists.front().beats.size()) {
          cal_lists.pop_front();
          cal_pos = 0;
        }
      }
      const bool trim_valid = top->hist_trim_valid_o;
      const Trim trim = get_trim(*top);
      if (trim_held && (!trim_valid || !(trim == trim_held_value))) error("history trim changed or dropped while not ready");
      trim_held = trim_valid && !top->hist_trim_ready_i;
      trim_held_value = trim;
      if (trim_valid && top->hist_trim_ready_i) {
        trims_checked++;
        if (trims_due.empty()) {
          error("history trim with none due: " + trim.str());
        } else {
          if (!(trim == trims_due.front().second)) {
            error("history trim " + trim.str() + " expected " + trims_due.front().second.str());
          }
          trims_due.pop_front();
        }
      }

      // Moves
      if (map_valid && top->map_tready_i) {
        take_map_beat(map_data, map_last);
        last_progress = cycle;
      }
      if (wb_valid && top->hist_wb_ready_i) {
        take_wb(wb);
        last_progress = cycle;
      }
      if (offering && cycle <= feeding->place_cycle) {
        if (top->grant_rec_ready_o) {
          error("a grant record of job " + std::to_string(feeding->id) + " was taken before its window placement ended");
        } else {
          records_held++;
        }
      }
      if (offering && top->grant_rec_ready_o) {
        feeding->next_step++;
        offering = false;
        last_progress = cycle;
      }
      // A skipped cycle stays flagged until the next boundary
      if (bool(top->cycle_skipped_o) != skipped_before) {
        error(std::string("cycle_skipped_o is ") + (top->cycle_skipped_o ? "high" : "low") +
              " in a cycle that " + (skipped_before ? "was" : "was not") + " skipped");
      }

      const uint64_t port_evt = get_bits(top->port_evt_o, 0, kPortEvtW);
      if (port_evt & ~(1ull << kPortEvtShortened)) error("port_evt raised a flag other than burst_shortened");
      if (port_evt >> kPortEvtShortened & 1) {
        pulses_seen++;
        // A pulse names no job. It goes to the oldest open job that still owes pulses, so that
        // jobs packed while a later one is open are counted right, and a surplus lands on the
        // newest job, whose count check then fails.
        Job* owner = nullptr;
        for (Job& job : jobs) {
          if (!job.closed && job.shortened_seen < int(job.expect.shortened.size())) {
            owner = &job;
            break;
          }
        }
        if (!owner && !jobs.empty() && !jobs.back().closed) owner = &jobs.back();
        if (!owner) {
          error("burst_shortened with no job open");
        } else {
          owner->shortened_seen++;
        }
      }

      // Retire finished jobs
      for (Job& job : jobs) {
        if (!job.closed && job_done(job) && (&job != &jobs.back() || !issuing)) close_job(job);
      }
      while (jobs.size() > 2 && jobs.front().closed) jobs.pop_front();

      tick();
      count = count + 1 == period ? 0 : count + 1;

      // End of test
      if (!issuing) {
        bool all = maps.empty() && rx_beats.empty() && trims_due.empty();
        for (const Job& job : jobs) all = all && job.closed;
        if (all && quiet_until == 0) quiet_until = cycle + 3000;
        if (quiet_until && cycle >= quiet_until) break;
        if (cycle >= limit) {
          error("watchdog: the unit did not finish its maps and write-backs within " +
                std::to_string(4 * uint64_t(period)) + " cycles after the last cycle");
          break;
        }
      }
      if (cycle - last_progress > 8 * uint64_t(period) && cycle - last_snapshot > uint64_t(period)) {
        error("watchdog: no progress");
        break;
      }
    }

    // Nothing may follow the last job
    for (Job& job : jobs) {
      if (!job.closed) {
        error("job " + std::to_string(job.id) + " did not finish: " + std::to_string(job.maps_seen) + " of " +
              std::to_string(job.frames) + " maps, " + std::to_string(job.wb_seen.size()) + " of " +
              std::to_string(job.wb_due.size()) + " write-backs, " + std::to_string(job.next_step) + " of " +
              std::to_string(job.steps.size()) + " record steps");
      }
    }
    top->final();
    if (credit_width_errors) {
      std::printf("burst: %s: %" PRIu64 " write-backs carry a credit above the credit_t field\n", name.c_str(),
                  credit_width_errors);
    }
    if (!trims_due.empty()) error(std::to_string(trims_due.size()) + " history trims never came");
    static const char* const kCoverNames[] = {"planned slot", "extra slot", "extra slot dropped", "calendar grant masked",
                                              "best-effort trim", "non-assured trim", "partial trim", "trim with FEC",
                                              "trim of every fill word", "extra slot without trim",
                                              "window grant", "window to the frame end",
                                              "window into the next frame", "extra slot behind a window",
                                              "extra slot dropped in a full frame",
                                              "window of the last cycle in frame 0",
                                              "report grant of a ranged ONU dropped"};
    for (unsigned b = 0; b < 17; b++) {
      if ((timing.require >> b & 1) && !(covered >> b & 1)) error(std::string("reference case not reached: ") + kCoverNames[b]);
    }
    if (!rep_beats.empty()) error(std::to_string(rep_beats.size()) + " report list beats were never taken");
    if (!marks_due.empty()) error(std::to_string(marks_due.size()) + " ranging marks never came");
    std::printf("burst: %s: %" PRIu64 " maps dropped on their frame tags, %" PRIu64 " calendar lists of earlier frames "
                "dropped\n",
                name.c_str(), maps_dropped, lists_discarded);
    const uint64_t faults = timing.awake_skew.size() + timing.list_lost.size();
    if (maps_dropped < faults) error("fewer maps dropped than the frame tag faults of the test");
    if (!timing.late_jobs.empty()) {
      std::printf("burst: %s: %" PRIu64 " late jobs skipped\n", name.c_str(), jobs_skipped);
      if (jobs_skipped != timing.late_jobs.size()) error("the late jobs of the test were not all skipped");
    }
    if (lists_discarded != timing.list_stale.size()) error("calendar lists of earlier frames not dropped as planned");
    std::printf("burst: %s: %" PRIu64 " ranging marks checked, %" PRIu64 " grants of ranged ONUs dropped\n",
                name.c_str(), marks_checked, ranged_dropped);
    std::printf("burst: %s: %" PRIu64 " burst sets checked, %" PRIu64 " report grants, %" PRIu64
                " calendar grants masked, %" PRIu64 " history trims, %" PRIu64 " window grants\n",
                name.c_str(), pulses_checked, reports_sent, cal_masked, trims_checked, windows_sent);
    if (timing.hold_frames != 0 && cycles_skipped == 0) {
      error("the map stream was held but no cycle was skipped");
    }
    if (timing.place_delay) {
      std::printf("burst: %s: grant records held in %" PRIu64 " cycles for a late placement end\n", name.c_str(),
                  records_held);
      if (records_held == 0) error("no grant record was offered before its window placement ended");
    }
    std::printf("burst: %s: %s after %" PRIu64 " cycles, %d jobs, %" PRIu64 " cycles skipped, %" PRIu64
                " maps, %" PRIu64 " grants, %" PRIu64 " write-backs, %" PRIu64 " shortened pulses, %d errors\n",
                name.c_str(), errors ? "FAILED" : "passed", cycle, job_ids, cycles_skipped, maps_checked,
                grants_checked, wbs_checked, pulses_seen, errors);
    return errors;
  }
};

Bench::Bench() : impl_(new Impl) {}
Bench::~Bench() = default;
int Bench::run(const std::string& name, const Timing& timing, const PlanSource& source) {
  return impl_->run(name, timing, source);
}

}  // namespace burst_tb

// Test list and main
int run_burst_tests(burst_tb::Bench& bench, int argc, char** argv);

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  gd_cover::start(argc, argv);
  burst_tb::Bench bench;
  return run_burst_tests(bench, argc, argv);
}
