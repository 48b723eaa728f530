// Commit check and calendar copy bench

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgd_cfg.h"
#include "cal_bench.h"
#include "verilated.h"
#include "../cover/tb_coverage.h"

namespace {

using cal_bench::get_bits;
using cal_bench::wire;

constexpr int kEntries = 64;
constexpr int kOnus = 16;
constexpr int kAllocs = 64;
constexpr unsigned kFrameWords10G = 38880;

// Port 0 registers of the ranging refusal
constexpr unsigned kIrqStatus = 0x010;
constexpr unsigned kPortStatus = 0x130;
constexpr unsigned kCntRangeRefused = 0x174;
constexpr unsigned kRangeCmd = 0x188;
constexpr uint32_t kStatusRangeRefused = 1u << 11;
constexpr uint32_t kIrqRangeRefused = 1u << 7;

// Port 0 registers and frame event bits of the pending frame number
constexpr unsigned kFrameNum = 0x108;
constexpr unsigned kStale = 0x124;
constexpr uint32_t kStatusLocked = 1u << 16;
constexpr uint32_t kStatusFramePending = 1u << 17;
constexpr uint64_t kEvtBoundary = (1ull << 50) | (1ull << 49);

struct Onu {
  bool valid = false;
  unsigned profile = 0;
};

struct Sla {
  bool valid = false;
  unsigned alloc_id = 0;
  unsigned onu = 0;
  unsigned timing = 1;
};

struct Cal {
  bool valid = false;
  unsigned alloc = 0;
  unsigned interval = 0;
  unsigned phase = 0;
  unsigned fixed = 0;
  unsigned dflt = 0;
  unsigned max = 0;
};

struct Profile {
  unsigned guard = 0;
  unsigned preamble = 0;
  bool fec = false;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng(seed), range_rng(seed + 1) {
    context = std::make_unique<VerilatedContext>();
    context->randReset(2);
    top = std::make_unique<Vgd_cfg>(context.get(), "tb");
    top->clk_i = 0;
    top->rst_ni = 0;
    top->s_axil_awvalid_i = 0;
    top->s_axil_wvalid_i = 0;
    top->s_axil_bready_i = 0;
    top->s_axil_arvalid_i = 0;
    top->s_axil_rready_i = 0;
    top->init_done_i = 0;
    top->frame_evt_i = 0;
    top->frame_num_i = 0;
    top->frame_pending_i = 0;
    top->port_evt_i = 0;
    top->sync_locked_i = 0;
    top->sync_period_i = 0;
    top->map_end_i = 0;
    top->min_margin_i = 0;
    top->range_full_i = 0;
    top->range_busy_i = 0;
    top->eqd_head_i = 0;
    top->eqd_valid_i = 0;
    top->win_spill_i = 0;
    top->sla_copy_ready_i = 1;
    top->onu_copy_ready_i = 1;
    top->cal_copy_ready_i = 1;
    top->eval();
    for (int i = 0; i < 4; i++) tick();
    top->rst_ni = 1;
    for (int i = 0; i < 3000 && !top->init_done_o; i++) tick();
    if (!top->init_done_o) fail("no init done");
    std::printf("cfg_cal: init done at cycle %" PRIu64 "\n", cycle);
  }

  void tick() {
    top->clk_i = 0;
    top->eval();
    if (top->cal_copy_valid_o && top->cal_copy_ready_i) beats.push_back(copy_beat());
    if (top->cal_copy_done_o) copy_done++;
    if (top->range_cmd_valid_o) range_pulses++;
    top->clk_i = 1;
    top->eval();
    top->init_done_i = top->init_done_o;
    cycle++;
  }

  [[noreturn]] void fail(const std::string& why) {
    std::printf("cfg_cal: FAIL at cycle %" PRIu64 ": %s\n", cycle, why.c_str());
    std::exit(1);
  }

  std::vector<uint64_t> copy_beat() {
    const auto& b = top->cal_copy_o;
    return {get_bits(b, 92, 6), get_bits(b, 91, 1), get_bits(b, 89, 2), get_bits(b, 79, 10),
            get_bits(b, 65, 14), get_bits(b, 57, 8), get_bits(b, 55, 2), get_bits(b, 52, 3),
            get_bits(b, 48, 4), get_bits(b, 32, 16), get_bits(b, 16, 16), get_bits(b, 0, 16)};
  }

  unsigned write(unsigned addr, uint32_t data) {
    return cal_bench::axil_write(*top, [&] { tick(); }, [&](const std::string& why) { fail(why); },
                                 addr, data);
  }

  uint32_t read(unsigned addr) {
    return cal_bench::axil_read(*top, [&] { tick(); }, [&](const std::string& why) { fail(why); },
                                addr);
  }

  void table_write(unsigned table, unsigned index, const uint32_t words[4]) {
    cal_bench::table_write(*top, [&] { tick(); }, [&](const std::string& why) { fail(why); }, table,
                           index, words);
    std::copy(words, words + 4, written[table][index]);
  }

