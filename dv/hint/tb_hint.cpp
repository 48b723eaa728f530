// Hint intake unit bench

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vgd_hint.h"
#include "verilated.h"
#include "../cover/tb_coverage.h"

#ifndef TB_NUM_PORTS
#error "TB_NUM_PORTS gives the NUM_PORTS of the build"
#endif

namespace {

constexpr int kPorts = TB_NUM_PORTS;
constexpr int kEntries = 64;
constexpr int kLatency = 2;

// Packed layouts of gd_pkg
constexpr int kLlW = 31;        // cal_ll_t: valid, alloc_id[14], max_size[16]
constexpr int kEvtW = 52;       // frame_evt_t
constexpr int kEvtFrameLsb = 32;
constexpr int kEvtEpochLsb = 16;
constexpr int kEvtSnapshotLsb = 50;
constexpr int kWriteW = 52;     // hint_write_t: entry[6], target_epoch[16], alloc_id[14], size[16]

// Event bits of hint_evt_o, in IRQ_GLB order
enum Event { kLate = 0, kFar = 1, kUnknown = 2, kSize = 3, kType = 4, kStore = -1 };
const char* const kEventName[] = {"late", "far", "unknown", "size", "type"};

int g_errors = 0;

void error(const char* fmt, ...) {
  va_list args;
  va_start(args, fmt);
  std::printf("ERROR: ");
  std::vprintf(fmt, args);
  std::printf("\n");
  va_end(args);
  ++g_errors;
}

// Wide signal access
template <typename W>
void put_bits(W& wide, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      wide[bit / 32] |= mask;
    } else {
      wide[bit / 32] &= ~mask;
    }
  }
}

