// Calendar grants through the top level

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>
#include <vector>

#include "Vgd_top.h"
#include "cal_bench.h"
#include "verilated.h"
#include "../cover/tb_coverage.h"

namespace {

constexpr unsigned kPeriod = 53125;
constexpr int kMaps = 20;
constexpr unsigned kRegion = 498;
constexpr unsigned kDynamicOverhead = 14;

struct Grant {
  unsigned kind, profile, first, report, gen, index, onu, start, size;
};

struct Map {
  unsigned frame = 0;
  unsigned count = 0;
  std::vector<Grant> grants;
};

class Bench {
 public:
  Bench() {
    context = std::make_unique<VerilatedContext>();
    context->randReset(2);
    top = std::make_unique<Vgd_top>(context.get(), "tb");
    top->clk_i = 0;
    top->rst_ni = 0;
    top->s_axil_awvalid_i = 0;
    top->s_axil_wvalid_i = 0;
    top->s_axil_bready_i = 0;
    top->s_axil_arvalid_i = 0;
    top->s_axil_rready_i = 0;
    top->s_axil_awprot_i = 0;
    top->s_axil_arprot_i = 0;
    top->frame_sync_i = 0;
    top->rpt_tvalid_i = 0;
    top->gnt_tready_i = 1;
    top->hint_tvalid_i = 0;
    top->wake_tvalid_i = 0;
    top->eval();
    for (int i = 0; i < 4; i++) tick();
    top->rst_ni = 1;
    for (int i = 0; i < 3000 && (read(0x0C) & 1) == 0; i++) tick();
    std::printf("top_cal: initialization done at cycle %" PRIu64 "\n", cycle);
  }

  void tick() {
    top->clk_i = 0;
    top->eval();
    if (top->gnt_tvalid_o && top->gnt_tready_i) take(top->gnt_tdata_o, top->gnt_tlast_o);
    top->clk_i = 1;
    top->eval();
    cycle++;
    if (locked && (cycle - lock_cycle) % kPeriod == 0) top->frame_sync_i ^= 1;
  }

  [[noreturn]] void fail(const std::string& why) {
    std::printf("top_cal: FAIL at cycle %" PRIu64 ": %s\n", cycle, why.c_str());
    std::exit(1);
  }

  unsigned write(unsigned addr, uint32_t data) {
    return cal_bench::axil_write(*top, [&] { tick(); }, [&](const std::string& why) { fail(why); },
                                 addr, data);
  }

  uint32_t read(unsigned addr) {
    return cal_bench::axil_read(*top, [&] { tick(); }, [&](const std::string& why) { fail(why); },
                                addr);
  }

  void table(unsigned table, unsigned index, uint32_t w0, uint32_t w1, uint32_t w2, uint32_t w3) {
    const uint32_t words[4] = {w0, w1, w2, w3};
    cal_bench::table_write(*top, [&] { tick(); }, [&](const std::string& why) { fail(why); }, table,
                           index, words);
  }

