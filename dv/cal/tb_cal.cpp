// Calendar unit bench

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgd_cal.h"
#include "cal_bench.h"
#include "verilated.h"
#include "../cover/tb_coverage.h"

namespace {

using cal_bench::get_bits;
using cal_bench::set_bits;
using cal_bench::wire;

constexpr int kEntries = 64;
constexpr int kClassConstant = 0;
constexpr int kClassPeriodic = 1;
constexpr int kClassLowLatency = 2;

struct Profile {
  unsigned guard;
  unsigned preamble;
  bool fec;
};

struct Entry {
  bool used = false;
  int cls = 0;
  unsigned alloc = 0;
  unsigned alloc_id = 0;
  unsigned onu = 0;
  unsigned profile = 0;
  unsigned interval = 0;
  unsigned phase = 0;
  unsigned fixed = 0;
  unsigned dflt = 0;
  unsigned max = 0;
};

struct Hint {
  bool valid = false;
  unsigned alloc_id = 0;
  unsigned target = 0;
  unsigned size = 0;
};

struct Grant {
  unsigned profile, burst_first, gen, index, onu, start, size;
  bool operator==(const Grant& o) const {
    return profile == o.profile && burst_first == o.burst_first && gen == o.gen &&
           index == o.index && onu == o.onu && start == o.start && size == o.size;
  }
};

unsigned gen_of(unsigned alloc, unsigned round) { return (alloc * 5 + round) & 15; }

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng(seed) {
    context = std::make_unique<VerilatedContext>();
    context->randReset(2);
    top = std::make_unique<Vgd_cal>(context.get(), "tb");
    profiles = {{4, 10, false}, {8, 20, true}, {2, 6, true}};
    top->clk_i = 0;
    top->rst_ni = 0;
    top->cal_copy_start_i = 0;
    top->cal_copy_valid_i = 0;
    top->cal_copy_done_i = 0;
    top->gen_req_ready_i = 0;
    top->gen_rsp_valid_i = 0;
    top->hint_write_valid_i = 0;
    top->cal_grant_ready_i = 0;
    top->frame_evt_i = 0;
    top->eval();
    for (int i = 0; i < 4; i++) tick();
    top->rst_ni = 1;
    put_cfg();
    int waited = 0;
    while (!top->init_done_o) {
      tick();
      if (++waited > 5000) fail("no init done");
    }
    std::printf("cal: init done after %d cycles\n", waited);
  }

  void tick() {
    top->clk_i = 0;
    top->eval();
    const bool gen_taken = top->gen_req_valid_o && top->gen_req_ready_i;
    const unsigned gen_index = top->gen_req_index_o;
    top->clk_i = 1;
    top->eval();
    serve_gen(gen_taken, gen_index);
    cycle++;
  }

  [[noreturn]] void fail(const std::string& why) {
    std::printf("cal: FAIL at cycle %" PRIu64 ": %s\n", cycle, why.c_str());
    std::exit(1);
  }

  void put_cfg() {
    for (int w = 0; w < 5; w++) top->port_cfg_i[w] = 0;
    for (int r = 0; r < 3; r++) {
      const unsigned base = 93 + 17 * unsigned(r);
      set_bits(top->port_cfg_i, base, 8, profiles[r].guard);
      set_bits(top->port_cfg_i, base + 8, 8, profiles[r].preamble);
      set_bits(top->port_cfg_i, base + 16, 1, profiles[r].fec);
    }
    set_bits(top->port_cfg_i, 146, 2, 2);
  }

  // Answer each generation read in the cycle after it is taken
  void serve_gen(bool taken, unsigned index) {
    top->gen_rsp_valid_i = taken;
    top->gen_rsp_gen_i = taken ? gen_of(index, round) : 0;
    top->gen_req_ready_i = (rng() % 3) != 0;
    top->eval();
  }

  void random_calendar() {
    for (auto& e : cal) {
      e = Entry();
      e.used = (rng() % 5) < 2;
      e.cls = int(rng() % 3);
      e.alloc = unsigned(rng() % 64);
      e.alloc_id = unsigned(rng() % 16384);
      e.onu = unsigned(rng() % 8);
      e.profile = unsigned(rng() % 3);
      e.interval = e.cls == kClassPeriodic ? 1 + unsigned(rng() % 4) : 0;
      e.phase = e.interval ? unsigned(rng() % (1u << e.interval)) : 0;
      e.fixed = (rng() % 6 == 0) ? 0 : unsigned(rng() % 300);
      e.max = unsigned(rng() % 400);
      e.dflt = e.max ? unsigned(rng() % (e.max + 1)) : 0;
    }
  }