template <typename W>
uint64_t get_bits(const W& wide, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    value |= static_cast<uint64_t>((wide[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

struct Rng {
  uint64_t state;
  explicit Rng(uint64_t seed) : state(seed * 0x9E3779B97F4A7C15ull + 1) {}
  uint64_t next() {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  }
  uint32_t below(uint32_t n) { return static_cast<uint32_t>(next() % n); }
  bool chance(double p) { return (next() % 1000000) < p * 1000000; }
};

struct Entry {
  bool valid = false;
  uint16_t alloc_id = 0;
  uint16_t max_size = 0;
};

struct PortState {
  bool on = false;
  uint16_t map_frame = 0;
  uint16_t epoch = 0;
  bool snapshot = false;
  Entry entry[kEntries];
};

struct Hint {
  uint8_t type = 3;
  uint8_t port = 0;
  uint16_t alloc_id = 0;
  uint16_t target = 0;
  uint16_t size = 0;
  uint64_t encode() const {
    return (static_cast<uint64_t>(type & 0xF) << 60) | (static_cast<uint64_t>(port & 3) << 58) |
           (static_cast<uint64_t>(alloc_id & 0x3FFF) << 42) |
           (static_cast<uint64_t>(target) << 16) | size;
  }
};

struct Outcome {
  int event = kStore;
  int port = 0;
  int entry = 0;
  uint16_t target = 0;
  uint16_t alloc_id = 0;
  uint16_t size = 0;
  uint64_t accept_cycle = 0;
};

// Judge a hint against the port state of its acceptance cycle
Outcome judge(const Hint& hint, const PortState* ports) {
  Outcome out;
  out.port = hint.port;
  out.target = hint.target;
  out.alloc_id = hint.alloc_id & 0x3FFF;
  out.size = hint.size;
  if (hint.type != 3 || hint.port >= kPorts) {
    out.event = kType;
    return out;
  }
  const PortState& port = ports[hint.port];
  int found = -1;
  for (int e = 0; e < kEntries && found < 0; ++e) {
    if (port.entry[e].valid && port.entry[e].alloc_id == out.alloc_id) found = e;
  }
  if (!port.on || found < 0) {
    out.event = kUnknown;
    return out;
  }
  const uint16_t ahead = static_cast<uint16_t>(hint.target - port.map_frame);
  if (ahead == 0 || ahead >= 0x8000) {
    out.event = kLate;
  } else if (ahead >= 16) {
    out.event = kFar;
  } else if (hint.size > port.entry[found].max_size) {
    out.event = kSize;
  } else {
    out.entry = found;
    out.target = static_cast<uint16_t>(port.epoch + ahead);
  }
  return out;
}

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    dut_ = std::make_unique<Vgd_hint>(context_.get());

    // Start the epochs away from the frame numbers, so that a store by number is seen
    for (int p = 0; p < kPorts; ++p) ports[p].epoch = static_cast<uint16_t>(0x4000 + 0x1111 * p);
  }
  ~Bench() {
    dut_->final();
    gd_cover::write(context_.get());
  }

  Rng rng;
  PortState ports[kPorts];
  uint8_t busy = 0;
  bool init_done = false;
  double valid_prob = 1.0;
  std::function<void(uint64_t)> on_cycle;

  uint64_t cycle() const { return cycle_; }
  uint64_t accepted() const { return accepted_; }
  uint64_t stored() const { return stored_; }
  uint64_t dropped(int event) const { return dropped_[event]; }
  bool ready() const { return ready_; }
  size_t queued() const { return queue_.size() + (valid_ ? 1 : 0); }
  const std::vector<uint64_t>& accept_cycles() const { return accept_cycles_; }

  void push(const Hint& hint) { queue_.push_back(hint); }

  // Hold reset for a few cycles, then release it
  void reset(int cycles) {
    in_reset_ = true;
    queue_.clear();
    valid_ = false;
    expected_.clear();
    for (int i = 0; i < cycles; ++i) step();
    in_reset_ = false;
  }

  void step() {
    Vgd_hint& dut = *dut_;
    if (on_cycle) on_cycle(cycle_);

    // Offer the next hint, holding it until it is taken
    if (!valid_ && !queue_.empty() && !in_reset_ && rng.chance(valid_prob)) {
      offer_ = queue_.front();
      queue_.pop_front();
      valid_ = true;
    }
    dut.clk_i = 0;
    dut.rst_ni = in_reset_ ? 0 : 1;
    dut.init_done_i = init_done;
    dut.copy_busy_i = busy;
    dut.hint_tvalid_i = valid_;
    dut.hint_tdata_i = valid_ ? offer_.encode() : 0;
    uint8_t on = 0;
    for (int p = 0; p < kPorts; ++p) {
      if (ports[p].on) on |= 1u << p;
      put_bits(dut.frame_evt_i, p * kEvtW, kEvtW, 0);
      put_bits(dut.frame_evt_i, p * kEvtW + kEvtFrameLsb, 16, ports[p].map_frame);
      put_bits(dut.frame_evt_i, p * kEvtW + kEvtEpochLsb, 16, ports[p].epoch);
      put_bits(dut.frame_evt_i, p * kEvtW + kEvtSnapshotLsb, 1, ports[p].snapshot);
      for (int e = 0; e < kEntries; ++e) {
        const Entry& entry = ports[p].entry[e];
        const uint64_t packed = (static_cast<uint64_t>(entry.valid) << 30) |
                                (static_cast<uint64_t>(entry.alloc_id & 0x3FFF) << 16) |
                                entry.max_size;
        put_bits(dut.ll_view_i, (p * kEntries + e) * kLlW, kLlW, packed);
      }
    }
    dut.port_on_i = on;
    context_->timeInc(1);
    dut.eval();

    // Check the handshake and the outputs of this cycle. An asynchronous reset that is
    // asserted from the start reaches the flops only at the first clock edge in simulation.
    ready_ = dut.hint_tready_o;
    const bool settled = !in_reset_ || reset_edges_ > 0;
    if (settled && ready_ && (in_reset_ || !init_done || busy != 0)) {
      error("cycle %llu: hint_tready_o high with reset %d init_done %d busy 0x%x",
            static_cast<unsigned long long>(cycle_), in_reset_, init_done, busy);
    }
    if (settled) check_outputs();
    ready_ = ready_ && !in_reset_;
    if (valid_ && ready_) {
      Outcome out = judge(offer_, ports);
      out.accept_cycle = cycle_;
      expected_.push_back(out);
      accept_cycles_.push_back(cycle_);
      ++accepted_;
      valid_ = false;
    }

    dut.clk_i = 1;
    context_->timeInc(1);
    dut.eval();
    ++cycle_;
    reset_edges_ = in_reset_ ? reset_edges_ + 1 : 0;
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; ++i) step();
  }

  // Run until every offered hint has come out
  void drain(int limit) {
    for (int i = 0; i < limit && (queued() > 0 || !expected_.empty()); ++i) step();
    if (queued() > 0 || !expected_.empty()) {
      error("%zu hints still queued and %zu outcomes owed after %d cycles", queued(),
            expected_.size(), limit);
    }
  }

 private:
  void check_outputs() {
    Vgd_hint& dut = *dut_;
    const uint8_t events = dut.hint_evt_o;
    const uint8_t writes = dut.hint_write_valid_o;
    Outcome want;
    bool owed = !expected_.empty() && expected_.front().accept_cycle + kLatency == cycle_;
    if (owed) {
      want = expected_.front();
      expected_.pop_front();
    }
    if (!expected_.empty() && expected_.front().accept_cycle + kLatency <= cycle_) {
      error("cycle %llu: outcome of the hint accepted in cycle %llu is overdue",
            static_cast<unsigned long long>(cycle_),
            static_cast<unsigned long long>(expected_.front().accept_cycle));
      expected_.pop_front();
    }
    const uint8_t want_events = (owed && want.event != kStore) ? (1u << want.event) : 0;
    const uint8_t want_writes = (owed && want.event == kStore) ? (1u << want.port) : 0;
    if (events != want_events || writes != want_writes) {
      error("cycle %llu: events 0x%02x writes 0x%x, expected events 0x%02x writes 0x%x",
            static_cast<unsigned long long>(cycle_), events, writes, want_events, want_writes);
      return;
    }
    if (want_writes) {
      const uint64_t got = get_bits(dut.hint_write_o, want.port * kWriteW, kWriteW);
      const uint64_t exp = (static_cast<uint64_t>(want.entry) << 46) |
                           (static_cast<uint64_t>(want.target) << 30) |
                           (static_cast<uint64_t>(want.alloc_id) << 16) | want.size;
      if (got != exp) {
        error("cycle %llu: write 0x%013llx, expected entry %d target epoch %u alloc-ID %u size %u",
              static_cast<unsigned long long>(cycle_), static_cast<unsigned long long>(got),
              want.entry, want.target, want.alloc_id, want.size);
      }
      ++stored_;
    }
    for (int e = 0; e < 5; ++e) dropped_[e] += (events >> e) & 1;
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vgd_hint> dut_;
  uint64_t cycle_ = 0;
  bool in_reset_ = false;
  int reset_edges_ = 0;
  bool ready_ = false;
  bool valid_ = false;
  Hint offer_;
  std::deque<Hint> queue_;
  std::deque<Outcome> expected_;
  std::vector<uint64_t> accept_cycles_;
  uint64_t accepted_ = 0;
  uint64_t stored_ = 0;
  uint64_t dropped_[5] = {};
};

// One used low-latency entry per call
void provision(Bench& bench, int port, int entry, uint16_t alloc_id, uint16_t max_size) {
  bench.ports[port].entry[entry] = Entry{true, alloc_id, max_size};
}

void start(Bench& bench) {
  bench.reset(3);
  bench.init_done = true;
  bench.run(2);
}

void expect_count(const char* what, uint64_t seen, uint64_t expected) {
  if (seen != expected) {
    error("%s: %llu, expected %llu", what, static_cast<unsigned long long>(seen),
          static_cast<unsigned long long>(expected));
  }
}

// Every reason alone, the bounds of each, and the order of the reasons
void test_reasons(Bench& bench) {
  start(bench);
  PortState& port = bench.ports[0];
  port.on = true;
  port.map_frame = 100;
  provision(bench, 0, 7, 0x1234, 500);
  provision(bench, 0, 9, 0x0042, 0);
  if (kPorts > 1) {
    bench.ports[1].on = false;
    bench.ports[1].map_frame = 100;
    provision(bench, 1, 3, 0x1234, 500);
  }

  struct Case {
    const char* name;
    Hint hint;
    int event;
  };
  const Case cases[] = {
      {"stored at d=1", {3, 0, 0x1234, 101, 10}, kStore},
      {"stored at d=15", {3, 0, 0x1234, 115, 500}, kStore},
      {"stored with size 0 at max_size 0", {3, 0, 0x0042, 105, 0}, kStore},
      {"type 0x4", {4, 0, 0x1234, 101, 10}, kType},
      {"type 0x0", {0, 0, 0x1234, 101, 10}, kType},
      {"type 0xB with every other reason", {0xB, 0, 0x1111, 100, 0xFFFF}, kType},
      {"unknown alloc-ID", {3, 0, 0x1235, 101, 10}, kUnknown},
      {"unknown before late, far and size", {3, 0, 0x1111, 100, 0xFFFF}, kUnknown},
      {"late at d=0", {3, 0, 0x1234, 100, 10}, kLate},
      {"late at d=0xFFFF", {3, 0, 0x1234, 99, 10}, kLate},
      {"late at d=0x8000", {3, 0, 0x1234, 100 + 0x8000, 10}, kLate},
      {"late before size", {3, 0, 0x1234, 100, 501}, kLate},
      {"far at d=16", {3, 0, 0x1234, 116, 10}, kFar},
      {"far at d=0x7FFF", {3, 0, 0x1234, 100 + 0x7FFF, 10}, kFar},
      {"far before size", {3, 0, 0x1234, 116, 501}, kFar},
      {"size above max_size", {3, 0, 0x1234, 101, 501}, kSize},
      {"size 1 above max_size 0", {3, 0, 0x0042, 101, 1}, kSize},
  };
  for (const Case& c : cases) {
    const Outcome out = judge(c.hint, bench.ports);
    if (out.event != c.event) error("bench reading of case '%s' disagrees with the table", c.name);
    bench.push(c.hint);
  }
  if (kPorts > 1) {
    bench.push(Hint{3, 1, 0x1234, 101, 10});  // port off
  }
  for (int p = kPorts; p < 4; ++p) {
    bench.push(Hint{3, static_cast<uint8_t>(p), 0x1234, 101, 10});  // port out of range
  }
  bench.drain(200);
  std::printf("  reasons: %llu stored, late %llu far %llu unknown %llu size %llu type %llu\n",
              static_cast<unsigned long long>(bench.stored()),
              static_cast<unsigned long long>(bench.dropped(kLate)),
              static_cast<unsigned long long>(bench.dropped(kFar)),
              static_cast<unsigned long long>(bench.dropped(kUnknown)),
              static_cast<unsigned long long>(bench.dropped(kSize)),
              static_cast<unsigned long long>(bench.dropped(kType)));
  expect_count("stored", bench.stored(), 3);
  expect_count("late", bench.dropped(kLate), 4);
  expect_count("far", bench.dropped(kFar), 3);
  expect_count("unknown", bench.dropped(kUnknown), 2 + (kPorts > 1 ? 1 : 0));
  expect_count("size", bench.dropped(kSize), 2);
  expect_count("type", bench.dropped(kType), 3 + (4 - kPorts));
}

// The lowest used entry with the alloc-ID wins, with its own max_size
void test_lowest_entry(Bench& bench) {
  start(bench);
  const int port = kPorts - 1;
  PortState& state = bench.ports[port];
  state.on = true;
  state.map_frame = 0xFFF8;
  Entry stale_low{false, 0x2AAA, 1000};
  state.entry[2] = stale_low;            // not used, same alloc-ID
  provision(bench, port, 40, 0x2AAA, 50);
  provision(bench, port, 63, 0x2AAA, 1000);
  provision(bench, port, 17, 0x2AAA, 20);
  provision(bench, port, 0, 0x0001, 7);
  const uint8_t p = static_cast<uint8_t>(port);
  bench.push(Hint{3, p, 0x2AAA, 0xFFFF, 20});   // entry 17
  bench.push(Hint{3, p, 0x2AAA, 0x0006, 21});   // entry 17 is too small, so size
  bench.push(Hint{3, p, 0x0001, 0x0000, 7});    // entry 0, target across the wrap
  bench.push(Hint{3, p, 0x2AAA, 0x0007, 0});    // d = 15 across the wrap
  bench.push(Hint{3, p, 0x2AAA, 0x0008, 0});    // d = 16
  bench.drain(100);
  expect_count("stored", bench.stored(), 3);
  expect_count("size", bench.dropped(kSize), 1);
  expect_count("far", bench.dropped(kFar), 1);

  // Remove the lower entries one by one, so that each higher one answers
  state.entry[17].valid = false;
  bench.push(Hint{3, p, 0x2AAA, 0xFFFA, 50});   // entry 40
  bench.push(Hint{3, p, 0x2AAA, 0xFFFA, 51});   // size against entry 40
  bench.drain(100);
  state.entry[40].valid = false;
  bench.push(Hint{3, p, 0x2AAA, 0xFFFA, 51});   // entry 63
  bench.drain(100);
  expect_count("stored after removals", bench.stored(), 5);
  expect_count("size after removals", bench.dropped(kSize), 2);
}

// One hint per cycle with no gaps, every outcome kind interleaved
void test_throughput(Bench& bench) {
  start(bench);
  for (int p = 0; p < kPorts; ++p) {
    bench.ports[p].on = true;
    bench.ports[p].map_frame = static_cast<uint16_t>(1000 * p);
    for (int e = 0; e < kEntries; ++e) {
      provision(bench, p, e, static_cast<uint16_t>(0x100 * p + e), static_cast<uint16_t>(e * 4));
    }
  }
  const int count = 2000;
  for (int i = 0; i < count; ++i) {
    Hint hint;
    hint.port = static_cast<uint8_t>(bench.rng.below(kPorts));
    hint.alloc_id = static_cast<uint16_t>(0x100 * hint.port + bench.rng.below(kEntries + 4));
    hint.target = static_cast<uint16_t>(bench.ports[hint.port].map_frame + bench.rng.below(20));
    hint.size = static_cast<uint16_t>(bench.rng.below(260));
    if (bench.rng.chance(0.05)) hint.type = 5;
    bench.push(hint);
  }
  const uint64_t first = bench.cycle();
  bench.drain(count + 50);
  const std::vector<uint64_t>& cycles = bench.accept_cycles();
  uint64_t gaps = 0;
  for (size_t i = 1; i < cycles.size(); ++i) gaps += cycles[i] - cycles[i - 1] - 1;
  std::printf("  throughput: %llu hints in %llu cycles from the first offer, %llu gaps, %llu "
              "stored\n",
              static_cast<unsigned long long>(bench.accepted()),
              static_cast<unsigned long long>(cycles.back() - first + 1),
              static_cast<unsigned long long>(gaps),
              static_cast<unsigned long long>(bench.stored()));
  expect_count("accepted", bench.accepted(), count);
  expect_count("gaps between accepts", gaps, 0);
}

// Ready follows the calendar copy of every port, and a held hint keeps its data
void test_backpressure(Bench& bench) {
  start(bench);
  for (int p = 0; p < kPorts; ++p) {
    bench.ports[p].on = true;
    provision(bench, p, 5, 0x0300, 100);
  }
  int busy_left = 0;
  uint64_t busy_seen = 0;
  bench.on_cycle = [&](uint64_t) {
    if (busy_left > 0) {
      --busy_left;
    } else if (bench.rng.chance(0.1)) {
      bench.busy = static_cast<uint8_t>(1u << bench.rng.below(kPorts));
      busy_left = static_cast<int>(bench.rng.below(12));
    } else {
      bench.busy = 0;
    }
    if (bench.busy != 0) ++busy_seen;
  };
  bench.valid_prob = 0.7;
  for (int i = 0; i < 1500; ++i) {
    Hint hint;
    hint.port = static_cast<uint8_t>(bench.rng.below(kPorts));
    hint.alloc_id = 0x0300;
    hint.target = static_cast<uint16_t>(1 + bench.rng.below(16));
    hint.size = static_cast<uint16_t>(90 + bench.rng.below(20));
    bench.push(hint);
  }
  bench.drain(20000);
  bench.on_cycle = nullptr;
  bench.busy = 0;
  bench.valid_prob = 1.0;
  std::printf("  backpressure: %llu accepted, %llu busy cycles, %llu stored\n",
              static_cast<unsigned long long>(bench.accepted()),
              static_cast<unsigned long long>(busy_seen),
              static_cast<unsigned long long>(bench.stored()));
  expect_count("accepted", bench.accepted(), 1500);
  if (busy_seen == 0) error("no busy cycle was driven");
}

// Hints offered from the first cycle after reset wait for the sweep, then are judged
void test_reset(Bench& bench) {
  bench.init_done = false;
  bench.reset(3);
  bench.ports[0].on = true;
  bench.ports[0].map_frame = 7;
  provision(bench, 0, 1, 0x0009, 64);
  bench.push(Hint{3, 0, 0x0009, 8, 64});
  bench.push(Hint{3, 0, 0x0009, 7, 64});
  bench.run(20);
  expect_count("accepted during initialization", bench.accepted(), 0);
  bench.init_done = true;
  bench.drain(20);
  expect_count("stored after initialization", bench.stored(), 1);
  expect_count("late after initialization", bench.dropped(kLate), 1);

  // Reset again in the middle of a stream with initialization already done. Nothing owed
  // before the reset comes out after it, and a hint offered in the first cycle is taken.
  for (int i = 0; i < 20; ++i) bench.push(Hint{3, 0, 0x0009, 8, 1});
  bench.run(5);
  bench.reset(2);
  const uint64_t released = bench.cycle();
  const uint64_t accepted_before = bench.accepted();
  bench.push(Hint{3, 0, 0x0009, 9, 2});
  bench.drain(20);
  expect_count("accepted after the second reset", bench.accepted() - accepted_before, 1);
  const uint64_t taken = bench.accept_cycles().back() - released;
  std::printf("  reset: hint taken %llu cycles after reset release\n",
              static_cast<unsigned long long>(taken));
  if (taken > 1) {
    error("the first hint after reset waited %llu cycles", static_cast<unsigned long long>(taken));
  }
}

// Hints at S-1, S and S+1 of a snapshot, and the boundary with a calendar copy
void test_snapshot(Bench& bench) {
  start(bench);
  PortState& port = bench.ports[0];
  port.on = true;
  port.map_frame = 41;
  provision(bench, 0, 12, 0x0777, 300);
  provision(bench, 0, 13, 0x0778, 300);

  // Snapshot in cycle snap closes frame 42
  const uint64_t snap = bench.cycle() + 10;
  bench.on_cycle = [&](uint64_t c) {
    port.snapshot = (c == snap);
    if (c == snap) port.map_frame = 42;
  };
  bench.run(static_cast<int>(snap - 1 - bench.cycle()));
  bench.push(Hint{3, 0, 0x0777, 42, 1});    // S-1: d = 1, stored
  bench.push(Hint{3, 0, 0x0777, 42, 2});    // S: d = 0, late
  bench.push(Hint{3, 0, 0x0777, 42, 3});    // S+1: late
  bench.push(Hint{3, 0, 0x0777, 58, 4});    // S+2: d = 16, far
  bench.drain(20);
  const std::vector<uint64_t>& cycles = bench.accept_cycles();
  const size_t n = cycles.size();
  if (n < 4 || cycles[n - 4] != snap - 1 || cycles[n - 3] != snap || cycles[n - 2] != snap + 1) {
    error("the hints were not accepted in cycles S-1, S and S+1");
  }
  expect_count("stored at S-1", bench.stored(), 1);
  expect_count("late at S and S+1", bench.dropped(kLate), 2);
  expect_count("far at S+2", bench.dropped(kFar), 1);

  // A hint at S-1 naming 16 frames ahead of the new map frame is far, at S it is stored
  const uint64_t snap2 = bench.cycle() + 10;
  bench.on_cycle = [&](uint64_t c) {
    port.snapshot = (c == snap2);
    if (c == snap2) port.map_frame = 43;
  };
  bench.run(static_cast<int>(snap2 - 1 - bench.cycle()));
  bench.push(Hint{3, 0, 0x0777, 58, 5});    // S-1: d = 16 from 42, far
  bench.push(Hint{3, 0, 0x0777, 58, 6});    // S: d = 15 from 43, stored
  bench.drain(20);
  expect_count("stored at S", bench.stored(), 2);
  expect_count("far at S-1", bench.dropped(kFar), 2);

  // Boundary in cycle b: the copy starts in b+1 with a new calendar and the port off
  const uint64_t b = bench.cycle() + 10;
  bench.on_cycle = [&](uint64_t c) {
    port.snapshot = (c == b);
    if (c == b) port.map_frame = 44;
    if (c == b + 1) {
      bench.busy = 1;
      port.entry[12].valid = false;
      port.entry[13].max_size = 10;
      port.on = false;
    }
    if (c == b + 6) bench.busy = 0;
    if (c == b + 7) port.on = true;
  };
  bench.run(static_cast<int>(b - bench.cycle()));
  bench.push(Hint{3, 0, 0x0777, 45, 7});    // b: old calendar, stored
  bench.push(Hint{3, 0, 0x0778, 45, 10});   // held to b+6: port off, unknown
  bench.push(Hint{3, 0, 0x0777, 45, 8});    // b+7: entry 12 gone, unknown
  bench.push(Hint{3, 0, 0x0778, 45, 11});   // b+8: max_size 10, size
  bench.push(Hint{3, 0, 0x0778, 45, 10});   // b+9: stored in entry 13
  bench.drain(40);
  bench.on_cycle = nullptr;
  const size_t m = bench.accept_cycles().size();
  if (bench.accept_cycles()[m - 5] != b || bench.accept_cycles()[m - 4] != b + 6) {
    error("the boundary hint was not taken in cycle b, or the next one not at the copy end");
  }
  expect_count("stored around the boundary", bench.stored(), 4);
  expect_count("unknown around the boundary", bench.dropped(kUnknown), 2);
  expect_count("size around the boundary", bench.dropped(kSize), 1);
}

// A renumbering at a snapshot: hints that name one frame by its old and its new number
void test_renumber(Bench& bench) {
  start(bench);
  PortState& port = bench.ports[0];
  port.on = true;
  port.map_frame = 200;
  provision(bench, 0, 5, 0x0123, 100);

  // Snapshot in cycle snap closes frame 201 under the new number 900
  const uint64_t snap = bench.cycle() + 10;
  const uint16_t epoch = port.epoch;
  bench.on_cycle = [&](uint64_t c) {
    port.snapshot = (c == snap);
    if (c == snap) {
      port.map_frame = 900;
      port.epoch = static_cast<uint16_t>(epoch + 1);
    }
  };
  bench.run(static_cast<int>(snap - 1 - bench.cycle()));
  bench.push(Hint{3, 0, 0x0123, 204, 7});    // S-1: d = 4 from 200, stored for epoch + 4
  bench.push(Hint{3, 0, 0x0123, 903, 8});    // S: d = 3 from 900, stored for epoch + 4
  bench.push(Hint{3, 0, 0x0123, 204, 9});    // S+1: old number, behind 900, late
  bench.drain(20);
  bench.on_cycle = nullptr;
  expect_count("stored across the renumbering", bench.stored(), 2);
  expect_count("old number after the renumbering", bench.dropped(kLate), 1);
  std::printf("  renumber: both numbers of one frame stored for epoch 0x%04x\n",
              static_cast<unsigned>(static_cast<uint16_t>(epoch + 4)));
}

// Random hints, views that change every cycle, busy and gaps
void test_random(Bench& bench) {
  start(bench);
  for (int p = 0; p < kPorts; ++p) {
    bench.ports[p].on = true;
    bench.ports[p].map_frame = static_cast<uint16_t>(bench.rng.next());
    for (int e = 0; e < kEntries; ++e) {
      bench.ports[p].entry[e] = Entry{bench.rng.chance(0.7),
                                      static_cast<uint16_t>(bench.rng.below(24)),
                                      static_cast<uint16_t>(bench.rng.below(64))};
    }
  }
  const int count = 20000;
  int generated = 0;
  bench.valid_prob = 0.9;
  bench.on_cycle = [&](uint64_t) {
    for (int p = 0; p < kPorts; ++p) {
      PortState& port = bench.ports[p];
      port.snapshot = bench.rng.chance(0.05);
      if (port.snapshot) {
        ++port.map_frame;
        ++port.epoch;

        // Renumber every 64th frame, as a FRAME_NUM write taken at a boundary does
        if ((port.epoch & 63) == 0) port.map_frame = static_cast<uint16_t>(port.map_frame + 0x1234);
      }
      if (bench.rng.chance(0.02)) port.on = !port.on;
      const int e = static_cast<int>(bench.rng.below(kEntries));
      port.entry[e] = Entry{bench.rng.chance(0.7), static_cast<uint16_t>(bench.rng.below(24)),
                            static_cast<uint16_t>(bench.rng.below(64))};
    }
    bench.busy = bench.rng.chance(0.05) ? static_cast<uint8_t>(1u << bench.rng.below(kPorts)) : 0;

    // Name frames around the current map frame, so that every reason occurs
    if (bench.queued() == 0 && generated < count) {
      Hint hint;
      hint.type = bench.rng.chance(0.03) ? static_cast<uint8_t>(bench.rng.below(16)) : 3;
      hint.port = static_cast<uint8_t>(bench.rng.below(4));
      hint.alloc_id = static_cast<uint16_t>(bench.rng.below(26));
      const uint16_t base = bench.ports[hint.port % kPorts].map_frame;
      hint.target = bench.rng.chance(0.05) ? static_cast<uint16_t>(bench.rng.next())
                                           : static_cast<uint16_t>(base + bench.rng.below(18));
      hint.size = static_cast<uint16_t>(bench.rng.below(70));
      bench.push(hint);
      ++generated;
    }
  };
  while (generated < count) bench.step();
  bench.drain(100);
  bench.on_cycle = nullptr;
  std::printf("  random: %llu accepted, %llu stored, late %llu far %llu unknown %llu size %llu "
              "type %llu\n",
              static_cast<unsigned long long>(bench.accepted()),
              static_cast<unsigned long long>(bench.stored()),
              static_cast<unsigned long long>(bench.dropped(kLate)),
              static_cast<unsigned long long>(bench.dropped(kFar)),
              static_cast<unsigned long long>(bench.dropped(kUnknown)),
              static_cast<unsigned long long>(bench.dropped(kSize)),
              static_cast<unsigned long long>(bench.dropped(kType)));
  expect_count("accepted", bench.accepted(), count);
  for (int e = 0; e < 5; ++e) {
    if (bench.dropped(e) == 0) error("no hint was dropped as %s", kEventName[e]);
  }
  if (bench.stored() == 0) error("no hint was stored");
}

struct Test {
  const char* name;
  void (*run)(Bench&);
};

const Test kTests[] = {
    {"reasons", test_reasons},     {"lowest_entry", test_lowest_entry},
    {"throughput", test_throughput}, {"backpressure", test_backpressure},
    {"reset", test_reset},         {"snapshot", test_snapshot},
    {"random", test_random},       {"renumber", test_renumber},
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  gd_cover::start(argc, argv);
  const char* only = Verilated::commandArgsPlusMatch("test=");
  std::string select = (only && *only) ? std::string(only).substr(6) : "";
  int failed = 0;
  int ran = 0;
  for (const Test& test : kTests) {
    if (!select.empty() && select != test.name) continue;
    std::printf("hint %d ports: running %s\n", kPorts, test.name);
    std::fflush(stdout);
    const int errors_before = g_errors;
    gd_cover::set_tag(test.name);
    Bench bench(0x5EED + ran);
    test.run(bench);
    bench.run(4);
    ++ran;
    if (g_errors != errors_before) {
      ++failed;
      std::printf("hint %d ports: %s FAILED\n", kPorts, test.name);
    } else {
      std::printf("hint %d ports: %s passed\n", kPorts, test.name);
    }
  }
  if (ran == 0) {
    std::printf("ERROR: no test named %s\n", select.c_str());
    return 1;
  }
  std::printf("hint %d ports: %d passed, %d failed\n", kPorts, ran - failed, failed);
  return failed == 0 ? 0 : 1;
}