  // Read every entry of the three tables back and compare it with the words written
  void check_tables() {
    const int sizes[3] = {kAllocs, kOnus, kEntries};
    for (unsigned t = 0; t < 3; t++) {
      for (int i = 0; i < sizes[t]; i++) {
        write(0x20, t | (unsigned(i) << 16));
        if (write(0x24, 1) != 0) {
          fail("read of table " + std::to_string(t) + " entry " + std::to_string(i) + " refused");
        }
        for (unsigned w = 0; w < 4; w++) {
          const uint32_t data = read(0x30 + 4 * w);
          if (data != written[t][i][w]) {
            fail("table " + std::to_string(t) + " entry " + std::to_string(i) + " word " +
                 std::to_string(w) + " reads " + std::to_string(data) + ", written " +
                 std::to_string(written[t][i][w]));
          }
        }
      }
    }
  }

  void random_state() {
    for (int r = 0; r < 3; r++) {
      prof[r] = {unsigned(rng() % 40), unsigned(rng() % 60), (rng() % 2) != 0};
    }
    for (int o = 0; o < kOnus; o++) {
      onu[o].valid = (rng() % 6) != 0;
      onu[o].profile = unsigned(rng() % 3);
    }
    for (int a = 0; a < kAllocs; a++) {
      sla[a].valid = (rng() % 5) != 0;
      sla[a].alloc_id = unsigned(rng() % 16384);
      sla[a].onu = unsigned(rng() % kOnus);
      sla[a].timing = 1 + unsigned(rng() % 2);
    }
    // Size the entries for a commit that mostly applies, moves too far, or overflows the frame
    const unsigned limits[3] = {40, 400, 4000};
    const unsigned limit = limits[rng() % 3];
    for (int e = 0; e < kEntries; e++) {
      Cal& c = cal[e];
      c.valid = (rng() % 3) != 0;
      c.alloc = unsigned(rng() % kAllocs);
      const bool ll = sla[c.alloc].timing == 2;
      c.interval = ll ? 0 : unsigned(rng() % 5);
      c.phase = unsigned(rng() % (1u << c.interval));
      c.fixed = unsigned(rng() % limit);
      c.max = unsigned(rng() % (limit + limit / 2));
      c.dflt = c.max ? unsigned(rng() % (c.max + 1)) : 0;
    }
  }

  // Write every ONU as a calendar ONU, every SLA entry and every calendar entry
  void write_state() {
    for (int r = 0; r < 3; r++) {
      write(0x100 + 0x14 + 4 * unsigned(r), prof[r].guard | (prof[r].preamble << 8) |
                                                (unsigned(prof[r].fec) << 16));
    }
    for (int o = 0; o < kOnus; o++) {
      const uint32_t words[4] = {unsigned(onu[o].valid) | (onu[o].profile << 1) | (1u << 3), 0, 0,
                                 0};
      table_write(1, unsigned(o), words);
    }
    for (int a = 0; a < kAllocs; a++) {
      const Sla& s = sla[a];
      const uint32_t words[4] = {s.alloc_id | (s.onu << 16) | (unsigned(s.valid) << 24) |
                                     (s.timing << 28),
                                 0, 0, 1000};
      table_write(0, unsigned(a), words);
    }
    for (int e = 0; e < kEntries; e++) {
      const Cal& c = cal[e];
      const uint32_t words[4] = {c.alloc | (unsigned(c.valid) << 16) | (c.interval << 24),
                                 c.fixed | (c.phase << 16), c.dflt | (c.max << 16), 0};
      table_write(2, unsigned(e), words);
    }
  }

  bool used(int e) const {
    const Cal& c = cal[e];
    const Sla& s = sla[c.alloc];
    return c.valid && s.valid && onu[s.onu].valid;
  }

  unsigned cls(int e) const {
    if (sla[cal[e].alloc].timing == 2) return 2;
    return cal[e].interval == 0 ? 0 : 1;
  }

  unsigned largest_wire(int e) const {
    const unsigned size = cls(e) == 2 ? cal[e].max : cal[e].fixed;
    return wire(size, prof[onu[sla[cal[e].alloc].onu].profile].fec);
  }

  // Expected refusal reason, 0 when the commit applies
  unsigned expected_reason() const {
    unsigned region = 0;
    bool seen[kOnus] = {};
    for (int e = 0; e < kEntries; e++) {
      if (!used(e)) continue;
      const unsigned o = sla[cal[e].alloc].onu;
      if (!seen[o]) region += prof[onu[o].profile].guard + prof[onu[o].profile].preamble;
      seen[o] = true;
      region += largest_wire(e);
    }
    if (region > kFrameWords10G) return 1;
    for (int e = 0; e < kEntries; e++) {
      if (!used(e) || cls(e) != 1) continue;
      unsigned ahead = 0;
      for (int f = 0; f < kEntries; f++) {
        if (f == e || !used(f) || cls(f) != 1) continue;
        if (sla[cal[f].alloc].onu != sla[cal[e].alloc].onu) continue;
        if (cal[f].interval < cal[e].interval || (cal[f].interval == cal[e].interval && f < e)) {
          ahead += std::min(largest_wire(f), 257u);
        }
      }
      if (ahead > 256) return 2;
    }
    return 0;
  }