  void copy(unsigned new_round) {
    round = new_round;
    top->cal_copy_start_i = 1;
    tick();
    top->cal_copy_start_i = 0;
    for (int i = 0; i < kEntries; i++) {
      const Entry& e = cal[i];
      auto& b = top->cal_copy_i;
      b[0] = b[1] = b[2] = b[3] = 0;
      set_bits(b, 0, 16, e.max);
      set_bits(b, 16, 16, e.dflt);
      set_bits(b, 32, 16, e.fixed);
      set_bits(b, 48, 4, e.phase);
      set_bits(b, 52, 3, e.interval);
      set_bits(b, 55, 2, e.profile);
      set_bits(b, 57, 8, e.onu);
      set_bits(b, 65, 14, e.alloc_id);
      set_bits(b, 79, 10, e.alloc);
      set_bits(b, 89, 2, unsigned(e.cls));
      set_bits(b, 91, 1, e.used);
      set_bits(b, 92, 6, unsigned(i));
      top->cal_copy_valid_i = 1;
      do {
        top->eval();
        const bool taken = top->cal_copy_ready_o;
        tick();
        if (taken) break;
      } while (true);
      top->cal_copy_valid_i = 0;
      if (rng() % 4 == 0) tick();
    }
    top->cal_copy_done_i = 1;
    tick();
    top->cal_copy_done_i = 0;
    int waited = 0;
    while (top->copy_busy_o) {
      tick();
      if (++waited > 5000) fail("copy does not end");
    }
    std::printf("cal: copy of round %u took %d cycles after its done pulse\n", round, waited);
  }

  // Expected slot order, anchors and region
  std::vector<int> order;
  std::vector<unsigned> first_start;
  unsigned region = 0;

  void place() {
    order.clear();
    for (int i = 0; i < kEntries; i++) {
      if (cal[i].used) order.push_back(i);
    }
    std::sort(order.begin(), order.end(), [&](int a, int b) {
      const Entry& x = cal[a];
      const Entry& y = cal[b];
      if (x.onu != y.onu) return x.onu < y.onu;
      if (x.cls != y.cls) return x.cls < y.cls;
      if (x.interval != y.interval) return x.interval < y.interval;
      return a < b;
    });
    first_start.assign(order.size(), 0);
    unsigned cursor = 0;
    for (size_t k = 0; k < order.size(); k++) {
      const Entry& e = cal[order[k]];
      const Profile& p = profiles[e.profile];
      if (k == 0 || cal[order[k - 1]].onu != e.onu) {
        cursor += p.guard + p.preamble;
        first_start[k] = cursor;
      }
      cursor += wire(e.cls == kClassLowLatency ? e.max : e.fixed, p.fec);
    }
    region = cursor;
  }

  // Store a hint for the frame that comes ahead frames after the current one, by its epoch
  void write_hint(int entry, unsigned ahead, unsigned alloc_id, unsigned size) {
    const unsigned target = (epoch + ahead) & 0xFFFF;
    set_bits(top->hint_write_i, 0, 16, size);
    set_bits(top->hint_write_i, 16, 14, alloc_id);
    set_bits(top->hint_write_i, 30, 16, target);
    set_bits(top->hint_write_i, 46, 6, unsigned(entry));
    top->hint_write_valid_i = 1;
    tick();
    top->hint_write_valid_i = 0;
    store[entry][target % 16] = {true, alloc_id, target, size};
  }

  void random_hints() {
    for (int i = 0; i < kEntries; i++) {
      if (rng() % 3 != 0) continue;
      const Entry& e = cal[i];
      unsigned alloc_id = (rng() % 4 == 0) ? unsigned(rng() % 16384) : e.alloc_id;
      unsigned size = (rng() % 5 == 0) ? e.max + 1 + unsigned(rng() % 20) :
                                         unsigned(rng() % (e.max + 1));
      write_hint(i, unsigned(rng() % 3), alloc_id, size);
    }
  }

