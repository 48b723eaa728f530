// Frame timing bench for sync edges off their period and the deadline lead

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vgd_out.h"
#include "verilated.h"

namespace {

constexpr unsigned kPort = 1;
constexpr unsigned kRate10G = 2;
constexpr uint64_t kDescHeader = 0x8;
constexpr uint64_t kDescGrant = 0x9;
constexpr uint64_t kDescTruncated = 0xE;

// Timing figures of the interface specification
constexpr int64_t kDeadlineCount = 8520;
constexpr int64_t kRequiredLead = 8500;
constexpr int64_t kPinToEdge = 3;
constexpr int64_t kMaxPeriod = (1 << 17) - 1;
constexpr int64_t kSnapshotSpacing = 4096;
constexpr uint32_t kNominal = 53125;

// Bit positions of the package structs
constexpr unsigned kCfgPeriod = 0;
constexpr unsigned kCfgTolerance = 17;
constexpr unsigned kCfgSnapshot = 77;
constexpr unsigned kCfgCycleLen = 144;
constexpr unsigned kCfgRate = 146;
constexpr unsigned kEvtStart = 51;
constexpr unsigned kEvtSnapshot = 50;
constexpr unsigned kEvtBoundary = 49;
constexpr unsigned kEvtDeadline = 48;
constexpr unsigned kEvtMapFrame = 32;
constexpr unsigned kPortEvtMissing = 6;
constexpr unsigned kPortEvtRelock = 5;
constexpr unsigned kPortEvtMiss = 4;

template <typename T>
void set_bits(T& sig, unsigned lsb, unsigned width, uint64_t value) {
  unsigned done = 0;
  while (done < width) {
    const unsigned bit = lsb + done;
    const unsigned word = bit / 32;
    const unsigned offset = bit % 32;
    const unsigned take = std::min(32 - offset, width - done);
    const uint32_t mask = uint32_t(((1ull << take) - 1) << offset);
    sig[word] = (sig[word] & ~mask) | (uint32_t((value >> done) << offset) & mask);
    done += take;
  }
}

uint64_t bits(uint64_t value, unsigned lsb, unsigned width) { return (value >> lsb) & ((1ull << width) - 1); }

uint64_t header(uint16_t frame, uint16_t count) {
  return kDescHeader << 60 | uint64_t(kPort) << 58 | uint64_t(frame) << 40 | uint64_t(count) << 24;
}

uint64_t grant(uint16_t index) { return kDescGrant << 60 | uint64_t(index) << 32 | 16; }

// Reference frame timer, written from the edge and event tables of *Frame timing*
struct RefTimer {
  int64_t nominal = kNominal;
  int nominal_delay = 0;
  int64_t tolerance = 8;
  int64_t snapshot_offset = 0;
  int cycle_frames = 1;

  bool locked = false;
  int64_t count = 0;
  int64_t period = kNominal;
  bool edge_frame = false;
  bool before_edge = false;
  bool waiting = false;
  bool held = false;
  int64_t last_edge = 0;
  bool snap_done = false;
  bool deadline_done = false;
  bool any_snapshot = false;
  int64_t last_snapshot = 0;
  uint16_t frame = 0;
  int frames_left = 0;

  // Events of the current cycle
  bool start = false;
  bool snapshot = false;
  bool boundary = false;
  bool deadline = false;
  bool relock = false;
  bool missing = false;
  uint16_t map_frame = 0;

  int relocks = 0;
  int missings = 0;
  int held_starts = 0;
  std::vector<int64_t> starts;
  std::vector<int64_t> snapshots;
  std::vector<int64_t> boundaries;
  std::vector<int64_t> deadlines;

  int64_t deadline_count() const { return period >= kDeadlineCount ? period - kDeadlineCount : 0; }

  // Start a frame with the count as it stands, firing a deadline that is still open
  void begin_frame(int64_t cycle) {
    start = true;
    if (locked && snap_done && !deadline_done) deadline = true;
    snap_done = false;
    deadline_done = false;
    starts.push_back(cycle);
  }

  // Restart the count for a due start, and hold the start when the snapshot has not fired
  void due(int64_t cycle) {
    count = 0;
    if (held) return;
    if (snap_done) {
      frame++;
      begin_frame(cycle);
    } else {
      held = true;
    }
  }

  void take_edge(int64_t cycle) {
    waiting = false;
    edge_frame = true;
    last_edge = cycle;
  }

  // Step one cycle, with an edge when the synchronized toggle reaches the port
  void step(int64_t cycle, bool edge) {
    start = snapshot = boundary = deadline = relock = missing = false;

    // Follow a written nominal period from the count of the cycle after the write
    if (nominal_delay > 0 && --nominal_delay == 0) period = nominal;
    if (!locked) {
      if (!edge) return;
      count = 0;
      begin_frame(cycle);
      locked = true;
      take_edge(cycle);
    } else {
      const int64_t at = count + 1;
      const int64_t ontime = std::max<int64_t>(period - tolerance, 0);
      const bool held_before = held;
      if (edge && waiting && at <= tolerance) {
        // Realign the own-timed frame on its late edge
        if (before_edge) period = std::min<int64_t>(cycle - last_edge, kMaxPeriod);
        take_edge(cycle);
        count = 0;
      } else if (edge && at >= ontime) {
        if (edge_frame) period = std::min<int64_t>(cycle - last_edge, kMaxPeriod);
        take_edge(cycle);
        due(cycle);
      } else if (edge) {
        // An edge T + 1 after an own-timed start is missing and re-locks
        relock = true;
        relocks++;
        if (waiting) {
          missing = true;
          missings++;
        }
        take_edge(cycle);
        due(cycle);
      } else if (at >= period) {
        before_edge = edge_frame;
        edge_frame = false;
        due(cycle);
        waiting = true;
      } else {
        count = at;
        if (waiting && at > tolerance) {
          waiting = false;
          missing = true;
          missings++;
        }
      }

      // Start a held frame in the cycle after its snapshot, the count running on
      if (held_before && snap_done) {
        held = false;
        frame++;
        held_starts++;
        begin_frame(cycle);
      }
    }

    // Fire the snapshot at its offset, or at once for a held start, and the deadline after it
    const bool spaced = !any_snapshot || cycle - last_snapshot >= kSnapshotSpacing;
    if (!snap_done && !deadline && spaced && (held || count >= snapshot_offset)) {
      snapshot = true;
      snap_done = true;
      any_snapshot = true;
      last_snapshot = cycle;
      map_frame = uint16_t(frame + 1);
      snapshots.push_back(cycle);

      // Start a DBA cycle at the snapshot that finds no frame left, then count its other frames
      boundary = frames_left == 0;
      frames_left = boundary ? cycle_frames - 1 : frames_left - 1;
      if (boundary) boundaries.push_back(cycle);
    } else if (snap_done && !deadline_done && !start && !held && count >= deadline_count()) {
      deadline = true;
    }
    if (deadline) {
      deadline_done = !start;
      deadlines.push_back(cycle);
    }
  }
};

// One map offered on map_t*
struct Map {
  uint16_t frame;
  int64_t first_offer;
  std::vector<uint64_t> beats;
  size_t next = 0;
};

// Result of one map at the output
struct MapResult {
  uint16_t frame = 0;
  bool whole = false;
  bool marker = false;
  bool no_job = false;
  int64_t last_taken = -1;
  int64_t deadline = -1;
};

struct Bench {
  std::string name;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vgd_out> top;
  RefTimer ref;
  int64_t cycle = 0;
  int errors = 0;
  int design_misses = 0;
  int design_relocks = 0;
  int design_missings = 0;
  bool sync_level = false;
  std::set<int64_t> toggles;
  std::vector<int64_t> toggle_log;
  std::deque<Map> maps;
  std::vector<MapResult> results;
  std::set<uint16_t> marker_frames;
  std::vector<int64_t> design_starts;
  std::vector<int64_t> design_snapshots;
  std::vector<int64_t> design_deadlines;
  std::vector<int64_t> design_relock_cycles;
  std::vector<int64_t> design_missing_cycles;
  // Frame events in firing order, with the deadline of a start cycle ahead of the start
  std::string event_order;
  int64_t order_error_cycle = -1;
  bool in_map = false;
  uint16_t out_frame = 0;
  int64_t map_delay = 130;
  int map_grants = 2;
  bool ready = true;