  void check_beats() {
    if (beats.size() != kEntries) {
      fail(std::to_string(beats.size()) + " copy beats, expected 64");
    }
    for (int e = 0; e < kEntries; e++) {
      const auto& b = beats[e];
      const Cal& c = cal[e];
      const Sla& s = sla[c.alloc];
      const bool u = used(e);
      bool ok = b[0] == unsigned(e) && b[1] == u && b[3] == c.alloc && b[7] == c.interval &&
                b[8] == c.phase && b[9] == c.fixed && b[10] == c.dflt && b[11] == c.max;
      if (u) {
        ok = ok && b[2] == cls(e) && b[4] == s.alloc_id && b[5] == s.onu &&
             b[6] == onu[s.onu].profile;
      }
      if (!ok) fail("copy beat of entry " + std::to_string(e) + " differs");
    }
  }

  // ONUs with a used entry in the calendar that a commit of the written state gives
  std::vector<bool> calendar_onus() const {
    std::vector<bool> onus(kOnus, false);
    for (int e = 0; e < kEntries; e++) {
      if (used(e)) onus[sla[cal[e].alloc].onu] = true;
    }
    return onus;
  }

  // Write RANGE_CMD for every ONU and one out of range, some with a full queue, and check the
  // responses, the queue pulses, CNT_RANGE_REFUSED, STATUS [11] and port event 7
  unsigned check_ranging(int round) {
    unsigned refusals = 0;
    const std::string where = "round " + std::to_string(round) + ": ";
    for (unsigned o = 0; o <= kOnus; o++) {
      const unsigned onu = o < kOnus ? o : kOnus + unsigned(range_rng() % (256 - kOnus));
      const bool full = (range_rng() % 4) == 0;
      const bool calendar = onu < kOnus && active[onu];
      const bool queued = onu < kOnus && !calendar && !full;
      top->range_full_i = full;
      range_pulses = 0;
      const unsigned resp = write(kRangeCmd, onu);
      top->range_full_i = 0;
      if (resp != (queued ? 0u : 2u) || range_pulses != (queued ? 1u : 0u)) {
        fail(where + "RANGE_CMD of ONU " + std::to_string(onu) + (full ? " with a full queue" : "") +
             (calendar ? " of the calendar" : "") + " answered " + std::to_string(resp) + " with " +
             std::to_string(range_pulses) + " queue pulses");
      }
      refusals += calendar;
    }
    const uint32_t count = read(kCntRangeRefused);
    const uint32_t status = read(kPortStatus) & kStatusRangeRefused;
    const uint32_t irq = read(kIrqStatus) & kIrqRangeRefused;
    if (count != refusals || (status != 0) != (refusals != 0) || (irq != 0) != (refusals != 0)) {
      fail(where + "CNT_RANGE_REFUSED " + std::to_string(count) + ", STATUS [11] " +
           std::to_string(status != 0) + ", event 7 " + std::to_string(irq != 0) + " for " +
           std::to_string(refusals) + " refusals");
    }
    write(kCntRangeRefused, 0);
    write(kPortStatus, kStatusRangeRefused);
    write(kIrqStatus, kIrqRangeRefused);
    if (read(kCntRangeRefused) != 0 || (read(kPortStatus) & kStatusRangeRefused) != 0) {
      fail(where + "CNT_RANGE_REFUSED or STATUS [11] not cleared");
    }
    return refusals;
  }

  // Write RANGE_CMD for an ONU from the boundary cycle on. The response must follow the
  // calendar copy of an applied commit and judge the ONU by the new calendar.
  void boundary_range(unsigned onu, bool applies) {
    top->frame_evt_i = (1ull << 50) | (1ull << 49);
    bool first = true;
    copy_done = 0;
    range_pulses = 0;
    const unsigned resp = cal_bench::axil_write(
        *top,
        [&] {
          tick();
          if (first) top->frame_evt_i = 0;
          first = false;
        },
        [&](const std::string& why) { fail(why); }, kRangeCmd, onu);
    const unsigned done_at_resp = copy_done;
    for (int i = 0; i < 600; i++) tick();
    const bool calendar = active[onu];
    if (resp != (calendar ? 2u : 0u) || range_pulses != (calendar ? 0u : 1u)) {
      fail("RANGE_CMD of ONU " + std::to_string(onu) + " at the boundary answered " +
           std::to_string(resp) + ", expected " + std::to_string(calendar ? 2 : 0));
    }
    if (applies && done_at_resp != 1) fail("RANGE_CMD at the boundary answered before the calendar copy ended");
    if (read(kCntRangeRefused) != (calendar ? 1u : 0u)) fail("CNT_RANGE_REFUSED after the boundary write");
    write(kCntRangeRefused, 0);
    write(kPortStatus, kStatusRangeRefused);
    write(kIrqStatus, kIrqRangeRefused);
  }