  // Walk one frame and compare its list
  void frame(unsigned f) {
    std::vector<Grant> expect;
    int stale_expect = 0;
    for (size_t k = 0; k < order.size();) {
      const unsigned onu = cal[order[k]].onu;
      unsigned cursor = first_start[k];
      bool open = false;
      for (; k < order.size() && cal[order[k]].onu == onu; k++) {
        const Entry& e = cal[order[k]];
        const unsigned mask = (1u << e.interval) - 1;
        const bool due = e.cls == kClassLowLatency || (f & mask) == e.phase;
        unsigned size = e.fixed;
        if (e.cls == kClassLowLatency) {
          const Hint& h = store[order[k]][epoch % 16];
          const bool good = h.valid && h.target == epoch && h.alloc_id == e.alloc_id &&
                            h.size <= e.max;
          size = good ? h.size : e.dflt;
        }
        if (!due || size == 0) continue;
        expect.push_back({e.profile, open ? 0u : 1u, gen_of(e.alloc, round), e.alloc, e.onu,
                          cursor, size});
        open = true;
        cursor += wire(size, profiles[e.profile].fec);
      }
    }
    for (int i = 0; i < kEntries; i++) {
      Hint& h = store[i][epoch % 16];
      if (!h.valid || h.target != epoch) continue;
      const Entry& e = cal[i];
      const bool good = e.used && e.cls == kClassLowLatency && h.alloc_id == e.alloc_id &&
                        h.size <= e.max;
      if (!good) stale_expect++;
      // The walk of its frame takes the hint out of the store
      h.valid = false;
      hint_uses += good ? 1u : 0u;
    }

    set_bits(top->frame_evt_i, 32, 16, f);
    set_bits(top->frame_evt_i, 16, 16, epoch);
    set_bits(top->frame_evt_i, 50, 1, 1);
    tick();
    set_bits(top->frame_evt_i, 50, 1, 0);
    std::vector<Grant> got;
    int stale = 0;
    int waited = 0;
    while (true) {
      top->cal_grant_ready_i = (rng() % 4) != 0;
      top->eval();
      const bool take = top->cal_grant_valid_o && top->cal_grant_ready_i;
      const uint64_t beat = top->cal_grant_o;
      stale += top->hint_stale_o;
      tick();
      if (++waited > 2000) fail("no list end in frame " + std::to_string(f));
      if (!take) continue;
      if ((beat >> 57) & 1) break;
      got.push_back({unsigned(get_bits(beat, 55, 2)), unsigned(get_bits(beat, 54, 1)),
                     unsigned(get_bits(beat, 50, 4)), unsigned(get_bits(beat, 40, 10)),
                     unsigned(get_bits(beat, 32, 8)), unsigned(get_bits(beat, 16, 16)),
                     unsigned(get_bits(beat, 0, 16))});
    }
    for (int i = 0; i < 4; i++) {
      stale += top->hint_stale_o;
      tick();
    }
    if (got.size() != expect.size()) {
      fail("frame " + std::to_string(f) + ": " + std::to_string(got.size()) + " grants, expected " +
           std::to_string(expect.size()));
    }
    for (size_t i = 0; i < got.size(); i++) {
      if (!(got[i] == expect[i])) {
        char text[200];
        std::snprintf(text, sizeof text,
                      "frame %u grant %zu: onu %u alloc %u start %u size %u first %u, expected "
                      "onu %u alloc %u start %u size %u first %u",
                      f, i, got[i].onu, got[i].index, got[i].start, got[i].size,
                      got[i].burst_first, expect[i].onu, expect[i].index, expect[i].start,
                      expect[i].size, expect[i].burst_first);
        fail(text);
      }
    }
    if (stale != stale_expect) {
      fail("frame " + std::to_string(f) + ": " + std::to_string(stale) + " stale hints, expected " +
           std::to_string(stale_expect));
    }
    grants += got.size();
    stales += unsigned(stale);
  }

  // Change the port's rate, which discards every stored hint
  void set_rate(unsigned rate) {
    if (rate != port_rate) {
      for (auto& row : store) {
        for (auto& h : row) h.valid = false;
      }
    }
    port_rate = rate;
    set_bits(top->port_cfg_i, 146, 2, rate);
    for (int i = 0; i < 4; i++) tick();
  }

  // Pass the snapshot of a frame while the rate is off, which sends no list
  void skip_frame(unsigned f) {
    set_bits(top->frame_evt_i, 32, 16, f);
    set_bits(top->frame_evt_i, 16, 16, epoch);
    set_bits(top->frame_evt_i, 50, 1, 1);
    tick();
    set_bits(top->frame_evt_i, 50, 1, 0);
    top->cal_grant_ready_i = 1;
    for (int i = 0; i < 40; i++) {
      top->eval();
      if (top->cal_grant_valid_o) fail("a list in frame " + std::to_string(f) + " with the rate off");
      if (top->hint_stale_o) fail("a stale hint in frame " + std::to_string(f) + " with the rate off");
      tick();
    }
  }

  // A calendar of 16 low-latency entries whose hints differ from their default sizes
  void hint_calendar() {
    for (int i = 0; i < kEntries; i++) {
      Entry& e = cal[i];
      e = Entry();
      e.used = i < 16;
      e.cls = kClassLowLatency;
      e.alloc = unsigned(i);
      e.alloc_id = 1000 + unsigned(i);
      e.onu = unsigned(i / 4);
      e.profile = unsigned(i % 3);
      e.max = 200;
      e.dflt = 7;
    }
  }

  // Store a hint for every low-latency entry in each of the next 15 frames, the frame of the
  // next snapshot included
  void hints_ahead() {
    for (int i = 0; i < 16; i++) {
      for (unsigned ahead = 0; ahead < 15; ahead++) {
        write_hint(i, ahead, cal[i].alloc_id, 20 + ahead + unsigned(i));
      }
    }
  }

