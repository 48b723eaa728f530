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
  int no_job_cases = 0;
  std::vector<uint64_t> out;

  // Job of the current DBA cycle, as the allocator reports it
  int64_t snapshot_cycle = -1;
  int64_t boundary_cycle = -1;
  bool job_wait = false;
  bool cycle_skipped = false;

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
    top.boundary_i = 0;
    top.deadline_i = 0;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }

  void snapshot(uint16_t frame) {
    snapshot_cycle = int64_t(cycle);
    top.map_frame_i = frame;
    top.snapshot_i = 1;
    tick();
  }

  // Start a DBA cycle with this snapshot
  void boundary(uint16_t frame) {
    boundary_cycle = int64_t(cycle);
    top.boundary_i = 1;
    snapshot(frame);
  }

  void deadline() {
    top.deadline_i = 1;
    tick();
  }

  // Judge no_job by the rule of *Cycle without a job*: set when the job of the frame's cycle has not
  // started its gather at the deadline. The allocator posts the job in the cycle after the boundary and
  // reports it on job_wait_i only from the cycle after the post, so the job has not started at a
  // deadline in the post cycle although job_wait_i is still low there.
  bool job_missing(int64_t at) const {
    const bool in_post_cycle = boundary_cycle >= 0 && at == boundary_cycle + 1;
    return cycle_skipped || job_wait || in_post_cycle;
  }

  // Fire a deadline a given number of cycles after the last snapshot, with the job flags as set, and
  // expect the marker of the map missed alone there
  void deadline_after_snapshot(uint16_t frame, int64_t after, const std::string& what) {
    idle(int(snapshot_cycle + after - int64_t(cycle)));
    top.job_wait_i = job_wait;
    top.cycle_skipped_i = cycle_skipped;
    const bool no_job = job_missing(int64_t(cycle));
    std::printf("out: %s: deadline %" PRId64 " cycles after the snapshot, job_wait_i %d, cycle_skipped_i %d, model no_job %d\n",
                what.c_str(), after, int(job_wait), int(cycle_skipped), int(no_job));
    deadline();
    top.job_wait_i = 0;
    top.cycle_skipped_i = 0;
    idle(6);
    expect_out({marker(frame, 0, no_job, 1)}, what);
    no_job_cases++;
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
    top.boundary_i = 0;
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

    // Maps missed alone at deadlines near the boundary. Each owes its frame, so its header is
    // offered afterwards and dropped.
    std::printf("out: no_job of maps missed near a boundary\n");
    struct NoJobCase {
      int64_t after;
      bool boundary;
      bool job_wait;
      bool skipped;
      const char* what;
    };
    const std::vector<NoJobCase> cases = {
        {1, true, false, false, "deadline in the post cycle"},
        {2, true, false, false, "deadline two cycles after the boundary"},
        {3, true, false, false, "deadline three cycles after the boundary"},
        {40, true, false, false, "deadline 40 cycles after the boundary"},
        {1, false, false, false, "deadline one cycle after a snapshot that is no boundary"},
        {40, true, true, false, "deadline while the job waits"},
        {40, true, false, true, "deadline in a skipped cycle"},
    };
    uint16_t frame = 20;
    int expected_misses = 2;
    for (const NoJobCase& test : cases) {
      if (test.boundary) {
        boundary(frame);
      } else {
        snapshot(frame);
      }
      job_wait = test.job_wait;
      cycle_skipped = test.skipped;
      deadline_after_snapshot(frame, test.after, std::string(test.what) + ", frame " + std::to_string(frame));
      job_wait = false;
      cycle_skipped = false;
      expected_misses++;
      expect_misses(expected_misses, "frame " + std::to_string(frame));
      if (!test.skipped) {
        offer(header(frame, 0), "late header of frame " + std::to_string(frame));
        idle(10);
        expect_out({}, "nothing sent for the late map of frame " + std::to_string(frame));
      }
      frame++;
    }
    std::printf("out: %d no_job cases\n", no_job_cases);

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