  void take(uint64_t beat, bool last) {
    const unsigned type = unsigned(beat >> 60);
    if (type == 0x8) {
      maps.emplace_back();
      maps.back().frame = unsigned(cal_bench::get_bits(beat, 40, 16));
      maps.back().count = unsigned(cal_bench::get_bits(beat, 24, 16));
    } else if (type == 0x9) {
      if (maps.empty()) fail("grant before any header");
      maps.back().grants.push_back(
          {unsigned(cal_bench::get_bits(beat, 58, 2)), unsigned(cal_bench::get_bits(beat, 56, 2)),
           unsigned(cal_bench::get_bits(beat, 55, 1)), unsigned(cal_bench::get_bits(beat, 54, 1)),
           unsigned(cal_bench::get_bits(beat, 50, 4)), unsigned(cal_bench::get_bits(beat, 40, 10)),
           unsigned(cal_bench::get_bits(beat, 32, 8)), unsigned(cal_bench::get_bits(beat, 16, 16)),
           unsigned(cal_bench::get_bits(beat, 0, 16))});
    } else {
      fail("beat of type " + std::to_string(type) + " on gnt");
    }
    if (last && maps.back().grants.size() != maps.back().count) fail("map ends short");
  }

  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vgd_top> top;
  std::vector<Map> maps;
  uint64_t cycle = 0;
  bool locked = false;
  uint64_t lock_cycle = 0;
};

// Calendar grants expected in frame f, from the entries written below
std::vector<Grant> expected(unsigned f) {
  std::vector<Grant> grants;
  if (f % 4 == 0) grants.push_back({1, 1, 1, 0, 1, 3, 0, 28, 200});
  grants.push_back({1, 0, 1, 0, 1, 0, 1, 274, 100});
  if (f % 2 == 1) grants.push_back({1, 0, 0, 0, 1, 1, 1, 374, 50});
  grants.push_back({1, 0, 1, 0, 1, 2, 2, 438, 30});
  return grants;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  gd_cover::start(argc, argv);
  Bench bench;

  // Port 0 at 10G with a plain and an FEC profile
  bench.write(0x100, 2);
  bench.write(0x114, 4 | (10 << 8));
  bench.write(0x118, 8 | (20 << 8) | (1 << 16));

  // Poll every 8 frames with 4 words
  bench.write(0x120, 3 | (4 << 8));

  // Calendar ONUs 0 to 2, ONU 0 on the FEC profile, and dynamic ONU 3
  bench.table(1, 0, 1 | (1 << 1) | (1 << 3), 0, 0, 0);
  bench.table(1, 1, 1 | (1 << 3), 0, 0, 0);
  bench.table(1, 2, 1 | (1 << 3), 0, 0, 0);
  bench.table(1, 3, 1 | (4 << 8), 0, 0, 0);

  // Allocs 0 and 1 fixed-interval on ONU 1, 2 low-latency on ONU 2, 3 fixed-interval on ONU 0
  bench.table(0, 0, 100 | (1u << 16) | (1u << 24) | (1u << 28), 0, 0, 1000);
  bench.table(0, 1, 101 | (1u << 16) | (1u << 24) | (1u << 28), 0, 0, 1000);
  bench.table(0, 2, 102 | (2u << 16) | (1u << 24) | (2u << 28), 0, 0, 1000);
  bench.table(0, 3, 103 | (0u << 16) | (1u << 24) | (1u << 28), 0, 0, 1000);
  bench.table(0, 4, 104 | (3u << 16) | (1u << 24), 0, 0, 1000);

  // Constant, every second frame, low-latency and every fourth frame
  bench.table(2, 0, 0 | (1u << 16), 100, 0, 0);
  bench.table(2, 1, 1 | (1u << 16) | (1u << 24), 50 | (1u << 16), 0, 0);
  bench.table(2, 2, 2 | (1u << 16), 0, 30 | (60u << 16), 0);
  bench.table(2, 3, 3 | (1u << 16) | (2u << 24), 200, 0, 0);
  bench.write(0x104, 1);

  // Lock the port and take the maps
  bench.locked = true;
  bench.lock_cycle = bench.cycle;
  while (bench.maps.size() < kMaps + 1) {
    bench.tick();
    if (bench.cycle > uint64_t(kMaps + 4) * kPeriod) bench.fail("too few maps");
  }
  const uint32_t commit = bench.read(0x104);
  if ((commit >> 16) != 1) bench.fail("commit not applied, COMMIT reads " + std::to_string(commit));

  size_t polls = 0;
  for (int m = 0; m < kMaps; m++) {
    const Map& map = bench.maps[size_t(m)];
    const std::vector<Grant> expect = expected(map.frame);

    // Dynamic grants follow the calendar grants, from the end of the calendar region
    size_t dynamic = 0;
    for (size_t i = expect.size(); i < map.grants.size(); i++) {
      const Grant& g = map.grants[i];
      if (g.kind != 0 || g.start < kRegion + kDynamicOverhead) {
        bench.fail("map of frame " + std::to_string(map.frame) + ": grant " + std::to_string(i) +
                   " of kind " + std::to_string(g.kind) + " at " + std::to_string(g.start) +
                   " after the calendar grants");
      }
      if (i == expect.size() && g.start != kRegion + kDynamicOverhead) {
        bench.fail("first dynamic grant at " + std::to_string(g.start));
      }
      dynamic++;
    }
    polls += dynamic;
    if (map.grants.size() - dynamic != expect.size()) {
      bench.fail("map of frame " + std::to_string(map.frame) + " has " +
                 std::to_string(map.grants.size()) + " grants, expected " +
                 std::to_string(expect.size()));
    }
    for (size_t i = 0; i < expect.size(); i++) {
      const Grant& g = map.grants[i];
      const Grant& e = expect[i];
      if (g.kind != e.kind || g.profile != e.profile || g.first != e.first ||
          g.report != e.report || g.gen != e.gen || g.index != e.index || g.onu != e.onu ||
          g.start != e.start || g.size != e.size) {
        bench.fail("map of frame " + std::to_string(map.frame) + ": grant " + std::to_string(i) +
                   " at " + std::to_string(g.start) + " size " + std::to_string(g.size) +
                   " differs from the one expected at " + std::to_string(e.start));
      }
    }
    std::printf("top_cal: map of frame %u: %zu calendar grants as expected, %zu dynamic\n",
                map.frame, expect.size(), dynamic);
  }
  if (polls == 0) bench.fail("no poll grant in the dynamic region");
  gd_cover::write(bench.context.get());
  std::printf("top_cal: PASS, %d maps checked, %zu poll grants from word %u\n", kMaps, polls,
              kRegion + kDynamicOverhead);
  return 0;
}