  void boundary() {
    top->frame_evt_i = (1ull << 50) | (1ull << 49);
    tick();
    top->frame_evt_i = 0;
    for (int i = 0; i < 600; i++) tick();
  }

  // Pulse a boundary and count the copy_done_o pulses of the cycles after it
  unsigned boundary_done(int cycles) {
    top->frame_evt_i = (1ull << 50) | (1ull << 49);
    tick();
    top->frame_evt_i = 0;
    unsigned pulses = 0;
    for (int i = 0; i < cycles; i++) {
      tick();
      pulses += top->copy_done_o & 1;
    }
    return pulses;
  }

  // A second boundary while the SLA copy of an applied commit is held by its reader. Every
  // boundary gets one copy_done_o pulse, so the two boundaries get two.
  void owed_done() {
    write(0x100, 2);
    for (unsigned a = 0; a < 8; a++) {
      const uint32_t words[4] = {a | ((a % kOnus) << 16) | (1u << 24), 0, 0, 1000};
      table_write(0, a, words);
    }
    write(0x104, 1);
    top->sla_copy_ready_i = 0;
    const unsigned first = boundary_done(300);
    const unsigned second = boundary_done(300);
    top->sla_copy_ready_i = 1;
    unsigned after = 0;
    for (int i = 0; i < 2000; i++) {
      tick();
      after += top->copy_done_o & 1;
    }
    const uint32_t commit = read(0x104);
    std::printf("cfg_cal: copy_done_o pulses %u after the first boundary, %u after the second with the SLA "
                "copy held, %u after the release, COMMIT 0x%08x\n", first, second, after, commit);
    if ((commit >> 16) != 1) fail("the commit of the first boundary was not applied");
    if (first + second + after != 2) {
      fail("two boundaries gave " + std::to_string(first + second + after) + " copy_done_o pulses, expected 2");
    }
  }

  // A calendar write to a port without a valid calendar entry, answered in the cycle of a
  // boundary whose commit applies, so that its entry is stored after the copies, then a profile
  // write while the copies run. The next commit is judged by the region with the new profile,
  // 510 words of overhead and 9,500 payload words against 9,720 words at 2.5G, so it is refused
  // for reason 1.
  void profile_behind_store() {
    write(0x100, 1);
    write(0x114, 0);
    const uint32_t onu_words[4] = {1u | (1u << 3), 0, 0, 0};
    table_write(1, 0, onu_words);
    const uint32_t sla_words[4] = {5u | (1u << 24) | (1u << 28), 0, 0, 10000};
    table_write(0, 0, sla_words);
    write(0x104, 1);
    write(0x20, 2u);
    write(0x30, 1u << 16);
    write(0x34, 9500);
    write(0x38, 0);
    write(0x3C, 0);

    // Pulse the boundary in the cycle in which the TBL_CMD response is first valid
    bool pulsed = false;
    bool clear = false;
    copy_done = 0;
    const unsigned cmd = cal_bench::axil_write(
        *top,
        [&] {
          if (clear) {
            top->frame_evt_i = 0;
            clear = false;
          }
          top->eval();
          if (!pulsed && top->s_axil_bvalid_o) {
            top->frame_evt_i = (1ull << 50) | (1ull << 49);
            pulsed = true;
            clear = true;
          }
          tick();
          if (clear) {
            top->frame_evt_i = 0;
            clear = false;
          }
        },
        [&](const std::string& why) { fail(why); }, 0x24, 2);
    const uint64_t cmd_cycle = cycle;

    // Post the profile write at once. Its response waits for its check, which runs after the
    // copies, so the case is reached when its address and data are taken before the calendar
    // copy has ended.
    int done_at_take = -1;
    const unsigned profile = cal_bench::axil_write(
        *top,
        [&] {
          if (done_at_take < 0 && top->s_axil_awready_o && top->s_axil_wready_o) {
            done_at_take = static_cast<int>(copy_done);
          }
          tick();
        },
        [&](const std::string& why) { fail(why); }, 0x114, 255u | (255u << 8));
    const unsigned done_at_profile = copy_done;
    std::printf("cfg_cal: calendar write answered %u with the boundary in its response cycle, PROFILE0 write "
                "taken with %d calendar copies ended and answered %u %" PRIu64 " cycles later, %u calendar "
                "copies ended by then\n",
                cmd, done_at_take, profile, cycle - cmd_cycle, done_at_profile);
    if (!pulsed || cmd != 0 || profile != 0) fail("the calendar or the profile write was refused");
    if (done_at_take != 0) fail("the calendar copy had ended before the profile write was taken, so the case was not reached");
    for (int i = 0; i < 2000; i++) tick();
    const uint32_t first = read(0x104);
    std::printf("cfg_cal: COMMIT 0x%08x after the boundary of the calendar write\n", first);
    if ((first >> 16) != 1) fail("the first commit was not applied");

    // Commit the shadow state and expect reason 1
    write(0x104, 1);
    boundary();
    const uint32_t second = read(0x104);
    std::printf("cfg_cal: COMMIT 0x%08x after the next boundary, expected refused for reason 1\n", second);
    if ((second >> 16) != 1 || ((second >> 1) & 1) != 1 || ((second >> 4) & 0xF) != 1) {
      fail("a calendar region of 10,010 words at 2.5G was not refused for reason 1");
    }
  }

