// Map emission bench for maps that the burst builder drops

#include <cinttypes>
#include <cstdio>
#include <string>
#include <vector>

#include "Vgd_out_emit.h"
#include "verilated.h"

namespace {

constexpr unsigned kPort = 1;
constexpr unsigned kRate10G = 2;
constexpr uint64_t kDescHeader = 0x8;
constexpr uint64_t kDescTruncated = 0xE;

uint64_t header(uint16_t frame, uint16_t count) {
  return kDescHeader << 60 | uint64_t(kPort) << 58 | uint64_t(frame) << 40 | uint64_t(count) << 24;
}

uint64_t marker(uint16_t frame, uint16_t sent, bool no_job, uint16_t missed) {
  return kDescTruncated << 60 | uint64_t(kPort) << 58 | uint64_t(frame) << 40 | uint64_t(sent) << 24 |
         uint64_t(no_job) << 16 | missed;
}

struct Bench {
  VerilatedContext context;
  Vgd_out_emit top{&context, "tb"};
  uint64_t cycle = 0;
  int errors = 0;
  int misses = 0;
  std::vector<uint64_t> out;

  void error(const std::string& text) {
    errors++;
    std::printf("out: ERROR at cycle %" PRIu64 ": %s\n", cycle, text.c_str());
  }

  // Take the outputs of this cycle, then clock
  void tick() {
    top.eval();
    if (top.gnt_tvalid_o && top.gnt_tready_i) {
      out.push_back(top.gnt_tdata_o);
      if (!top.gnt_tlast_o) error("beat without tlast where each beat ends its map or marker");
    }
    if (top.deadline_miss_o) misses++;
    top.clk_i = 1;
    top.eval();
    top.clk_i = 0;
    top.eval();
    cycle++;
    top.snapshot_i = 0;
    top.deadline_i = 0;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }

  void snapshot(uint16_t frame) {
    top.map_frame_i = frame;
    top.snapshot_i = 1;
    tick();
  }

  void deadline() {
    top.deadline_i = 1;
    tick();
  }

  // Offer one beat with tlast until the unit takes it
  void offer(uint64_t beat, const std::string& what) {
    top.map_tdata_i = beat;
    top.map_tlast_i = 1;
    top.map_tvalid_i = 1;
    for (int i = 0; i < 20; i++) {
      top.eval();
      const bool taken = top.map_tready_o;
      tick();
      if (taken) {
        top.map_tvalid_i = 0;
        return;
      }
    }
    top.map_tvalid_i = 0;
    error(what + " was not taken within 20 cycles");
  }

  void expect_out(const std::vector<uint64_t>& beats, const std::string& what) {
    if (out != beats) {
      std::string text = what + ": " + std::to_string(out.size()) + " beats out, expected " + std::to_string(beats.size());
      for (uint64_t b : out) {
        char word[24];
        std::snprintf(word, sizeof word, " %016" PRIx64, b);
        text += word;
      }
      error(text);
    } else {
      std::printf("out: %s: as expected\n", what.c_str());
    }
    out.clear();
  }

  void expect_misses(int count, const std::string& what) {
    if (misses != count) error(what + ": " + std::to_string(misses) + " misses, expected " + std::to_string(count));
  }

  int run() {
    top.clk_i = 0;
    top.rst_ni = 0;
    top.init_done_i = 0;
    top.rate_i = kRate10G;
    top.snapshot_i = 0;
    top.deadline_i = 0;
    top.map_frame_i = 0;
    top.cycle_skipped_i = 0;
    top.job_wait_i = 0;
    top.min_margin_clear_i = 0;
    top.map_tvalid_i = 0;
    top.map_tlast_i = 0;
    top.map_tdata_i = 0;
    top.gnt_tready_i = 1;
    idle(4);
    top.rst_ni = 1;
    top.init_done_i = 1;
    idle(4);

    // A map dropped before its deadline is missed at the deadline, and no frame is owed
    std::printf("out: map of frame 5 dropped before its deadline\n");
    snapshot(5);
    idle(10);
    offer(marker(5, 0, false, 1), "marker of the dropped map of frame 5");
    idle(20);
    expect_out({}, "nothing sent for the dropped map before its deadline");
    deadline();
    idle(6);
    expect_out({marker(5, 0, false, 1)}, "marker of frame 5 at its deadline");
    expect_misses(1, "frame 5");

    std::printf("out: map of frame 6 sent whole after the dropped map\n");
    snapshot(6);
    idle(10);
    offer(header(6, 0), "header of frame 6");
    idle(6);
    deadline();
    idle(6);
    expect_out({header(6, 0)}, "map of frame 6");
    expect_misses(1, "frame 6");

    // A map dropped after its deadline is owed, and its marker is taken and dropped
    std::printf("out: map of frame 7 dropped after its deadline\n");
    snapshot(7);
    idle(10);
    deadline();
    idle(6);
    expect_out({marker(7, 0, false, 1)}, "marker of frame 7 at its deadline");
    expect_misses(2, "frame 7");
    offer(marker(7, 0, false, 1), "marker of the dropped map of frame 7");
    idle(10);
    expect_out({}, "nothing sent for the late marker of frame 7");

    std::printf("out: map of frame 8 sent whole after the owed frame\n");
    snapshot(8);
    idle(10);
    offer(header(8, 0), "header of frame 8");
    idle(6);
    deadline();
    idle(6);
    expect_out({header(8, 0)}, "map of frame 8");
    expect_misses(2, "frame 8");

    top.final();
    std::printf("out: %s after %" PRIu64 " cycles, %d errors\n", errors ? "FAILED" : "PASS", cycle, errors);
    return errors ? 1 : 0;
  }
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench;
  return bench.run();
}