  // Hooks of a test, called in every cycle and at every reference frame start and snapshot
  std::function<void(Bench&)> on_cycle;
  std::function<void(Bench&)> on_start;
  std::function<int64_t(Bench&)> map_offer;

  explicit Bench(const std::string& test) : name(test) {
    context = std::make_unique<VerilatedContext>();
    top = std::make_unique<Vgd_out>(context.get(), "tb");
  }

  void error(const std::string& text) {
    if (errors < 20) std::printf("out-timing: %s: ERROR at cycle %" PRId64 ": %s\n", name.c_str(), cycle, text.c_str());
    errors++;
  }

  void configure(uint32_t period, uint32_t tolerance, uint32_t snapshot) {
    set_bits(top->port_cfg_i, kCfgPeriod, 17, period);
    set_bits(top->port_cfg_i, kCfgTolerance, 4, tolerance);
    set_bits(top->port_cfg_i, kCfgSnapshot, 16, snapshot);
    set_bits(top->port_cfg_i, kCfgCycleLen, 2, 0);
    set_bits(top->port_cfg_i, kCfgRate, 2, kRate10G);
    ref.nominal = period;
    ref.period = period;
    ref.tolerance = tolerance;
    ref.snapshot_offset = snapshot;
  }

  // Set N, the frames of a DBA cycle
  void cycle_length(int frames) {
    set_bits(top->port_cfg_i, kCfgCycleLen, 2, frames == 4 ? 2 : frames == 2 ? 1 : 0);
    ref.cycle_frames = frames;
  }

  // Judge no_job by the rule of *Cycle without a job*: set when the job of the frame's cycle has not
  // started its gather at the deadline. The bench keeps job_wait_i and cycle_skipped_i low, as for a job
  // that starts at once. The allocator posts that job in the cycle after the boundary and can start
  // it in the cycle after that, so only a deadline in the post cycle finds it not started.
  bool job_missing(int64_t at) const { return std::count(ref.boundaries.begin(), ref.boundaries.end(), at - 1) != 0; }

  // Write the nominal period of SYNC in this cycle
  void write_period(uint32_t period) {
    set_bits(top->port_cfg_i, kCfgPeriod, 17, period);
    ref.nominal = period;
    ref.nominal_delay = 3;
  }

  void reset() {
    top->clk_i = 0;
    top->rst_ni = 0;
    top->init_done_i = 0;
    top->frame_sync_i = 0;
    top->frame_load_i = 0;
    top->frame_load_value_i = 0;
    top->win_spill_i = 0;
    top->min_margin_clear_i = 0;
    top->map_tdata_i = 0;
    top->map_tvalid_i = 0;
    top->map_tlast_i = 0;
    top->cycle_skipped_i = 0;
    top->job_wait_i = 0;
    top->gnt_tready_i = 1;
    for (int i = 0; i < 4; i++) clock();
    top->rst_ni = 1;
    top->init_done_i = 1;
    cycle = 0;
  }

  void clock() {
    top->clk_i = 1;
    top->eval();
    top->clk_i = 0;
    top->eval();
  }

  // Toggle the pin in a cycle, so that its edge reaches the port three cycles later
  void toggle_at(int64_t when) { toggles.insert(when); }

  void offer_map(int64_t last_offer, uint16_t frame) {
    Map map;
    map.frame = frame;
    map.beats.push_back(header(frame, uint16_t(map_grants)));
    for (int i = 0; i < map_grants; i++) map.beats.push_back(grant(uint16_t(i)));
    map.first_offer = last_offer - int64_t(map.beats.size()) + 1;
    maps.push_back(map);
  }