  // FRAME_NUM writes, boundaries and STATUS reads at random cycles, with frame_pending_i
  // driven by the rule of the interface specification for the pending register of gd_out.
  // The load pulse must come in the cycle in which a FRAME_NUM response is first valid, and
  // every STATUS read must return in bit 17 the pending input of its read cycle, the cycle
  // after the one in which its address is accepted.
  void frame_pending() {
    std::mt19937_64 gen(29);
    const int cycles = 40000;
    const int lock_at = 1500;
    std::vector<bool> pend(cycles + 2, false);
    bool pend_q = false;
    bool load_q = false;
    bool locked_q = false;
    bool held = false;
    int next_boundary = lock_at + 40;
    bool spill = false;
    bool writing = false;
    bool frame_write = false;
    bool response_seen = false;
    bool reading = false;
    int read_accept = -1;
    std::printf("cfg_cal: %d cycles of FRAME_NUM writes, boundaries and STATUS reads, locked from cycle %d\n",
                cycles, lock_at);
    top->s_axil_bready_i = 1;
    top->s_axil_rready_i = 1;
    unsigned reads = 0;
    unsigned reads_changed_before = 0;
    unsigned reads_changed_after = 0;
    unsigned taken_unseen = 0;
    unsigned in_boundary = 0;
    unsigned holds = 0;
    unsigned unlocked_loads = 0;
    unsigned loads = 0;
    for (int c = 0; c < cycles; c++) {
      // Place the boundary and its spill, and keep the spill steady from the cycle before
      const bool locked = c >= lock_at;
      const bool boundary = locked && c == next_boundary;
      top->win_spill_i = (c == next_boundary - 1 || boundary) && spill;
      top->frame_evt_i = boundary ? kEvtBoundary : 0;
      top->sync_locked_i = locked;

      // Step the pending register of gd_out
      const bool unseen = load_q && locked_q && !pend_q;
      pend_q = (pend_q || (load_q && locked_q)) && !(boundary && !spill);
      pend[c] = pend_q;
      top->frame_pending_i = pend_q;
      if (boundary) {
        holds += pend_q;
        taken_unseen += unseen && !spill;
        held = pend_q;
        next_boundary = c + 8 + int(gen() % 60);
        // A held write is taken at the next boundary, so that boundary has no spill
        spill = !held && gen() % 3 == 0;
      }

      // Issue a write, a FRAME_NUM one most of the time
      if (!writing && gen() % 16 == 0) {
        frame_write = gen() % 5 != 0;
        top->s_axil_awaddr_i = frame_write ? kFrameNum : kStale;
        top->s_axil_wdata_i = frame_write ? uint32_t(gen() & 0xFFFF) : 6u;
        top->s_axil_wstrb_i = 0xF;
        top->s_axil_awvalid_i = 1;
        top->s_axil_wvalid_i = 1;
        writing = true;
        response_seen = false;
      }
      if (!reading && gen() % 2 == 0) {
        top->s_axil_araddr_i = kPortStatus;
        top->s_axil_arvalid_i = 1;
        reading = true;
      }
      top->eval();

      // Check the load pulse against the first valid cycle of the response
      const bool first_response = writing && top->s_axil_bvalid_o && !response_seen;
      const bool expect_load = first_response && frame_write;
      if (bool(top->frame_load_o & 1) != expect_load) {
        fail(std::string("frame_load_o ") + (expect_load ? "missing in" : "outside") +
             " the first response cycle of a FRAME_NUM write");
      }
      if (expect_load) {
        loads++;
        if (!locked) unlocked_loads++;
        if (locked && boundary) in_boundary++;
      }
      if (first_response) response_seen = true;
      if (top->s_axil_bvalid_o && top->s_axil_bresp_o != 0) fail("a FRAME_NUM or STALE write got SLVERR");
      const bool aw = top->s_axil_awready_o;
      const bool w = top->s_axil_wready_o;
      const bool b = top->s_axil_bvalid_o;

      // Check a read against the pending input of its read cycle
      const bool ar = top->s_axil_arvalid_i && top->s_axil_arready_o;
      if (ar) read_accept = c;
      if (top->s_axil_rvalid_o) {
        const uint32_t data = top->s_axil_rdata_o;
        const bool expect = pend[read_accept + 1];
        if (bool(data & kStatusFramePending) != expect) {
          fail("STATUS read accepted in case cycle " + std::to_string(read_accept) + " returned bit 17 " +
               std::to_string((data >> 17) & 1) + ", pending input of its read cycle " + std::to_string(expect));
        }
        if (bool(data & kStatusLocked) != (read_accept + 1 >= lock_at)) fail("STATUS [16] does not follow the lock");
        reads++;
        reads_changed_before += pend[read_accept] != expect;
        reads_changed_after += pend[read_accept + 2] != expect;
        reading = false;
      }
      load_q = top->frame_load_o & 1;
      locked_q = locked;
      tick();
      if (ar) top->s_axil_arvalid_i = 0;
      if (aw) top->s_axil_awvalid_i = 0;
      if (w) top->s_axil_wvalid_i = 0;
      if (b) writing = false;
    }
    top->s_axil_bready_i = 0;
    top->s_axil_rready_i = 0;
    top->frame_evt_i = 0;
    top->win_spill_i = 0;
    std::printf("cfg_cal: %u FRAME_NUM loads, %u while unlocked, %u answered in a boundary cycle, %u taken at "
                "the boundary after the response cycle, %u boundaries holding a write, %u STATUS reads, %u "
                "with bit 17 changed from the cycle of the address, %u changed in the cycle after the read "
                "cycle\n",
                loads, unlocked_loads, in_boundary, taken_unseen, holds, reads, reads_changed_before,
                reads_changed_after);
    if (!unlocked_loads || !in_boundary || !taken_unseen || !holds || !reads_changed_before ||
        !reads_changed_after) {
      fail("a case of the pending frame number was not reached");
    }
  }