  void check_region() {
    for (int k = 0; k < 4; k++) {
      const unsigned got = unsigned(get_bits(top->dyn_start_o, 16 * unsigned(k), 16));
      if (got != region) fail("dyn_start " + std::to_string(got) + ", expected " + std::to_string(region));
    }
    if (!top->dyn_ready_o) fail("dyn_ready low after the copy");
    for (int i = 0; i < kEntries; i++) {
      const uint64_t view = get_bits(top->ll_view_o, 31 * unsigned(i), 31);
      const Entry& e = cal[i];
      const bool ll = e.used && e.cls == kClassLowLatency;
      const uint64_t expect = ll ? ((1ull << 30) | (uint64_t(e.alloc_id) << 16) | e.max) :
                                   ((uint64_t(e.alloc_id) << 16) | e.max);
      if (view != expect) fail("ll_view of entry " + std::to_string(i) + " differs");
    }
  }

  std::mt19937_64 rng;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vgd_cal> top;
  std::vector<Profile> profiles;
  Entry cal[kEntries];
  Hint store[kEntries][16];
  uint64_t cycle = 0;
  unsigned epoch = 0x2345;
  unsigned round = 0;
  unsigned port_rate = 2;
  unsigned hint_uses = 0;
  size_t grants = 0;
  unsigned stales = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  gd_cover::start(argc, argv);
  const int rounds = 6;
  const int frames = 20;
  Bench bench(7);
  unsigned f = 0xFFF8;
  for (int r = 0; r < rounds; r++) {
    bench.random_calendar();
    bench.copy(unsigned(r));
    bench.place();
    bench.check_region();
    std::printf("cal: round %d: %zu used entries, region %u words\n", r, bench.order.size(),
                bench.region);
    for (int k = 0; k < frames; k++, f = (f + 1) & 0xFFFF) {
      // Renumber the frames in some rounds, while the epochs count on
      if (k == frames / 2 && (r % 2) == 1) {
        f = (f + 0x0733) & 0xFFFF;
        std::printf("cal: round %d: frames renumbered, next frame %u\n", r, f);
      }
      bench.random_hints();
      bench.frame(f);
      bench.epoch = (bench.epoch + 1) & 0xFFFF;
    }
  }

  // Stored hints never outlive their frame: walk each stored frame, then pass the rate off and
  // on before the stored frames, and walk on until the epochs have wrapped past every one
  bench.hint_calendar();
  bench.copy(unsigned(rounds));
  bench.place();
  bench.check_region();
  const unsigned wrap = 1u << 16;
  for (int pass = 0; pass < 2; pass++) {
    const unsigned uses_before = bench.hint_uses;
    const unsigned first = bench.epoch;
    bench.hints_ahead();
    std::printf("cal: wrap pass %d: 240 hints stored for epochs %u to %u\n", pass, first,
                (first + 14) & 0xFFFF);
    unsigned walked = 0;
    if (pass == 1) {
      bench.frame(f);
      f = (f + 1) & 0xFFFF;
      bench.epoch = (bench.epoch + 1) & 0xFFFF;
      walked++;
      bench.set_rate(0);
      for (int k = 0; k < 3; k++, walked++) {
        bench.skip_frame(f);
        f = (f + 1) & 0xFFFF;
        bench.epoch = (bench.epoch + 1) & 0xFFFF;
      }
      bench.set_rate(2);
      std::printf("cal: wrap pass %d: rate off for 3 frames and on again\n", pass);
    }
    for (; walked < wrap + 16; walked++) {
      bench.frame(f);
      f = (f + 1) & 0xFFFF;
      bench.epoch = (bench.epoch + 1) & 0xFFFF;
      if (walked == 15) {
        std::printf("cal: wrap pass %d: %u hints used in their frames\n", pass,
                    bench.hint_uses - uses_before);
      }
      if (walked % 16384 == 0 && walked > 0) {
        std::printf("cal: wrap pass %d: %u frames walked\n", pass, walked);
      }
    }
    const unsigned expect_uses = pass == 0 ? 240 : 16;
    if (bench.hint_uses - uses_before != expect_uses) {
      bench.fail("wrap pass " + std::to_string(pass) + ": " +
                 std::to_string(bench.hint_uses - uses_before) + " hints used, expected " +
                 std::to_string(expect_uses));
    }
    std::printf("cal: wrap pass %d: no hint used again after %u frames\n", pass, walked);
  }

  gd_cover::write(bench.context.get());
  std::printf("cal: PASS, %d rounds, %zu calendar grants, %u stale hints\n", rounds, bench.grants,
              bench.stales);
  return 0;
}