  void tick() {
    if (on_cycle) on_cycle(*this);

    // Drive the pin
    if (toggles.count(cycle)) {
      sync_level = !sync_level;
      toggle_log.push_back(cycle);
    }
    top->frame_sync_i = sync_level;
    top->gnt_tready_i = ready;

    // Offer the next map beat
    const bool offering = !maps.empty() && cycle >= maps.front().first_offer;
    top->map_tvalid_i = offering;
    if (offering) {
      const Map& map = maps.front();
      top->map_tdata_i = map.beats[map.next];
      top->map_tlast_i = map.next + 1 == map.beats.size();
    }
    top->eval();

    // Step the reference with the edge that the pin toggle gives three cycles later
    const bool edge = toggles.count(cycle - kPinToEdge) != 0 && cycle >= kPinToEdge;
    ref.step(cycle, edge);
    if (ref.start && on_start) on_start(*this);

    // Compare the frame events
    const uint64_t evt = top->frame_evt_o;
    const bool start = bits(evt, kEvtStart, 1);
    const bool snapshot = bits(evt, kEvtSnapshot, 1);
    const bool boundary = bits(evt, kEvtBoundary, 1);
    const bool deadline = bits(evt, kEvtDeadline, 1);
    const uint16_t map_frame = uint16_t(bits(evt, kEvtMapFrame, 16));
    const bool relock = bits(top->port_evt_o, kPortEvtRelock, 1);
    const bool missing = bits(top->port_evt_o, kPortEvtMissing, 1);
    if (start != ref.start) error(std::string("frame start ") + (start ? "seen" : "missing") + ", reference " + (ref.start ? "starts" : "does not"));
    if (snapshot != ref.snapshot) error(std::string("snapshot ") + (snapshot ? "seen" : "missing") + " against the reference");
    if (boundary != ref.boundary) error(std::string("boundary ") + (boundary ? "seen" : "missing") + " against the reference");
    if (deadline != ref.deadline) error(std::string("deadline ") + (deadline ? "seen" : "missing") + " against the reference");
    if (relock != ref.relock) error(std::string("re-lock pulse ") + (relock ? "seen" : "missing") + " against the reference");
    if (missing != ref.missing) error(std::string("missing-edge pulse ") + (missing ? "seen" : "missing") + " against the reference");
    if (snapshot && ref.snapshot && map_frame != ref.map_frame) error("snapshot of map frame " + std::to_string(map_frame) + ", reference " + std::to_string(ref.map_frame));
    if (start) design_starts.push_back(cycle);
    if (snapshot) design_snapshots.push_back(cycle);
    if (deadline) design_deadlines.push_back(cycle);
    if (relock) {
      design_relocks++;
      design_relock_cycles.push_back(cycle);
    }
    if (missing) {
      design_missings++;
      design_missing_cycles.push_back(cycle);
    }
    if (deadline) note_event('D');
    if (start) note_event('F');
    if (snapshot) note_event('S');
    if (bits(top->port_evt_o, kPortEvtMiss, 1)) design_misses++;

    // Plan the map of each snapshot
    if (snapshot) {
      const int64_t last = map_offer ? map_offer(*this) : cycle + map_delay + map_grants;
      offer_map(last, map_frame);
    }
    if (deadline && !results.empty() && results.back().deadline < 0) results.back().deadline = cycle;
    if (snapshot) {
      MapResult result;
      result.frame = map_frame;
      results.push_back(result);
    }

    // Take the output beat
    if (top->gnt_tvalid_o && top->gnt_tready_i) {
      const uint64_t beat = top->gnt_tdata_o;
      const uint64_t type = beat >> 60;
      const uint16_t frame = uint16_t(bits(beat, 40, 16));
      if (type == kDescHeader) out_frame = frame;
      if (type == kDescTruncated) marker_frames.insert(frame);
      for (MapResult& result : results) {
        if (type == kDescTruncated && result.frame == frame) {
          result.marker = true;
          result.no_job = bits(beat, 16, 1);
        }
        if (type != kDescTruncated && result.frame == out_frame && top->gnt_tlast_o) {
          result.whole = true;
          result.last_taken = cycle;
        }
      }
    }
    if (offering && top->map_tready_o) {
      Map& map = maps.front();
      if (++map.next == map.beats.size()) maps.pop_front();
    }

    clock();
    cycle++;
  }

  // Hold the events to start, snapshot, deadline, start, and so on
  void note_event(char event) {
    const char expected = event_order.empty() ? 'F' : event_order.back() == 'F' ? 'S' : event_order.back() == 'S' ? 'D' : 'F';
    if (event != expected && order_error_cycle < 0) order_error_cycle = cycle;
    event_order += event;
  }

  void run(int64_t cycles) {
    const int64_t end = cycle + cycles;
    while (cycle < end) tick();
  }

  // Compare the counts and check the rules that hold for every frame
  void check_common() {
    if (design_relocks != ref.relocks) error("re-locks " + std::to_string(design_relocks) + ", expected " + std::to_string(ref.relocks));
    if (design_missings != ref.missings) error("missing edges " + std::to_string(design_missings) + ", expected " + std::to_string(ref.missings));
    for (size_t i = 1; i < design_snapshots.size(); i++) {
      const int64_t apart = design_snapshots[i] - design_snapshots[i - 1];
      if (apart < kSnapshotSpacing) error("snapshots at " + std::to_string(design_snapshots[i - 1]) + " and " + std::to_string(design_snapshots[i]) + ", " + std::to_string(apart) + " cycles apart");
    }
    if (order_error_cycle >= 0) error("frame events out of order from cycle " + std::to_string(order_error_cycle) + ", each frame must have one snapshot, then one deadline");
  }

  void expect_starts(const std::vector<int64_t>& expected, const std::string& what) {
    std::vector<int64_t> seen;
    for (int64_t s : design_starts) {
      if (s >= expected.front() - 1 && seen.size() < expected.size()) seen.push_back(s);
    }
    if (seen != expected) {
      std::string text = what + ": frame starts";
      for (int64_t s : seen) text += " " + std::to_string(s);
      text += ", expected";
      for (int64_t s : expected) text += " " + std::to_string(s);
      error(text);
    } else {
      std::printf("out-timing: %s: %s as expected\n", name.c_str(), what.c_str());
    }
  }

  void expect_every_map_whole() { expect_maps({}); }

  // Expect the maps whose deadlines fire in the given cycles missed and marked, and the others whole
  void expect_maps(const std::set<int64_t>& missed_at) {
    int whole = 0;
    int missed = 0;
    int no_job_markers = 0;
    for (const MapResult& result : results) {
      if (result.deadline < 0) continue;
      if (missed_at.count(result.deadline)) {
        if (result.whole && !result.marker) error("map of frame " + std::to_string(result.frame) + " sent whole, expected missed at its deadline in cycle " + std::to_string(result.deadline));
        if (!result.marker) error("map of frame " + std::to_string(result.frame) + " missed without a marker");
        const bool no_job = job_missing(result.deadline);
        if (result.marker && result.no_job != no_job) error("marker of frame " + std::to_string(result.frame) + " has no_job " + std::to_string(int(result.no_job)) + ", expected " + std::to_string(int(no_job)) + " for its deadline in cycle " + std::to_string(result.deadline));
        if (no_job) no_job_markers++;
        missed++;
        continue;
      }
      if (!result.whole || result.marker) error("map of frame " + std::to_string(result.frame) + " not sent whole");
      whole++;
    }
    if (missed != int(missed_at.size())) error(std::to_string(missed) + " maps owed at the deadlines expected missed, expected " + std::to_string(missed_at.size()));
    if (design_misses != int(missed_at.size())) error(std::to_string(design_misses) + " maps missed, expected " + std::to_string(missed_at.size()));
    std::printf("out-timing: %s: %d maps sent whole, %d missed, %d of them with no_job\n", name.c_str(), whole, design_misses, no_job_markers);
  }