  // Shadow entries as the provisioning rules of Tables see them
  struct RuleSla {
    bool valid = false;
    unsigned onu = 0;
    unsigned timing = 0;
  };
  struct RuleOnu {
    bool valid = false;
    bool calendar = false;
  };

  // Write an entry and return the response, keeping the words of an accepted write
  unsigned table_try(unsigned table, unsigned index, const uint32_t words[4]) {
    write(0x20, table | (index << 16));
    for (unsigned w = 0; w < 4; w++) write(0x30 + 4 * w, words[w]);
    const unsigned resp = write(0x24, 2);
    if (resp == 0) std::copy(words, words + 4, written[table][index]);
    return resp;
  }

  // Expected response of an SLA write: valid entries are dynamic exactly when the shadow ONU
  // entry is not a calendar ONU, and the other rules of Tables
  unsigned sla_expect(const RuleOnu* onus, bool valid, unsigned onu, unsigned timing, unsigned elig,
                      unsigned weight, unsigned assured, unsigned maximum) const {
    if (!valid) return 0;
    if (onu >= unsigned(kOnus) || maximum == 0 || assured > maximum || timing == 3 || elig == 3) return 2;
    if (elig != 0 && weight == 0) return 2;
    if ((timing == 0) == onus[onu].calendar) return 2;
    if (timing != 0 && (elig != 0 || assured != 0)) return 2;
    return 0;
  }

  // Expected response of an ONU write: the calendar bit changes only while the shadow entry is
  // invalid and no valid shadow SLA entry names the ONU
  unsigned onu_expect(const RuleOnu* onus, const RuleSla* slas, unsigned onu, bool calendar,
                      unsigned profile) const {
    if (profile == 3) return 2;
    if (calendar == onus[onu].calendar) return 0;
    if (onus[onu].valid) return 2;
    for (int a = 0; a < kAllocs; a++) {
      if (slas[a].valid && slas[a].onu == onu) return 2;
    }
    return 0;
  }

  // A calendar ONU never carries a dynamic alloc and a dynamic ONU never a calendar alloc,
  // whichever entry is written last. Both write orders of the defect are refused, a delete and
  // re-provision is accepted, and random writes to a few entries get the responses of the rules.
  void calendar_rule() {
    RuleOnu onus[kOnus];
    RuleSla slas[kAllocs];
    unsigned cases = 0;
    unsigned refusals = 0;
    write(0x100, 2);
    auto onu_write = [&](const std::string& what, unsigned o, bool valid, bool calendar, unsigned profile) {
      const unsigned expect = onu_expect(onus, slas, o, calendar, profile);
      const uint32_t words[4] = {unsigned(valid) | (profile << 1) | (unsigned(calendar) << 3), 0, 0, 0};
      const unsigned resp = table_try(1, o, words);
      if (!what.empty()) {
        std::printf("cfg_cal: %s: ONU %u valid %d calendar %d answered %u, expected %u\n", what.c_str(), o,
                    int(valid), int(calendar), resp, expect);
      }
      if (resp != expect) {
        fail("ONU " + std::to_string(o) + " write with calendar bit " + std::to_string(calendar) + " answered " +
             std::to_string(resp) + ", expected " + std::to_string(expect));
      }
      if (resp == 0) onus[o] = {valid, calendar};
      cases++;
      refusals += resp != 0;
    };
    auto sla_write = [&](const std::string& what, unsigned a, bool valid, unsigned o, unsigned timing) {
      const unsigned elig = timing == 0 ? 1 : 0;
      const unsigned assured = timing == 0 ? 100 : 0;
      const unsigned expect = sla_expect(onus, valid, o, timing, elig, 1, assured, 1000);
      const uint32_t words[4] = {a | (o << 16) | (unsigned(valid) << 24) | (elig << 25) | (timing << 28),
                                 1u << 24, assured, 1000};
      const unsigned resp = table_try(0, a, words);
      if (!what.empty()) {
        std::printf("cfg_cal: %s: SLA %u valid %d ONU %u timing %u answered %u, expected %u\n", what.c_str(), a,
                    int(valid), o, timing, resp, expect);
      }
      if (resp != expect) {
        fail("SLA " + std::to_string(a) + " write of ONU " + std::to_string(o) + " timing " + std::to_string(timing) +
             " answered " + std::to_string(resp) + ", expected " + std::to_string(expect));
      }
      if (resp == 0) slas[a] = {valid, o, timing};
      cases++;
      refusals += resp != 0;
    };

    // A dynamic alloc on an invalid ONU, then the ONU made a valid calendar ONU
    onu_write("dynamic first", 3, false, false, 0);
    sla_write("dynamic first", 10, true, 3, 0);
    onu_write("dynamic first", 3, true, true, 0);
    sla_write("dynamic first", 11, true, 3, 1);

    // A fixed-interval alloc on an invalid calendar ONU, then the ONU made a valid dynamic ONU
    onu_write("calendar first", 5, false, true, 0);
    sla_write("calendar first", 12, true, 5, 1);
    onu_write("calendar first", 5, true, false, 0);

    // Delete the allocs and provision the ONUs again with the other calendar bit
    sla_write("re-provision", 10, false, 3, 0);
    onu_write("re-provision", 3, true, true, 0);
    sla_write("re-provision", 11, true, 3, 1);
    sla_write("re-provision", 12, false, 5, 1);
    onu_write("re-provision", 5, true, false, 0);
    sla_write("re-provision", 12, true, 5, 0);

    // Move an alloc to another ONU, which frees the calendar bit of the first ONU only
    onu_write("move", 7, false, false, 0);
    onu_write("move", 8, false, false, 0);
    sla_write("move", 13, true, 7, 0);
    sla_write("move", 13, true, 8, 0);
    onu_write("move", 7, false, true, 0);
    onu_write("move", 8, false, true, 0);

    // Commit a calendar entry of the fixed-interval alloc of the calendar ONU
    const uint32_t cal_words[4] = {11u | (1u << 16), 50, 0, 0};
    if (table_try(2, 0, cal_words) != 0) fail("calendar entry 0 refused");
    const uint32_t before = read(0x104);
    beats.clear();
    write(0x104, 1);
    boundary();
    const uint32_t after = read(0x104);
    if ((after >> 16) == (before >> 16)) fail("the commit of the calendar ONU was not applied");
    if (beats.size() != size_t(kEntries) || beats[0][1] != 1 || beats[0][5] != 3) {
      fail("calendar entry 0 of alloc 11 on calendar ONU 3 is not used after the commit");
    }
    std::printf("cfg_cal: the commit copied calendar entry 0 of alloc 11 on calendar ONU 3 as used\n");

    // Random writes to four ONUs and eight allocs
    std::mt19937_64 gen(41);
    for (int i = 0; i < 600; i++) {
      if (gen() % 3 == 0) {
        onu_write("", unsigned(gen() % 4), gen() % 2 != 0, gen() % 2 != 0, gen() % 16 == 0 ? 3 : 0);
      } else {
        const unsigned o = gen() % 32 == 0 ? 20 : unsigned(gen() % 4);
        sla_write("", 20 + unsigned(gen() % 8), gen() % 4 != 0, o, unsigned(gen() % 3));
      }
    }

    // Read every entry back and check the rule on the shadow state
    check_tables();
    for (int a = 0; a < kAllocs; a++) {
      if (slas[a].valid && (slas[a].timing == 0) == onus[slas[a].onu].calendar) {
        fail("SLA entry " + std::to_string(a) + " breaks the calendar rule of ONU " + std::to_string(slas[a].onu));
      }
    }
    std::printf("cfg_cal: %u table writes answered as the rules give, %u refused, every entry read back\n", cases,
                refusals);
  }