  // Expect a pulse in exactly the given cycles
  void expect_pulses(const std::vector<int64_t>& seen, const std::vector<int64_t>& expected, const std::string& what) {
    if (seen == expected) {
      std::printf("out-timing: %s: %s as expected\n", name.c_str(), what.c_str());
      return;
    }
    std::string text = what + " in cycles";
    for (int64_t s : seen) text += " " + std::to_string(s);
    text += ", expected";
    for (int64_t s : expected) text += " " + std::to_string(s);
    error(text);
  }

  int finish() {
    check_common();
    top->final();
    std::printf("out-timing: %s: %s after %" PRId64 " cycles, %d errors\n", name.c_str(), errors ? "FAILED" : "passed", cycle, errors);
    return errors;
  }
};

// Lock on a first toggle and keep edges exactly on the period
void lock_steady(Bench& bench, int64_t first, int64_t period, int frames) {
  for (int i = 0; i <= frames; i++) bench.toggle_at(first + i * period);
}

// A late edge T + 2 cycles after an own-timed start, then the source keeps its period
int test_late_edge() {
  Bench bench("late edge T + 2 after an own start");
  const int64_t period = 20000;
  const int64_t tol = 8;
  bench.reset();
  bench.configure(period, tol, 0);
  const int64_t first = 100;
  lock_steady(bench, first, period, 3);
  const int64_t late = first + 3 * period + period + 10;
  for (int i = 0; i < 6; i++) bench.toggle_at(late + i * period);
  bench.run(late + 6 * period);

  // Start on own timing at c = P, then start again at the re-lock edge, which fires the open deadline
  const int64_t b1 = first + 4 * period + kPinToEdge;
  const int64_t edge1 = late + kPinToEdge;
  const int64_t edge2 = edge1 + period;
  const int64_t edge3 = edge2 + period;
  bench.expect_starts({b1, edge1, edge2, edge3, edge3 + period}, "own start, then a start at each edge");
  if (bench.ref.relocks != 1 || bench.ref.missings != 1) bench.error("reference counts re-locks " + std::to_string(bench.ref.relocks) + " and missing " + std::to_string(bench.ref.missings) + ", the input gives 1 and 1");
  bench.expect_pulses(bench.design_missing_cycles, {b1 + tol + 1}, "missing edge at c = T + 1");
  bench.expect_pulses(bench.design_relock_cycles, {edge1}, "re-lock at the late edge");
  bench.expect_maps({edge1});
  return bench.finish();
}

// One early edge at a given count, then the source keeps its period from it
int test_early_edge(int64_t at, bool first_of_edge_frame) {
  Bench bench("early edge at c = " + std::to_string(at));
  const int64_t period = 20000;
  const int64_t tol = 8;
  bench.reset();
  bench.configure(period, tol, 1000);
  const int64_t first = 100;
  lock_steady(bench, first, period, 2);
  const int64_t frame_edge = first + 2 * period + kPinToEdge;
  const int64_t early = frame_edge + at - kPinToEdge;
  for (int i = 0; i < 5; i++) bench.toggle_at(early + i * period);
  bench.run(early + 6 * period);

  // Hold the start for the snapshot when the edge comes before the snapshot offset
  const int64_t edge = early + kPinToEdge;
  const bool held = at < 1000;
  const int64_t start = held ? edge + 1 : edge;
  std::vector<int64_t> expected = {frame_edge, start};
  for (int i = 1; i < 4; i++) expected.push_back(edge + i * period);
  bench.expect_starts(expected, std::string(first_of_edge_frame ? "re-lock inside the first T cycles" : "re-lock") + (held ? ", start held for the snapshot" : ", start at the edge"));
  bench.expect_pulses(bench.design_relock_cycles, {edge}, "one re-lock at the edge");
  if (held) {
    bench.expect_maps({start});
  } else {
    bench.expect_every_map_whole();
  }
  return bench.finish();
}

// Three early edges 3,000 cycles apart, each a re-lock that starts its frame at the edge
int test_edges_in_deferral() {
  Bench bench("three edges before one deferred start");
  const int64_t period = 20000;
  bench.reset();
  bench.configure(period, 8, 500);
  const int64_t first = 100;
  lock_steady(bench, first, period, 2);
  const int64_t frame_edge = first + 2 * period + kPinToEdge;
  bench.toggle_at(frame_edge + 3000 - kPinToEdge);
  bench.toggle_at(frame_edge + 6000 - kPinToEdge);
  const int64_t last = frame_edge + 9000 - kPinToEdge;
  for (int i = 0; i < 4; i++) bench.toggle_at(last + i * period);
  bench.run(last + 5 * period);

  // Expect a start at each of the three edges, each after the snapshot that the spacing holds
  const int64_t edge = last + kPinToEdge;
  bench.expect_starts({frame_edge, frame_edge + 3000, frame_edge + 6000, edge, edge + period, edge + 2 * period}, "a start at each edge");
  bench.expect_pulses(bench.design_relock_cycles, {frame_edge + 3000, frame_edge + 6000, edge}, "three re-locks");
  bench.expect_every_map_whole();
  return bench.finish();
}

// An early edge at the nominal period puts the frames on the new edges at once
int test_lag_shrinks() {
  Bench bench("lag shrinking back to the edges");
  const int64_t period = kNominal;
  bench.reset();
  bench.configure(period, 8, 0);
  const int64_t first = 100;
  lock_steady(bench, first, period, 2);
  const int64_t frame_edge = first + 2 * period + kPinToEdge;
  const int64_t early = frame_edge + 1000 - kPinToEdge;
  for (int i = 0; i < 10; i++) bench.toggle_at(early + i * period);
  bench.run(early + 11 * period);

  // Expect no lag, and each deadline no later than the next frame start
  std::vector<int64_t> expected = {frame_edge};
  const int64_t edge = early + kPinToEdge;
  for (int64_t i = 0; i < 10; i++) expected.push_back(edge + i * period);
  bench.expect_starts(expected, "back on the edges at once");
  if (bench.design_relocks != 1) bench.error("re-locks " + std::to_string(bench.design_relocks) + ", expected 1");
  for (size_t i = 1; i < bench.design_deadlines.size() && i < bench.design_starts.size(); i++) {
    if (bench.design_deadlines[i - 1] > bench.design_starts[i]) bench.error("deadline at " + std::to_string(bench.design_deadlines[i - 1]) + " after the frame start at " + std::to_string(bench.design_starts[i]));
  }
  bench.expect_every_map_whole();
  return bench.finish();
}

// At T = 15 with every edge 15 early, a map on time has its last beat 8,500 cycles ahead of the toggle
// A SYNC write below the count ends a frame before its deadline, which fires with the next start
int test_period_write(bool map_in_buffer) {
  Bench bench(std::string("period write below the count, map ") + (map_in_buffer ? "in the buffer" : "late"));
  const int64_t period = 20000;
  bench.reset();
  bench.configure(period, 8, 0);
  const int64_t first = 100;
  lock_steady(bench, first, period, 2);
  const int64_t frame_edge = first + 2 * period + kPinToEdge;
  const int64_t write = frame_edge + 5000;
  bench.map_offer = [&](Bench& b) { return b.cycle >= frame_edge && b.cycle < write ? (map_in_buffer ? b.cycle + 200 : write + 20) : b.cycle + 132; };
  bench.on_cycle = [&](Bench& b) {
    if (b.cycle == write) b.write_period(4000);
  };
  bench.run(write + 3000);

  // Expect the open deadline with the next frame start and the snapshot one cycle later
  const int64_t start = write + 2;
  bench.expect_starts({frame_edge, start}, "own start after the write");
  const bool deadline_at_start = std::count(bench.design_deadlines.begin(), bench.design_deadlines.end(), start) == 1;
  if (!deadline_at_start) bench.error("no deadline in the cycle of the frame start after the write");
  const MapResult* open = nullptr;
  for (const MapResult& result : bench.results) {
    if (result.deadline == start) open = &result;
  }
  if (!open) {
    bench.error("no map owed at the frame start after the write");
  } else if (open->whole != map_in_buffer || open->marker == map_in_buffer) {
    bench.error("map of frame " + std::to_string(open->frame) + (open->whole ? " sent whole" : " missed") + ", expected " + (map_in_buffer ? "sent whole" : "missed"));
  } else {
    std::printf("out-timing: %s: map of frame %u %s at the deadline of the frame start\n", bench.name.c_str(), open->frame, map_in_buffer ? "sent whole" : "missed");
  }
  if (bench.design_misses != (map_in_buffer ? 0 : 1) + int(std::count_if(bench.results.begin(), bench.results.end(), [&](const MapResult& r) { return r.deadline > start; }))) {
    bench.error("misses " + std::to_string(bench.design_misses) + " against the maps after the write");
  }
  return bench.finish();
}

// A snapshot offset above the deadline count with a re-lock before it holds the start for the snapshot
int test_snapshot_after_spacing() {
  Bench bench("snapshot offset above the spacing");
  const int64_t period = 20000;
  const int64_t offset = 12000;
  bench.reset();
  bench.configure(period, 8, offset);
  const int64_t first = 100;
  lock_steady(bench, first, period, 2);
  const int64_t frame_edge = first + 2 * period + kPinToEdge;
  const int64_t early = frame_edge + 3000 - kPinToEdge;
  for (int i = 0; i < 4; i++) bench.toggle_at(early + i * period);
  bench.run(early + 4 * period);

  const int64_t edge = early + kPinToEdge;
  bench.expect_starts({frame_edge, edge + 1, edge + period, edge + 2 * period}, "start held for the snapshot at the edge");
  if (std::count(bench.design_snapshots.begin(), bench.design_snapshots.end(), edge) != 1) bench.error("no snapshot in the cycle of the re-lock edge");
  for (size_t i = 1; i < bench.results.size(); i++) {
    if (bench.results[i].frame != uint16_t(bench.results[i - 1].frame + 1)) bench.error("map frame " + std::to_string(bench.results[i].frame) + " closed after map frame " + std::to_string(bench.results[i - 1].frame));
  }

  // Expect every map missed, because its deadline comes in the cycle after its snapshot
  int owed = 0;
  for (const MapResult& result : bench.results) {
    if (result.deadline < 0) continue;
    owed++;
    if (result.deadline != 0 && !result.marker) bench.error("map of frame " + std::to_string(result.frame) + " not marked");
  }
  if (bench.design_misses != owed) bench.error("misses " + std::to_string(bench.design_misses) + ", expected " + std::to_string(owed));
  std::printf("out-timing: %s: a snapshot in every frame, %d maps missed\n", bench.name.c_str(), owed);
  return bench.finish();
}

int test_guard(bool hold_before_deadline) {
  Bench bench(std::string("deadline lead at T = 15") + (hold_before_deadline ? ", framer ready from the deadline" : ""));
  const int64_t period = 20000;
  const int64_t tol = 15;
  bench.reset();
  bench.configure(period, tol, 2000);
  bench.map_grants = 1;
  const int64_t first = 100;
  bench.toggle_at(first);

  // Bring each edge 15 cycles early, and offer the last beat of each map around the deadline
  const std::vector<int64_t> deltas = {-6, -3, -2, -1, 0, 1, 2, 3, 4, 5};
  std::vector<int64_t> planned;
  bench.on_start = [](Bench& b) { b.toggle_at(b.cycle + b.ref.period - tol - kPinToEdge); };
  bench.map_offer = [&](Bench& b) {
    const int64_t deadline = b.cycle - b.ref.count + b.ref.deadline_count();
    const size_t index = planned.size() % deltas.size();
    planned.push_back(deadline + deltas[index]);
    return planned.back();
  };
  if (hold_before_deadline) {
    bench.on_cycle = [&](Bench& b) {
      b.ready = true;
      for (int64_t last : planned) {
        if (b.cycle >= last - 1 && b.cycle <= last) b.ready = false;
      }
    };
  }
  bench.run(first + int64_t(deltas.size() + 2) * period);

  int checked = 0;
  int64_t least = -1;
  for (size_t i = 0; i + 1 < bench.results.size() && i < planned.size(); i++) {
    const MapResult& result = bench.results[i];
    const int64_t delta = deltas[i % deltas.size()];
    const bool on_time = delta <= -1;
    if (result.deadline < 0) continue;
    if (result.whole != on_time || result.marker == on_time) {
      bench.error("map of frame " + std::to_string(result.frame) + " with its last beat offered " + std::to_string(delta) + " cycles from the deadline count " + (result.whole ? "sent whole" : "missed") + ", expected " + (on_time ? "sent whole" : "missed"));
    }
    if (!result.whole) continue;

    // Measure from the last beat taken to the toggle that starts the map's frame
    int64_t toggle = -1;
    for (int64_t t : bench.toggle_log) {
      if (t > result.last_taken) {
        toggle = t;
        break;
      }
    }
    if (toggle < 0) continue;
    const int64_t lead = toggle - result.last_taken;
    if (lead < kRequiredLead) bench.error("map of frame " + std::to_string(result.frame) + " has its last beat " + std::to_string(lead) + " cycles ahead of the toggle, at least 8,500 required");
    if (least < 0 || lead < least) least = lead;
    checked++;
  }
  std::printf("out-timing: %s: %d maps on time, least lead %" PRId64 " cycles\n", bench.name.c_str(), checked, least);
  if (checked < 3) bench.error("fewer than three maps on time to measure");
  return bench.finish();
}

// A SYNC write that raises the period after a re-lock start times the next own start by the new period
int test_period_write_in_deferral(int64_t new_period) {
  Bench bench("period write to " + std::to_string(new_period) + " in a deferral");
  const int64_t period = 20000;
  bench.reset();
  bench.configure(uint32_t(period), 8, 500);
  const int64_t first = 100;
  lock_steady(bench, first, period, 2);
  const int64_t frame_edge = first + 2 * period + kPinToEdge;
  const int64_t write = frame_edge + 7000;
  bench.toggle_at(frame_edge + 3000 - kPinToEdge);
  bench.on_cycle = [&](Bench& b) {
    if (b.cycle == write) b.write_period(uint32_t(new_period));
  };
  bench.run(write + 3 * new_period);

  // Expect the start at the edge and own starts at the new period after it
  const int64_t edge = frame_edge + 3000;
  bench.expect_starts({frame_edge, edge, edge + new_period, edge + 2 * new_period}, "start at the edge, own starts at the new period");
  return bench.finish();
}

// At a period of 8,000 the deadline count is 0, and an early edge after the deadline starts its frame at once
int test_short_period_relock() {
  Bench bench("early edge at a period of 8,000");
  const int64_t period = 8000;
  bench.reset();
  bench.configure(uint32_t(period), 8, 0);
  const int64_t first = 100;
  lock_steady(bench, first, period, 2);
  const int64_t frame_edge = first + 2 * period + kPinToEdge;
  const int64_t early = frame_edge + 3000 - kPinToEdge;
  for (int i = 0; i < 3; i++) bench.toggle_at(early + i * period);
  bench.run(early + 4 * period);

  const int64_t edge = early + kPinToEdge;
  bench.expect_starts({frame_edge, edge, edge + period, edge + 2 * period}, "re-lock start at the edge");
  if (bench.design_relocks != 1) bench.error("re-locks " + std::to_string(bench.design_relocks) + ", expected 1");
  return bench.finish();
}

// The largest nominal period with a source one cycle slower, so that each edge comes one cycle
// after the own-timed start and realigns it. The period measured from edge to edge is one more
// than PERIOD can hold, so P stays at the top and every frame starts on the port's own timing.
int test_period_at_field_top() {
  Bench bench("nominal period 131,071 with a source one cycle slower");
  const int64_t nominal = (1 << 17) - 1;
  const int64_t source = nominal + 1;
  bench.reset();
  bench.configure(uint32_t(nominal), 8, 0);
  const int64_t first = 100;
  lock_steady(bench, first, source, 4);
  uint32_t shown = uint32_t(nominal);
  bench.on_cycle = [&](Bench& b) {
    const uint32_t period = b.top->sync_period_o;
    if (period == shown) return;
    std::printf("out-timing: %s: PERIOD %u from cycle %" PRId64 ", reference P %" PRId64 "\n", b.name.c_str(), period,
                b.cycle, b.ref.period);
    shown = period;
  };
  bench.run(first + 4 * source + 1000);

  std::vector<int64_t> expected;
  const int64_t edge0 = first + kPinToEdge;
  expected.push_back(edge0);
  expected.push_back(edge0 + nominal);
  for (int i = 1; i <= 3; i++) expected.push_back(edge0 + i * source + nominal);
  bench.expect_starts(expected, "own starts, each realigned by its edge");
  if (bench.top->sync_period_o != uint32_t(nominal)) bench.error("PERIOD " + std::to_string(bench.top->sync_period_o) + ", expected " + std::to_string(nominal));
  std::printf("out-timing: %s: %zu frame starts, PERIOD %u\n", bench.name.c_str(), bench.design_starts.size(),
              unsigned(bench.top->sync_period_o));
  return bench.finish();
}

// Measure, for every map sent whole after a cycle, its deadline to the edge and its last beat to
// the toggle that starts its frame
void check_leads(Bench& bench, int64_t after, int least_maps) {
  int checked = 0;
  int64_t least_deadline = -1;
  int64_t least_beat = -1;
  for (const MapResult& result : bench.results) {
    if (result.deadline <= after || !result.whole) continue;
    int64_t toggle = -1;
    for (int64_t t : bench.toggle_log) {
      if (t > result.deadline) {
        toggle = t;
        break;
      }
    }
    if (toggle < 0) continue;
    const int64_t to_edge = toggle + kPinToEdge - result.deadline;
    const int64_t lead = toggle - result.last_taken;
    if (to_edge < kDeadlineCount) bench.error("deadline of map frame " + std::to_string(result.frame) + " " + std::to_string(to_edge) + " cycles ahead of its edge, at least 8,520 required");
    if (lead <= kRequiredLead) bench.error("map of frame " + std::to_string(result.frame) + " has its last beat " + std::to_string(lead) + " cycles ahead of the toggle, at least 8,501 required");
    if (least_deadline < 0 || to_edge < least_deadline) least_deadline = to_edge;
    if (least_beat < 0 || lead < least_beat) least_beat = lead;
    checked++;
  }
  std::printf("out-timing: %s: %d maps after the jump, least deadline lead %" PRId64 " cycles to the edge, least last-beat lead %" PRId64 " cycles to the toggle\n",
              bench.name.c_str(), checked, least_deadline, least_beat);
  if (checked < least_maps) bench.error("fewer than " + std::to_string(least_maps) + " maps after the jump to measure");
}

// An early re-lock edge before or after the snapshot, then the source keeps its period from it
int test_relock_jump(int64_t at) {
  const int64_t period = 20000;
  const int64_t offset = 9980;
  const bool before = at < offset;
  Bench bench("early edge " + std::to_string(at) + " after an on-time edge, " + (before ? "before" : "after") + " the snapshot");
  bench.reset();
  bench.configure(uint32_t(period), 8, uint32_t(offset));
  const int64_t first = 100;
  lock_steady(bench, first, period, 2);
  const int64_t frame_edge = first + 2 * period + kPinToEdge;
  const int64_t early = frame_edge + at - kPinToEdge;
  for (int i = 0; i < 6; i++) bench.toggle_at(early + i * period);
  bench.run(early + 6 * period);

  // Expect the start at the edge, or after the snapshot that the edge fires
  const int64_t edge = early + kPinToEdge;
  const int64_t start = before ? edge + 1 : edge;
  std::vector<int64_t> expected = {frame_edge, start};
  for (int i = 1; i < 6; i++) expected.push_back(edge + i * period);
  bench.expect_starts(expected, before ? "start held for the snapshot at the edge" : "start at the edge");
  bench.expect_pulses(bench.design_relock_cycles, {edge}, "one re-lock at the edge");
  const bool snapshot_at_edge = std::count(bench.design_snapshots.begin(), bench.design_snapshots.end(), edge) == 1;
  if (before && !snapshot_at_edge) bench.error("no snapshot in the cycle of the edge");
  if (std::count(bench.design_deadlines.begin(), bench.design_deadlines.end(), start) != 1) bench.error("no deadline with the frame start at " + std::to_string(start));

  // Expect the held map missed, and full leads on the edges after the jump
  if (before) {
    bench.expect_maps({start});
  } else {
    bench.expect_every_map_whole();
  }
  check_leads(bench, start, 4);
  return bench.finish();
}

// A late edge T + k after an own start with snapshot offset 0: the next snapshot waits for the spacing
int test_late_edge_spacing(int64_t late_by) {
  Bench bench("late edge T + " + std::to_string(late_by) + " after an own start, snapshot held by the spacing");
  const int64_t period = 20000;
  const int64_t tol = 8;
  bench.reset();
  bench.configure(uint32_t(period), uint32_t(tol), 0);
  const int64_t first = 100;
  lock_steady(bench, first, period, 3);
  const int64_t own = first + 4 * period + kPinToEdge;
  const int64_t late = own + tol + late_by - kPinToEdge;
  for (int i = 0; i < 4; i++) bench.toggle_at(late + i * period);
  bench.run(late + 4 * period);

  const int64_t edge = late + kPinToEdge;
  bench.expect_starts({own, edge, edge + period, edge + 2 * period}, "own start, then a start at each edge");
  bench.expect_pulses(bench.design_missing_cycles, {own + tol + 1}, "missing edge at c = T + 1");
  bench.expect_pulses(bench.design_relock_cycles, {edge}, "re-lock at the late edge");
  std::vector<int64_t> snapshots;
  for (int64_t s : bench.design_snapshots) {
    if (s >= own && snapshots.size() < 3) snapshots.push_back(s);
  }
  bench.expect_pulses(snapshots, {own, own + kSnapshotSpacing, edge + period}, "snapshots at the own start, 4,096 later and at the next edge");
  bench.expect_maps({edge});
  return bench.finish();
}

// An edge exactly T + 1 after an own start is missing and re-locks in the same cycle
int test_edge_at_missing(int64_t tol) {
  Bench bench("edge T + 1 after an own start at T = " + std::to_string(tol));
  const int64_t period = 20000;
  bench.reset();
  bench.configure(uint32_t(period), uint32_t(tol), 0);
  const int64_t first = 100;
  lock_steady(bench, first, period, 2);
  const int64_t own = first + 3 * period + kPinToEdge;
  const int64_t late = own + tol + 1 - kPinToEdge;
  for (int i = 0; i < 3; i++) bench.toggle_at(late + i * period);
  bench.run(late + 3 * period);

  const int64_t edge = late + kPinToEdge;
  bench.expect_starts({own, edge, edge + period}, "own start, then a start at the edge");
  bench.expect_pulses(bench.design_missing_cycles, {edge}, "missing edge in the cycle of the edge");
  bench.expect_pulses(bench.design_relock_cycles, {edge}, "re-lock in the cycle of the edge");
  bench.expect_maps({edge});
  return bench.finish();
}

// Bursts of re-lock edges 1 to 50 cycles apart, each followed by edges on the period
int test_rapid_relocks() {
  Bench bench("re-lock edges 1 to 50 cycles apart");
  const int64_t period = 20000;
  bench.reset();
  bench.configure(uint32_t(period), 8, 1000);
  const int64_t first = 100;
  lock_steady(bench, first, period, 2);
  const int64_t frame_edge = first + 2 * period + kPinToEdge;

  // Start one burst after the snapshot and one before it, each 10 edges long
  const std::vector<std::vector<int64_t>> bursts = {{1, 2, 3, 7, 13, 50, 29, 1, 40}, {2, 1, 1, 5, 50, 17, 3, 40, 9}};
  std::vector<int64_t> lasts;
  int64_t edge = frame_edge + 5000;
  for (const std::vector<int64_t>& gaps : bursts) {
    bench.toggle_at(edge - kPinToEdge);
    for (int64_t gap : gaps) {
      edge += gap;
      bench.toggle_at(edge - kPinToEdge);
    }
    lasts.push_back(edge);
    for (int i = 1; i <= 3; i++) bench.toggle_at(edge + i * period - kPinToEdge);
    edge += 3 * period + 300;
  }
  bench.run(lasts.back() + 4 * period);

  for (int64_t last : lasts) bench.expect_starts({last + period, last + 2 * period, last + 3 * period}, "on the edges after the burst ending at " + std::to_string(last));
  if (bench.design_relocks != 20) bench.error("re-locks " + std::to_string(bench.design_relocks) + ", expected 20");
  std::printf("out-timing: %s: %d re-locks, %zu frame starts, %zu snapshots, %d maps missed\n", bench.name.c_str(), bench.design_relocks,
              bench.design_starts.size(), bench.design_snapshots.size(), bench.design_misses);
  return bench.finish();
}

// A nominal period below the snapshot spacing, with edges on it: the spacing holds every start
int test_short_nominal(int64_t period, int frames) {
  Bench bench("nominal period " + std::to_string(period) + " for " + std::to_string(frames) + " frames");
  bench.reset();
  bench.configure(uint32_t(period), 8, 0);
  const int64_t first = 100;
  const int64_t length = int64_t(frames + 1) * kSnapshotSpacing + period;
  lock_steady(bench, first, period, int(length / period) + 1);
  bench.run(first + length);

  // Expect every map missed, since the deadline count is 0
  int owed = 0;
  for (const MapResult& result : bench.results) {
    if (result.deadline < 0) continue;
    owed++;
    if (!result.marker) bench.error("map of frame " + std::to_string(result.frame) + " not marked");
  }
  if (bench.design_misses != owed) bench.error("misses " + std::to_string(bench.design_misses) + ", expected " + std::to_string(owed));
  if (int(bench.design_starts.size()) < frames) bench.error(std::to_string(bench.design_starts.size()) + " frame starts, expected at least " + std::to_string(frames));
  int64_t least = -1;
  for (size_t i = 1; i < bench.design_snapshots.size(); i++) {
    const int64_t apart = bench.design_snapshots[i] - bench.design_snapshots[i - 1];
    if (least < 0 || apart < least) least = apart;
  }
  std::printf("out-timing: %s: %zu frame starts, %d re-locks, %d maps missed, snapshots at least %" PRId64 " cycles apart\n", bench.name.c_str(),
              bench.design_starts.size(), bench.design_relocks, bench.design_misses, least);
  return bench.finish();
}

// A snapshot offset at or above P fires the snapshot at the frame end, and the start follows
int test_snapshot_at_period(int64_t offset, bool edges) {
  Bench bench("snapshot offset " + std::to_string(offset) + " at P = 20000, " + (edges ? "edges on the period" : "no edge after the first"));
  const int64_t period = 20000;
  const int64_t tol = 8;
  bench.reset();
  bench.configure(uint32_t(period), uint32_t(tol), uint32_t(offset));
  const int64_t first = 100;
  if (edges) {
    lock_steady(bench, first, period, 5);
  } else {
    bench.toggle_at(first);
  }
  bench.run(first + 5 * period + 100);

  const int64_t lock = first + kPinToEdge;
  std::vector<int64_t> ends;
  for (int64_t end = lock + period; end + tol + 1 < bench.cycle; end += period) ends.push_back(end);
  std::vector<int64_t> starts = {lock};
  for (int64_t end : ends) starts.push_back(end + 1);
  bench.expect_starts(starts, "start one cycle after each frame end");
  std::vector<int64_t> snapshots;
  for (int64_t s : bench.design_snapshots) {
    if (snapshots.size() < ends.size()) snapshots.push_back(s);
  }
  bench.expect_pulses(snapshots, ends, "snapshots at the frame ends");
  if (!edges) {
    std::vector<int64_t> missing;
    for (int64_t end : ends) missing.push_back(end + tol + 1);
    bench.expect_pulses(bench.design_missing_cycles, missing, "missing edge at c = T + 1 after each end");
  }
  std::set<int64_t> missed;
  for (int64_t s : starts) {
    if (s != lock) missed.insert(s);
  }
  bench.expect_maps(missed);
  return bench.finish();
}

// An edge in the cycle of a held start: a late edge realigns it, and an early one re-locks again.
// With the late edges the measured period rises above the snapshot offset, so only the first
// start is held.
int test_edge_at_held_start(bool late) {
  Bench bench(std::string("edge in the cycle of a held start, ") + (late ? "late edge realigns" : "second re-lock"));
  const int64_t period = 20000;
  bench.reset();
  bench.configure(uint32_t(period), 8, late ? uint32_t(period) : 1000);
  const int64_t first = 100;
  if (late) {
    lock_steady(bench, first, period + 1, 4);
  } else {
    lock_steady(bench, first, period, 2);
    const int64_t frame_edge = first + 2 * period + kPinToEdge;
    bench.toggle_at(frame_edge + 300 - kPinToEdge);
    for (int i = 0; i < 3; i++) bench.toggle_at(frame_edge + 301 + i * period - kPinToEdge);
  }
  bench.run(first + 5 * period);

  // Expect the held start in the cycle of the edge, with the count restarted there
  if (late) {
    const int64_t lock = first + kPinToEdge;
    const int64_t edge = lock + period + 1;
    bench.expect_starts({lock, edge, edge + period + 1, edge + 2 * (period + 1)}, "held start at the late edge, then on the edges");
    bench.expect_pulses(bench.design_missing_cycles, {}, "no missing edge");
    bench.expect_pulses(bench.design_relock_cycles, {}, "no re-lock");
    if (bench.top->sync_period_o != uint32_t(period + 1)) bench.error("PERIOD " + std::to_string(bench.top->sync_period_o) + ", expected " + std::to_string(period + 1));
  } else {
    const int64_t edge = first + 2 * period + kPinToEdge + 300;
    bench.expect_starts({edge - 300, edge + 1, edge + 1 + period, edge + 1 + 2 * period}, "held start at the second edge, then on the edges");
    bench.expect_pulses(bench.design_relock_cycles, {edge, edge + 1}, "re-locks at both edges");
    bench.expect_maps({edge + 1});
  }
  return bench.finish();
}

// An early edge at c = 10 of frame k, before the snapshot offset, at N = 2 or 4. The edge fires the
// snapshot at once and the held start fires its deadline one cycle later, so the map is missed. The
// snapshot is a boundary when k is a multiple of N.
int test_held_start_cycle(int frames, int k) {
  Bench bench("held start in frame " + std::to_string(k) + " of a lock at N = " + std::to_string(frames));
  const int64_t period = 20000;
  bench.reset();
  bench.configure(uint32_t(period), 8, 1000);
  bench.cycle_length(frames);
  const int64_t first = 100;
  lock_steady(bench, first, period, k);
  const int64_t frame_edge = first + k * period + kPinToEdge;
  const int64_t early = frame_edge + 10 - kPinToEdge;
  for (int i = 0; i < 2 * frames + 1; i++) bench.toggle_at(early + i * period);
  bench.run(early + (2 * frames + 1) * period);

  const int64_t edge = early + kPinToEdge;
  const bool at_boundary = std::count(bench.ref.boundaries.begin(), bench.ref.boundaries.end(), edge) != 0;
  std::printf("out-timing: %s: snapshot at the edge %s\n", bench.name.c_str(), at_boundary ? "starts a DBA cycle" : "is inside a DBA cycle");
  if (at_boundary != (k % frames == 0)) bench.error("reference boundary at the edge " + std::to_string(int(at_boundary)) + ", the lock gives " + std::to_string(int(k % frames == 0)));
  bench.expect_starts({frame_edge, edge + 1, edge + period, edge + 2 * period}, "start held for the snapshot at the edge");
  bench.expect_maps({edge + 1});
  return bench.finish();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  int failed = 0;
  int run = 0;
  auto count = [&](int errors) {
    run++;
    if (errors) failed++;
  };

  count(test_late_edge());
  for (int64_t at : {3, 10, 5000, 11479, 11480, 11481, 15000}) count(test_early_edge(at, at <= 8));
  count(test_edges_in_deferral());
  count(test_lag_shrinks());
  count(test_guard(false));
  count(test_guard(true));
  count(test_period_write(true));
  count(test_period_write(false));
  count(test_snapshot_after_spacing());
  count(test_period_write_in_deferral(30000));
  count(test_short_period_relock());
  count(test_period_at_field_top());
  for (int64_t at : {7448, 10500}) count(test_relock_jump(at));
  for (int64_t late_by : {2, 3, 4, 5}) count(test_late_edge_spacing(late_by));
  for (int64_t tol : {2, 5}) count(test_edge_at_missing(tol));
  count(test_rapid_relocks());
  count(test_short_nominal(200, 30));
  count(test_short_nominal(2000, 30));
  for (int64_t offset : {20000, 40000}) count(test_snapshot_at_period(offset, true));
  count(test_snapshot_at_period(20000, false));
  for (bool late : {true, false}) count(test_edge_at_held_start(late));
  for (int frames : {2, 4}) {
    for (int k : {frames, frames + 1}) count(test_held_start_cycle(frames, k));
  }
  std::printf("out-timing: %s, %d of %d cases failed\n", failed ? "FAILED" : "PASS", failed, run);
  return failed ? 1 : 0;
}