  std::mt19937_64 rng;
  std::mt19937_64 range_rng;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vgd_cfg> top;
  Profile prof[3];
  Onu onu[kOnus];
  Sla sla[kAllocs];
  Cal cal[kEntries];
  uint32_t written[3][std::max({kAllocs, kOnus, kEntries})][4] = {};
  std::vector<std::vector<uint64_t>> beats;
  std::vector<bool> active = std::vector<bool>(kOnus, false);
  unsigned copy_done = 0;
  unsigned range_pulses = 0;
  uint64_t cycle = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  gd_cover::start(argc, argv);
  Bench bench(11);
  bool owed_case = false;
  bool profile_case = false;
  bool frame_case = false;
  bool rule_case = false;
  for (int i = 1; i < argc; i++) {
    owed_case |= std::string(argv[i]) == "+case=owed_done";
    profile_case |= std::string(argv[i]) == "+case=profile_behind_store";
    frame_case |= std::string(argv[i]) == "+case=frame_pending";
    rule_case |= std::string(argv[i]) == "+case=calendar_rule";
  }
  if (rule_case) {
    bench.calendar_rule();
    gd_cover::write(bench.context.get());
    std::printf("cfg_cal: PASS, no committed state puts a dynamic alloc on a calendar ONU or the reverse\n");
    return 0;
  }
  if (frame_case) {
    bench.frame_pending();
    gd_cover::write(bench.context.get());
    std::printf("cfg_cal: PASS, STATUS bit 17 showed the pending frame number input in every read cycle\n");
    return 0;
  }
  if (profile_case) {
    bench.profile_behind_store();
    gd_cover::write(bench.context.get());
    std::printf("cfg_cal: PASS, the commit after a profile write behind a held store was judged with the profile\n");
    return 0;
  }
  if (owed_case) {
    bench.owed_done();
    gd_cover::write(bench.context.get());
    std::printf("cfg_cal: PASS, the owed copy done pulse was sent\n");
    return 0;
  }
  const int rounds = 30;
  int applied = 0;
  int refused[3] = {};
  unsigned range_refusals = 0;
  unsigned boundary_writes = 0;
  unsigned boundary_moves = 0;
  bench.write(0x100, 2);
  for (int r = 0; r < rounds; r++) {
    bench.random_state();
    bench.write_state();
    const unsigned expect = bench.expected_reason();
    const uint32_t before = bench.read(0x104);
    bench.beats.clear();
    bench.copy_done = 0;
    bench.write(0x104, 1);

    // Every third round writes RANGE_CMD from the boundary cycle on, for an ONU that the commit
    // moves into or out of the calendar when there is one
    const std::vector<bool> next = expect == 0 ? bench.calendar_onus() : bench.active;
    if (r % 3 == 2) {
      unsigned onu = unsigned(bench.range_rng() % kOnus);
      for (unsigned o = 0; o < kOnus; o++) {
        if (next[o] != bench.active[o]) onu = o;
      }
      boundary_moves += next[onu] != bench.active[onu];
      bench.active = next;
      bench.boundary_range(onu, expect == 0);
      boundary_writes++;
    } else {
      bench.boundary();
      bench.active = next;
    }
    const uint32_t after = bench.read(0x104);
    const bool was_applied = (after >> 16) != (before >> 16);
    const unsigned reason = was_applied ? 0 : (after >> 4) & 0xF;
    if (reason != expect) {
      bench.fail("round " + std::to_string(r) + ": commit reason " + std::to_string(reason) +
                 ", expected " + std::to_string(expect));
    }
    if (was_applied) {
      bench.check_beats();
      if (bench.copy_done != 1) bench.fail("calendar copy done pulses differ from one");
      applied++;
    } else {
      if (!bench.beats.empty() || bench.copy_done != 0) bench.fail("copy after a refusal");
      refused[reason]++;
    }
    const unsigned refusals = bench.check_ranging(r);
    range_refusals += refusals;
    std::printf("cfg_cal: round %d: reason %u as expected, %u ranging requests refused\n", r, reason,
                refusals);
  }

  // Read the tables back only after the last round. A read command clears the table unit's
  // relevance flag of the last write, so a read inside the rounds would change what follows.
  bench.check_tables();
  std::printf("cfg_cal: every entry of the last round read back as written\n");
  gd_cover::write(bench.context.get());
  std::printf("cfg_cal: PASS, %d commits applied, %d refused for the region, %d for movement\n",
              applied, refused[1], refused[2]);
  std::printf("cfg_cal: %u ranging requests refused for calendar ONUs, %u written from a boundary cycle, "
              "%u of them for an ONU that the commit moved\n",
              range_refusals, boundary_writes, boundary_moves);
  if (boundary_moves == 0) bench.fail("no RANGE_CMD at a boundary met an ONU that its commit moved");
  return 0;
}
