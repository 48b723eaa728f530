// Allocator unit testbench

#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <type_traits>
#include <vector>

#include "Vgd_alloc.h"
#include "alloc_scenarios.h"
#include "gd_model.h"
#include "verilated.h"
#include "../cover/tb_coverage.h"

using namespace gd;

#ifndef TB_NUM_PORTS
#define TB_NUM_PORTS 4
#endif
#ifndef TB_NUM_ONUS
#define TB_NUM_ONUS 256
#endif
#ifndef TB_NUM_ALLOCS
#define TB_NUM_ALLOCS 1024
#endif
#ifndef TB_CREDIT_W
#error "TB_CREDIT_W must give the credit width of the package"
#endif

namespace {

constexpr int kPorts = TB_NUM_PORTS;
constexpr int kOnus = TB_NUM_ONUS;
constexpr int kAllocs = TB_NUM_ALLOCS;

// Packed struct widths from the package
constexpr unsigned kCreditW = TB_CREDIT_W;
constexpr unsigned kItemW = 126 + kCreditW;
constexpr unsigned kRecW = 65 + kCreditW;
constexpr unsigned kSummaryW = 41;
constexpr unsigned kEvtW = 52;
constexpr unsigned kCfgW = 156;
constexpr unsigned kPortEvtW = 16;
constexpr unsigned kPortEvtOvercommit = 3;

// Bit access on narrow and wide Verilator signals
template <typename T>
uint64_t get_bits(const T& sig, unsigned lsb, unsigned width) {
  const uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  if constexpr (std::is_integral<T>::value) {
    return lsb >= 64 ? 0 : (uint64_t(sig) >> lsb) & mask;
  } else {
    uint64_t value = 0;
    unsigned done = 0;
    while (done < width) {
      const unsigned bit = lsb + done;
      const unsigned word = bit / 32;
      const unsigned offset = bit % 32;
      const unsigned take = std::min(32 - offset, width - done);
      const uint64_t part = (uint64_t(sig[word]) >> offset) & ((1ull << take) - 1);
      value |= part << done;
      done += take;
    }
    return value;
  }
}

template <typename T>
void set_bits(T& sig, unsigned lsb, unsigned width, uint64_t value) {
  if constexpr (std::is_integral<T>::value) {
    const uint64_t mask = (width >= 64 ? ~0ull : ((1ull << width) - 1)) << lsb;
    sig = T((uint64_t(sig) & ~mask) | ((value << lsb) & mask));
  } else {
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
}

// Field packing of the package structs
void put_item(Vgd_alloc& top, int port, int lane, const GatherItem& item) {
  const unsigned base = unsigned(port * 2 + lane) * kItemW;
  const unsigned upper = base + 1 + kCreditW;
  set_bits(top.gather_item_i, base + 0, 1, item.poll_pending);
  set_bits(top.gather_item_i, base + 1, kCreditW, item.credit);
  set_bits(top.gather_item_i, upper + 0, 19, item.demand);
  set_bits(top.gather_item_i, upper + 19, 18, item.recip);
  set_bits(top.gather_item_i, upper + 37, 8, item.weight);
  set_bits(top.gather_item_i, upper + 45, 2, item.elig);
  set_bits(top.gather_item_i, upper + 47, 18, item.maximum);
  set_bits(top.gather_item_i, upper + 65, 18, item.assured);
  set_bits(top.gather_item_i, upper + 83, 18, item.fixed);
  set_bits(top.gather_item_i, upper + 101, 2, item.profile);
  set_bits(top.gather_item_i, upper + 103, 8, item.onu);
  set_bits(top.gather_item_i, upper + 111, 4, item.gen);
  set_bits(top.gather_item_i, upper + 115, 10, item.index);
}

GrantRec get_rec(const Vgd_alloc& top, int port, int lane) {
  const unsigned base = unsigned(port * 2 + lane) * kRecW;
  GrantRec rec;
  const unsigned upper = base + 1 + kCreditW + 21;
  rec.credit_write = get_bits(top.grant_rec_o, base + 0, 1);
  rec.credit = uint16_t(get_bits(top.grant_rec_o, base + 1, kCreditW));
  rec.payload = uint32_t(get_bits(top.grant_rec_o, upper + 0, 19));
  rec.profile = uint8_t(get_bits(top.grant_rec_o, upper + 19, 2));
  rec.onu = uint8_t(get_bits(top.grant_rec_o, upper + 21, 8));
  rec.gen = uint8_t(get_bits(top.grant_rec_o, upper + 29, 4));
  rec.index = uint16_t(get_bits(top.grant_rec_o, upper + 33, 10));
  return rec;
}

// Fill words and class of a grant record, fields the model's record leaves out
struct RecFill {
  uint32_t fill = 0;
  uint8_t elig = 0;
};

RecFill get_rec_fill(const Vgd_alloc& top, int port, int lane) {
  const unsigned base = unsigned(port * 2 + lane) * kRecW + 1 + kCreditW;
  RecFill out;
  out.elig = uint8_t(get_bits(top.grant_rec_o, base + 0, 2));
  out.fill = uint32_t(get_bits(top.grant_rec_o, base + 2, 19));
  return out;
}

JobSummary get_summary(const Vgd_alloc& top, int port) {
  const unsigned base = unsigned(port) * kSummaryW;
  JobSummary sum;
  sum.overcommit = get_bits(top.grant_summary_o, base + 0, 1);
  sum.guaranteed = uint32_t(get_bits(top.grant_summary_o, base + 1, 20));
  sum.capacity = uint32_t(get_bits(top.grant_summary_o, base + 21, 20));
  return sum;
}

struct FrameEvt {
  bool frame_start = false;
  bool snapshot = false;
  bool boundary = false;
  bool deadline = false;
  uint16_t map_frame = 0;
  uint16_t epoch = 0;
  uint16_t cycle_count = 0;
};

void put_evt(Vgd_alloc& top, int port, const FrameEvt& evt) {
  const unsigned base = unsigned(port) * kEvtW;
  set_bits(top.frame_evt_i, base + 0, 16, evt.cycle_count);
  set_bits(top.frame_evt_i, base + 16, 16, evt.epoch);
  set_bits(top.frame_evt_i, base + 32, 16, evt.map_frame);
  set_bits(top.frame_evt_i, base + 48, 1, evt.deadline);
  set_bits(top.frame_evt_i, base + 49, 1, evt.boundary);
  set_bits(top.frame_evt_i, base + 50, 1, evt.snapshot);
  set_bits(top.frame_evt_i, base + 51, 1, evt.frame_start);
}

void put_cfg(Vgd_alloc& top, int port, const PortCfg& cfg) {
  const unsigned base = unsigned(port) * kCfgW;
  set_bits(top.port_cfg_i, base + 0, 17, cfg.nominal_period);
  set_bits(top.port_cfg_i, base + 17, 4, cfg.sync_tolerance);
  set_bits(top.port_cfg_i, base + 21, 16, cfg.discovery_words);
  set_bits(top.port_cfg_i, base + 37, 16, cfg.discovery_period);
  set_bits(top.port_cfg_i, base + 53, 8, 0);
  set_bits(top.port_cfg_i, base + 61, 4, cfg.stale_limit);
  set_bits(top.port_cfg_i, base + 65, 8, cfg.poll_size);
  set_bits(top.port_cfg_i, base + 73, 4, cfg.poll_interval_log2);
  set_bits(top.port_cfg_i, base + 77, 16, cfg.snapshot_offset);
  for (int r = 0; r < kNumProfiles; r++) {
    const unsigned pb = base + 93 + 17 * unsigned(r);
    set_bits(top.port_cfg_i, pb + 0, 8, cfg.profile[r].guard);
    set_bits(top.port_cfg_i, pb + 8, 8, cfg.profile[r].preamble);
    set_bits(top.port_cfg_i, pb + 16, 1, cfg.profile[r].fec);
  }
  set_bits(top.port_cfg_i, base + 144, 2, cfg.cycle_len);
  set_bits(top.port_cfg_i, base + 146, 2, cfg.rate);
}

void put_dyn(Vgd_alloc& top, int port, const std::array<uint16_t, kMaxCycleFrames>& dyn) {
  for (int k = 0; k < kMaxCycleFrames; k++) set_bits(top.dyn_start_i, unsigned(port * 4 + k) * 16, 16, dyn[k]);
}

// One job as the bench offers it
struct Job {
  int id = 0;
  int port = 0;
  uint32_t k = 0;
  uint16_t epoch = 0;
  uint16_t frame = 0;
  PortCfg cfg;
  std::array<uint16_t, kMaxCycleFrames> dyn{};
  std::vector<GatherItem> lane[2];
  AllocResult expect;
  uint64_t fired_at = 0;
  std::vector<GrantRec> seen;
  std::vector<int> seen_lane;
  bool mismatch = false;
};

// Stream timing of one test
struct Timing {
  double item_valid = 1.0;
  double grant_ready = 1.0;
  uint32_t ready_delay = 4;
  uint32_t done_delay = 3;
  uint32_t job_gap = 2;
  double noise_events = 0.0;
};

using JobSource = std::function<bool(int port, Job& job)>;
using JobSink = std::function<void(const Job& job)>;

enum class Phase { Idle, Copy, WaitStart, Stream };

struct PortBench {
  Phase phase = Phase::Idle;
  std::unique_ptr<Job> job;
  uint64_t ready_at = 0;
  // The dynamic region starts hold other values until dyn_ready rises
  uint64_t dyn_at = 0;
  bool dyn_ready = false;
  uint64_t next_fire = 0;
  bool gather_ready = false;
  bool drop_ready = false;
  size_t pos[2] = {0, 0};
  bool valid[2] = {false, false};
  bool lane_sent[2] = {false, false};
  uint64_t done_at[2] = {0, 0};
  bool done_sent[2] = {false, false};
  bool pending_cfg = false;
  PortCfg cfg;
  std::array<uint16_t, kMaxCycleFrames> dyn{};
  size_t received = 0;
  bool job_done = true;
  uint32_t k = 0;
  uint16_t epoch = 0;
  uint16_t frame = 0;
  int overcommit_expected = 0;
  int overcommit_seen = 0;
  bool held = false;
  uint64_t held_rec_valid = 0;
  GrantRec held_rec[2];
  bool held_last = false;
  JobSummary held_summary;
  // A posted job whose gather has not started
  bool waiting = false;
  int late_seen = 0;
  FrameEvt evt;
};

class Bench {
 public:
  Bench(VerilatedContext* ctx, uint64_t seed) : ctx_(ctx), rng_(seed) {
    top_ = std::make_unique<Vgd_alloc>(ctx_);
  }

  int errors() const { return errors_; }
  uint64_t cycle() const { return cycle_; }
  uint64_t fills_checked() const { return fills_checked_; }

  // Longest job from its boundary to its last beat since the last call
  uint64_t take_longest_job() {
    const uint64_t longest = longest_job_;
    longest_job_ = 0;
    return longest;
  }

  void error(const std::string& text) {
    if (errors_ < 20) printf("  ERROR cycle %llu: %s\n", (unsigned long long)cycle_, text.c_str());
    errors_++;
  }

  // Reset the design and the bench
  void reset() {
    Vgd_alloc& top = *top_;
    top.clk_i = 0;
    top.rst_ni = 0;
    for (int p = 0; p < kPorts; p++) {
      ports_[p] = PortBench();
      put_evt(top, p, FrameEvt());
      put_cfg(top, p, PortCfg());
      put_dyn(top, p, {});
      put_item(top, p, 0, GatherItem());
      put_item(top, p, 1, GatherItem());
    }
    top.gather_ready_i = 0;
    top.dyn_ready_i = 0;
    // The frame events carry every boundary of the bench
    top.late_check_i = 0;
    top.gather_item_valid_i = 0;
    top.gather_done_i = 0;
    top.grant_rec_ready_i = 0;
    for (int i = 0; i < 4; i++) tick();
    top.rst_ni = 1;
    for (int i = 0; i < 4; i++) tick();
    start_queue_.clear();
  }

  // Run jobs from a source until it runs dry and every job has finished
  bool run(const Timing& timing, const JobSource& source, const JobSink& sink, uint64_t watchdog) {
    timing_ = timing;
    const uint64_t limit = cycle_ + watchdog;
    bool more[kPorts];
    for (int p = 0; p < kPorts; p++) more[p] = true;
    for (;;) {
      bool busy = false;
      for (int p = 0; p < kPorts; p++) {
        PortBench& pb = ports_[p];
        if (pb.phase == Phase::Idle && pb.job_done && more[p] && cycle_ >= pb.next_fire) {
          auto job = std::make_unique<Job>();
          if (source(p, *job)) {
            fire(p, std::move(job));
          } else {
            more[p] = false;
          }
        }
        if (pb.phase != Phase::Idle || !pb.job_done || more[p]) busy = true;
      }
      if (!busy) break;
      if (cycle_ >= limit) {
        error("watchdog: the job did not finish");
        for (int p = 0; p < kPorts; p++) {
          printf("  port %d phase %d received %zu of %zu\n", p, int(ports_[p].phase), ports_[p].received,
                 ports_[p].job ? ports_[p].job->expect.records.size() : size_t(0));
        }
        return false;
      }
      step(sink);
    }
    for (int i = 0; i < 8; i++) step(sink);
    for (int p = 0; p < kPorts; p++) {
      if (ports_[p].overcommit_seen != ports_[p].overcommit_expected) {
        error("port " + std::to_string(p) + " overcommit pulses " + std::to_string(ports_[p].overcommit_seen) +
              " expected " + std::to_string(ports_[p].overcommit_expected));
      }
      ports_[p].overcommit_seen = ports_[p].overcommit_expected = 0;
    }
    return errors_ == 0;
  }

  Rng& rng() { return rng_; }

  // Hold a job of port p past its port's next boundary and check that it is skipped, either in
  // the wait for its own port or in the queue behind a job of another port that waits. The job
  // of that boundary then runs with its own settings and regions.
  bool run_late(int p, bool queued, Job first, Job second, Job blocker_job) {
    const int errors_before = errors_;
    const int blocker = (p + 1) % kPorts;
    const uint64_t never = ~0ull;
    for (int q = 0; q < kPorts; q++) ports_[q].late_seen = 0;
    if (queued) {
      fire(blocker, std::make_unique<Job>(std::move(blocker_job)));
      ports_[blocker].ready_at = never;
      for (int i = 0; i < 20; i++) step(ignore_sink());
    }
    fire(p, std::make_unique<Job>(std::move(first)));
    if (!queued) ports_[p].ready_at = never;
    for (int i = 0; i < 300; i++) step(ignore_sink());
    if (!ports_[p].waiting) error("port " + std::to_string(p) + " job started while it was held");

    // Post the next boundary while the job still waits. The skipped job raises no overcommit.
    if (ports_[p].job->expect.summary.overcommit) ports_[p].overcommit_expected--;
    printf("  late job of port %d %s at cycle %llu\n", p, queued ? "in the queue" : "waiting for its port",
           (unsigned long long)cycle_);
    for (auto it = start_queue_.begin(); it != start_queue_.end(); ++it) {
      if (*it == p) {
        start_queue_.erase(it);
        break;
      }
    }
    fire(p, std::make_unique<Job>(std::move(second)));
    for (int i = 0; i < 40; i++) step(ignore_sink());
    if (queued) ports_[blocker].ready_at = cycle_;

    // Let both jobs finish
    Timing timing = timing_;
    const bool ran = run(timing, [](int, Job&) { return false; }, ignore_sink(), 400000);
    if (ports_[p].late_seen != 1) {
      error("port " + std::to_string(p) + " saw " + std::to_string(ports_[p].late_seen) + " late pulses, expected 1");
    }
    return ran && errors_ == errors_before;
  }

  // Hold a job of port p and judge it at a deadline a given number of cycles after its boundary.
  // Its gather cannot have started before that deadline, so the job is late there. The job of
  // the next boundary then runs.
  bool run_deadline_late(int p, int after, Job first, Job second) {
    const int errors_before = errors_;
    const uint64_t never = ~0ull;
    for (int q = 0; q < kPorts; q++) ports_[q].late_seen = 0;
    fire(p, std::make_unique<Job>(std::move(first)));
    ports_[p].ready_at = never;
    for (int i = 0; i < after; i++) step(ignore_sink());

    printf("  deadline of port %d %d cycles after its boundary, at cycle %llu\n", p, after,
           (unsigned long long)cycle_);
    if (ports_[p].job->expect.summary.overcommit) ports_[p].overcommit_expected--;
    late_check_ = 1u << p;
    step(ignore_sink());
    late_check_ = 0;
    if (ports_[p].late_seen != 1) error("port " + std::to_string(p) + " job not skipped at the deadline");
    for (auto it = start_queue_.begin(); it != start_queue_.end(); ++it) {
      if (*it == p) {
        start_queue_.erase(it);
        break;
      }
    }

    // Post the next boundary and let its job finish
    for (int i = 0; i < 300; i++) step(ignore_sink());
    fire(p, std::make_unique<Job>(std::move(second)));
    const bool ran = run(timing_, [](int, Job&) { return false; }, ignore_sink(), 400000);
    if (ports_[p].late_seen != 1) {
      error("port " + std::to_string(p) + " saw " + std::to_string(ports_[p].late_seen) + " late pulses, expected 1");
    }
    return ran && errors_ == errors_before;
  }

  // Queue jobs of ports 1, 0 and 3 behind a held job of port 2, judge ports 0 and 1 late at one
  // deadline cycle, then post new jobs of ports 0 and 1 in one cycle. The jobs must start in
  // the order of their posts, with the same-cycle posts lower port first.
  bool run_two_late(std::vector<Job> jobs) {
    const int errors_before = errors_;
    const uint64_t never = ~0ull;
    for (int q = 0; q < kPorts; q++) ports_[q].late_seen = 0;
    fire(2, std::make_unique<Job>(std::move(jobs[0])));
    ports_[2].ready_at = never;
    for (int i = 0; i < 20; i++) step(ignore_sink());
    const int order[] = {1, 0, 3};
    for (int i = 0; i < 3; i++) {
      fire(order[i], std::make_unique<Job>(std::move(jobs[1 + i])));
      for (int c = 0; c < 5; c++) step(ignore_sink());
    }
    for (int i = 0; i < 100; i++) step(ignore_sink());

    printf("  deadline of ports 0 and 1 in one cycle, at cycle %llu\n", (unsigned long long)cycle_);
    for (int p : {0, 1}) {
      if (ports_[p].job->expect.summary.overcommit) ports_[p].overcommit_expected--;
    }
    late_check_ = 3;
    step(ignore_sink());
    late_check_ = 0;
    for (int p : {0, 1}) {
      if (ports_[p].late_seen != 1) error("port " + std::to_string(p) + " job not skipped at the deadline");
      for (auto it = start_queue_.begin(); it != start_queue_.end(); ++it) {
        if (*it == p) {
          start_queue_.erase(it);
          break;
        }
      }
    }

    // Post ports 0 and 1 again in one cycle, then release port 2
    for (int i = 0; i < 20; i++) step(ignore_sink());
    fire(0, std::make_unique<Job>(std::move(jobs[4])));
    fire(1, std::make_unique<Job>(std::move(jobs[5])));
    for (int i = 0; i < 20; i++) step(ignore_sink());
    ports_[2].ready_at = cycle_;
    const bool ran = run(timing_, [](int, Job&) { return false; }, ignore_sink(), 400000);
    for (int p = 0; p < kPorts; p++) {
      const int expected = p < 2 ? 1 : 0;
      if (ports_[p].late_seen != expected) {
        error("port " + std::to_string(p) + " saw " + std::to_string(ports_[p].late_seen) + " late pulses, expected " +
              std::to_string(expected));
      }
    }
    return ran && errors_ == errors_before;
  }

 private:
  static JobSink ignore_sink() {
    return [](const Job&) {};
  }

  void tick() {
    top_->clk_i = 1;
    top_->eval();
    ctx_->timeInc(1);
    top_->clk_i = 0;
    top_->eval();
    ctx_->timeInc(1);
  }

  // Post a boundary for a job
  void fire(int p, std::unique_ptr<Job> job) {
    PortBench& pb = ports_[p];
    job->port = p;
    job->k = pb.k++;
    pb.epoch = uint16_t(pb.epoch + 1 + rng_.below(3));
    job->epoch = pb.epoch;
    pb.frame = uint16_t(pb.frame + 1 + rng_.below(4));
    job->frame = pb.frame;
    JobParams params;
    params.cfg = job->cfg;
    params.dyn_start = job->dyn;
    job->expect = alloc_job(job->lane[0], job->lane[1], params);
    job->fired_at = cycle_;
    if (job->expect.summary.overcommit) pb.overcommit_expected++;
    pb.evt.snapshot = true;
    pb.evt.boundary = true;
    pb.evt.frame_start = rng_.chance(0.5);
    pb.evt.map_frame = job->frame;
    pb.evt.epoch = job->epoch;
    pb.evt.cycle_count = uint16_t(job->k);
    pb.pending_cfg = true;
    pb.cfg = job->cfg;
    pb.dyn = job->dyn;
    pb.job = std::move(job);
    pb.phase = Phase::Copy;
    pb.job_done = false;
    pb.received = 0;
    pb.ready_at = cycle_ + 2 + rng_.below(timing_.ready_delay + 1);
    pb.dyn_at = cycle_ + 1 + rng_.below(2 * timing_.ready_delay + 1);
    pb.dyn_ready = false;
    pb.pos[0] = pb.pos[1] = 0;
    pb.valid[0] = pb.valid[1] = false;
    pb.lane_sent[0] = pb.lane_sent[1] = false;
    pb.done_sent[0] = pb.done_sent[1] = false;
    start_queue_.push_back(p);
  }

  // Drive the inputs of one cycle
  void drive() {
    Vgd_alloc& top = *top_;
    uint32_t ready = 0, item_valid = 0, done = 0, grant_ready = 0, dyn_ready = 0;
    for (int p = 0; p < kPorts; p++) {
      PortBench& pb = ports_[p];

      // Apply the new configuration the cycle after the boundary
      if (pb.pending_cfg && !pb.evt.boundary) {
        put_cfg(top, p, pb.cfg);
        pb.pending_cfg = false;
      }
      if (!pb.dyn_ready && pb.job && cycle_ >= pb.dyn_at) {
        put_dyn(top, p, pb.dyn);
        pb.dyn_ready = true;
      } else if (!pb.dyn_ready) {
        std::array<uint16_t, kMaxCycleFrames> junk{};
        for (auto& start : junk) start = uint16_t(rng_.below(40000));
        put_dyn(top, p, junk);
      }
      if (pb.dyn_ready) dyn_ready |= 1u << p;
      put_evt(top, p, pb.evt);

      if (pb.phase == Phase::Copy && cycle_ >= pb.ready_at) {
        pb.phase = Phase::WaitStart;
        pb.gather_ready = true;
      }
      if (pb.gather_ready) ready |= 1u << p;

      // Offer gather items
      if (pb.phase == Phase::Stream) {
        for (int l = 0; l < 2; l++) {
          const std::vector<GatherItem>& list = pb.job->lane[l];
          if (!pb.valid[l] && pb.pos[l] < list.size() && rng_.chance(timing_.item_valid)) {
            pb.valid[l] = true;
            put_item(top, p, l, list[pb.pos[l]]);
          }
          if (pb.valid[l]) item_valid |= 1u << (p * 2 + l);
          if (pb.lane_sent[l] && !pb.done_sent[l] && cycle_ >= pb.done_at[l]) {
            done |= 1u << (p * 2 + l);
            pb.done_sent[l] = true;
          }
        }
      }
      if (rng_.chance(timing_.grant_ready)) grant_ready |= 1u << p;
    }
    top.gather_ready_i = ready;
    top.dyn_ready_i = dyn_ready;
    top.late_check_i = late_check_;
    top.gather_item_valid_i = item_valid;
    top.gather_done_i = done;
    top.grant_rec_ready_i = grant_ready;
  }

  // Check a received grant beat against the expected records
  void take_beat(int p, uint32_t lanes, const GrantRec rec[2], const RecFill fills[2], bool last,
                 const JobSummary& summary, const JobSink& sink) {
    PortBench& pb = ports_[p];
    if (!pb.job || pb.job_done) {
      error("port " + std::to_string(p) + " grant beat without a job");
      return;
    }
    Job& job = *pb.job;
    const AllocResult& exp = job.expect;
    int step_seen = -1;
    for (int l = 0; l < 2; l++) {
      if (!(lanes >> l & 1)) continue;
      job.seen.push_back(rec[l]);
      job.seen_lane.push_back(l);
      if (pb.received >= exp.records.size()) {
        error("port " + std::to_string(p) + " job " + std::to_string(job.id) + " extra record " + rec[l].str());
        continue;
      }
      const size_t at = pb.received++;
      if (!(rec[l] == exp.records[at]) || exp.lane[at] != l) {
        if (!job.mismatch) {
          job.mismatch = true;
          describe_job(job);
        }
        error("port " + std::to_string(p) + " job " + std::to_string(job.id) + " record " + std::to_string(at) +
              " lane " + std::to_string(l) + " seen " + rec[l].str() + " expected lane " +
              std::to_string(exp.lane[at]) + " " + exp.records[at].str());
      }
      if (step_seen >= 0 && exp.step[at] != step_seen) {
        error("port " + std::to_string(p) + " beat carries records of two steps");
      }
      step_seen = exp.step[at];
      check_fill(job, exp.records[at], fills[l]);
    }
    if (last) {
      if (pb.received != exp.records.size()) {
        error("port " + std::to_string(p) + " job " + std::to_string(job.id) + " ended after " +
              std::to_string(pb.received) + " of " + std::to_string(exp.records.size()) + " records");
      }
      if (!(summary == exp.summary)) {
        error("port " + std::to_string(p) + " job " + std::to_string(job.id) + " summary " + summary.str() +
              " expected " + exp.summary.str());
      }
      check_capacity(job);
      longest_job_ = std::max(longest_job_, cycle_ - job.fired_at);
      pb.job_done = true;
      if (pb.phase != Phase::Idle) error("port " + std::to_string(p) + " job ended before its gather finished");
      pb.next_fire = cycle_ + 1 + rng_.below(timing_.job_gap + 1);
      sink(job);
    }
  }

  // Check the fill words P(g) and the class of a record: the payload above fixed, assured
  // and poll words, and the alloc's elig when the record has fill words
  void check_fill(const Job& job, const GrantRec& expected, const RecFill& seen) {
    std::vector<GatherItem> items = job.lane[0];
    items.insert(items.end(), job.lane[1].begin(), job.lane[1].end());
    for (const GatherItem& item : items) {
      if (item.index != expected.index) continue;
      SlaEntry sla;
      sla.fixed = item.fixed;
      sla.assured = item.assured;
      sla.maximum = item.maximum;
      sla.elig = item.elig;
      const ItemParts parts = item_parts(item.demand, sla, item.poll_pending, job.cfg.poll_size);
      const uint32_t base = parts.fixed + parts.assured + parts.poll;
      const uint32_t fill = expected.payload > base ? expected.payload - base : 0;
      fills_checked_++;
      if (seen.fill != fill || (fill != 0 && seen.elig != item.elig)) {
        error("job " + std::to_string(job.id) + " record of alloc " + std::to_string(item.index) + " fill " +
              std::to_string(seen.fill) + " elig " + std::to_string(seen.elig) + " expected fill " +
              std::to_string(fill) + " elig " + std::to_string(item.elig));
      }
      return;
    }
  }

  // Print the fill figures of a job whose records differ
  void describe_job(const Job& job) {
    if (errors_ >= 20) return;
    const AllocResult& exp = job.expect;
    printf("  job %d of port %d: %zu records\n", job.id, job.port, exp.records.size());
    const FillResult* fills[2] = {&exp.fill_na, &exp.fill_be};
    const uint64_t caps[2] = {exp.cap_non_assured, exp.cap_best_effort};
    for (int f = 0; f < 2; f++) {
      const FillResult& fill = *fills[f];
      printf("    %s fill: %zu members, capacity %llu, %s, bin %d sub-bin %d wsat %llu fabove %llu level %llu "
             "granted %llu\n",
             f ? "best-effort" : "non-assured", fill.grant.size(), (unsigned long long)caps[f],
             fill.all_fit ? "all fit" : "level search", fill.bin, fill.sub_bin, (unsigned long long)fill.wsat,
             (unsigned long long)fill.fabove, (unsigned long long)fill.level_fine, (unsigned long long)fill.total);
    }
  }

  // Check from the seen records alone that the grants fit the capacity
  void check_capacity(const Job& job) {
    if (job.expect.summary.overcommit) return;
    uint64_t used = 0;
    std::vector<GatherItem> items = job.lane[0];
    items.insert(items.end(), job.lane[1].begin(), job.lane[1].end());
    for (const GrantRec& rec : job.seen) {
      for (const GatherItem& item : items) {
        if (item.index != rec.index) continue;
        SlaEntry sla;
        sla.fixed = item.fixed;
        sla.assured = item.assured;
        sla.maximum = item.maximum;
        sla.elig = item.elig;
        const ItemParts parts = item_parts(item.demand, sla, item.poll_pending, job.cfg.poll_size);
        const bool fec = job.cfg.profile[item.profile].fec;
        const uint32_t base = parts.fixed + parts.assured + parts.poll;
        const uint32_t fill = rec.payload > base ? rec.payload - base : 0;
        used += wire_words(parts.fixed, fec) + wire_words(parts.assured, fec) + wire_words(parts.poll, fec) +
                wire_words(fill, fec);
      }
    }
    if (used > job.expect.capacity) {
      error("job " + std::to_string(job.id) + " grants " + std::to_string(used) + " wire words above capacity " +
            std::to_string(job.expect.capacity));
    }
  }

  // Sample the outputs, clock, and move the handshakes
  void step(const JobSink& sink) {
    drive();
    Vgd_alloc& top = *top_;
    top.eval();

    const uint32_t item_ready = uint32_t(top.gather_item_ready_o);
    const uint32_t start = uint32_t(top.gather_start_o);
    const uint32_t rec_valid = uint32_t(top.grant_rec_valid_o);
    const uint32_t last = uint32_t(top.grant_job_last_o);
    const uint32_t grant_ready = uint32_t(top.grant_rec_ready_i);
    const uint32_t item_valid = uint32_t(top.gather_item_valid_i);
    const uint64_t port_evt = get_bits(top.port_evt_o, 0, kPortEvtW * kPorts);

    for (int p = 0; p < kPorts; p++) {
      PortBench& pb = ports_[p];

      // Count the overcommit events
      const uint64_t evt = (port_evt >> (p * kPortEvtW)) & ((1u << kPortEvtW) - 1);
      if (evt >> kPortEvtOvercommit & 1) pb.overcommit_seen++;
      if (evt & ~(1ull << kPortEvtOvercommit)) error("port " + std::to_string(p) + " raised an event other than overcommit");

      // Check the late flag against the job that the bench holds at each boundary and deadline
      const bool checked = pb.evt.boundary || (late_check_ >> p & 1);
      const bool late_expected = checked && pb.waiting;
      const bool late = uint32_t(top.job_late_o) >> p & 1;
      if (late != late_expected) {
        error("port " + std::to_string(p) + " job_late_o " + std::to_string(late) + " expected " +
              std::to_string(late_expected));
      }
      if (late) pb.late_seen++;
      if (late_expected && !pb.evt.boundary) pb.waiting = false;
      if (pb.evt.boundary) pb.waiting = true;

      // Follow the gather start
      if (start >> p & 1) {
        pb.waiting = false;
        if (!pb.gather_ready) {
          error("port " + std::to_string(p) + " gather_start without gather_ready");
        } else if (start_queue_.empty() || start_queue_.front() != p) {
          error("port " + std::to_string(p) + " started out of boundary order");
        }
        if (!start_queue_.empty() && start_queue_.front() == p) start_queue_.pop_front();
        if (pb.gather_ready) {
          pb.gather_ready = false;
          pb.phase = Phase::Stream;
          for (int l = 0; l < 2; l++) {
            if (pb.job->lane[l].empty()) {
              pb.lane_sent[l] = true;
              pb.done_at[l] = cycle_ + 1 + rng_.below(timing_.done_delay + 1);
            }
          }
        }
      }

      // Move the gather items
      for (int l = 0; l < 2; l++) {
        const int bit = p * 2 + l;
        if ((item_valid >> bit & 1) && (item_ready >> bit & 1)) {
          pb.valid[l] = false;
          pb.pos[l]++;
          if (pb.pos[l] == pb.job->lane[l].size()) {
            pb.lane_sent[l] = true;
            pb.done_at[l] = cycle_ + 1 + rng_.below(timing_.done_delay + 1);
          }
        }
      }

      // Check that an offered grant beat holds until it moves
      const uint32_t lanes = (rec_valid >> (p * 2)) & 3;
      const bool is_last = last >> p & 1;
      GrantRec rec[2] = {get_rec(top, p, 0), get_rec(top, p, 1)};
      const JobSummary summary = get_summary(top, p);
      if (pb.held) {
        bool same = lanes == pb.held_rec_valid && is_last == pb.held_last;
        for (int l = 0; l < 2; l++) {
          if ((lanes >> l & 1) && !(rec[l] == pb.held_rec[l])) same = false;
        }
        if (is_last && !(summary == pb.held_summary)) same = false;
        if (!same) error("port " + std::to_string(p) + " grant beat changed while not ready");
      }
      const bool offered = lanes != 0 || is_last;
      const bool moves = offered && (grant_ready >> p & 1);
      pb.held = offered && !moves;
      pb.held_rec_valid = lanes;
      pb.held_rec[0] = rec[0];
      pb.held_rec[1] = rec[1];
      pb.held_last = is_last;
      pb.held_summary = summary;
      const RecFill fills[2] = {get_rec_fill(top, p, 0), get_rec_fill(top, p, 1)};
      if (moves) take_beat(p, lanes, rec, fills, is_last, summary, sink);

      // Finish the gather once both lanes are done
      if (pb.phase == Phase::Stream && pb.done_sent[0] && pb.done_sent[1]) pb.phase = Phase::Idle;

      // Clear the pulses and add random non-boundary events
      pb.evt.snapshot = false;
      pb.evt.boundary = false;
      pb.evt.frame_start = false;
      pb.evt.deadline = false;
      if (timing_.noise_events > 0 && rng_.chance(timing_.noise_events)) {
        pb.evt.snapshot = rng_.chance(0.5);
        pb.evt.frame_start = rng_.chance(0.5);
        pb.evt.deadline = rng_.chance(0.5);
        if (pb.evt.snapshot) {
          pb.evt.epoch++;
          pb.evt.map_frame++;
        }
      }
    }

    tick();
    cycle_++;
  }

  VerilatedContext* ctx_;
  std::unique_ptr<Vgd_alloc> top_;
  Rng rng_;
  Timing timing_;
  PortBench ports_[kPorts];
  std::deque<int> start_queue_;
  uint64_t cycle_ = 0;
  uint32_t late_check_ = 0;
  uint64_t longest_job_ = 0;
  uint64_t fills_checked_ = 0;
  int errors_ = 0;
};

// Offer a scenario's entries as one job, in work-list order for the port's job number
void offer(const Scenario& scen, uint32_t k, Job& job) {
  job.cfg = scen.cfg;
  job.dyn = scen.dyn_start;
  std::vector<GatherItem> items;
  for (GatherItem item : scen.entries) {
    if (item.index >= kAllocs) continue;
    // Fold the ONUs of a small build and keep one profile per ONU
    if (kOnus < kMaxOnus) {
      item.onu = uint8_t(item.onu % kOnus);
      item.profile = uint8_t((item.onu * 5 + 1) % 3);
    }
    items.push_back(item);
  }
  worklist_order(items, kAllocs, k, job.lane[0], job.lane[1]);
}

// Fill branches that the jobs of a test reached
struct BranchTally {
  int all_fit = 0;
  int no_bin = 0;
  int low_bin = 0;
  int refined = 0;

  void add(const FillResult& fill) {
    if (fill.grant.empty()) return;
    if (fill.all_fit) all_fit++;
    else if (fill.bin < 0) no_bin++;
    else if (fill.bin < 10) low_bin++;
    else refined++;
  }
  void print(const std::string& name) const {
    printf("  %s fills: %d all fit, %d without a bin, %d below bin 10, %d refined\n", name.c_str(), all_fit, no_bin,
           low_bin, refined);
  }
};

// Test bookkeeping
int test_failures = 0;
std::vector<std::string> failed_tests;

void report(const std::string& name, bool ok) {
  printf("%s %s\n", ok ? "PASS" : "FAIL", name.c_str());
  if (!ok) {
    test_failures++;
    failed_tests.push_back(name);
  }
}

// Repeat one scenario on one port with credits carried and check fairness
bool run_repeated(Bench& bench, Scenario scen, int port, int jobs, const Timing& timing, bool fairness) {
  int issued = 0;
  uint32_t k = 0;
  FairnessTally tally;
  BranchTally branches;
  bool first = true;
  int errors_before = bench.errors();
  auto source = [&](int p, Job& job) {
    if (p != port || issued >= jobs) return false;
    offer(scen, k++, job);
    job.id = issued++;
    return true;
  };
  tally_credits(tally.credit_start, scen.entries);
  auto sink = [&](const Job& job) {
    branches.add(job.expect.fill_na);
    branches.add(job.expect.fill_be);

    // Carry the credits that the design wrote
    for (const GrantRec& rec : job.seen) {
      if (!rec.credit_write) continue;
      for (GatherItem& item : scen.entries) {
        if (item.index == rec.index) item.credit = rec.credit;
      }
    }
    if (!fairness) return;
    std::vector<GatherItem> items = job.lane[0];
    items.insert(items.end(), job.lane[1].begin(), job.lane[1].end());
    if (first) {
      tally.share = ideal_shares(items, job.cfg, job.expect.capacity, job.expect.guaranteed, &tally.want);
      tally.fill_capacity = double(job.expect.cap_non_assured);
      for (const GatherItem& item : items) tally.fill_class[item.index] = item.elig;
      first = false;
    }
    std::map<uint16_t, double> grants;
    for (const GrantRec& rec : job.seen) {
      if (!tally.share.count(rec.index)) continue;
      for (const GatherItem& item : items) {
        if (item.index != rec.index) continue;
        SlaEntry sla;
        sla.fixed = item.fixed;
        sla.assured = item.assured;
        sla.maximum = item.maximum;
        sla.elig = item.elig;
        const ItemParts parts = item_parts(item.demand, sla, item.poll_pending, job.cfg.poll_size);
        const uint32_t base = parts.fixed + parts.assured + parts.poll;
        grants[rec.index] = rec.payload > base ? rec.payload - base : 0;
      }
    }
    tally_job(tally, grants);
    if (job.id % 16 == 15) printf("  %s: %d jobs done\n", scen.name.c_str(), job.id + 1);
  };
  const bool ran = bench.run(timing, source, sink, 400000ull * uint64_t(jobs));
  bool ok = ran && bench.errors() == errors_before;
  branches.print(scen.name);
  printf("  %s: longest job %llu cycles from boundary to last beat\n", scen.name.c_str(),
         (unsigned long long)bench.take_longest_job());
  if (fairness) {
    printf("  %s fairness over %zu members\n", scen.name.c_str(), tally.share.size());
    tally_credits(tally.credit_end, scen.entries);
    label_groups(tally, scen);
    const int bad = check_fairness(tally, scen.per_alloc_min_share);
    if (bad) {
      printf("  %s: fairness rule broken %d times\n", scen.name.c_str(), bad);
      ok = false;
    }
    const int outside = check_totals(tally);
    if (scen.hold_totals && outside) {
      printf("  %s: %d totals outside 2%% or one word\n", scen.name.c_str(), outside);
      ok = false;
    }
  }
  return ok;
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  gd_cover::start(argc, argv);
  std::string only;
  bool listing = false;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) only = arg.substr(6);
    if (arg == "+list") listing = true;
  }
  auto want = [&](const std::string& name) {
    if (listing) {
      printf("%s\n", name.c_str());
      return false;
    }
    if (only.empty() || only == name) return true;
    return only.back() == '*' && name.rfind(only.substr(0, only.size() - 1), 0) == 0;
  };
  if (!listing) printf("gd_alloc bench: %d ports, %d ONUs, %d allocs\n", kPorts, kOnus, kAllocs);

  Bench bench(ctx.get(), 1);
  if (!listing) bench.reset();
  // Credit width of the package
  if (want("package")) {
    printf("test package: credit width %u bits, %u in the reference model\n", kCreditW, kCreditBits);
    report("package", kCreditW == kCreditBits);
  }

  Timing fast;
  Timing slow;
  slow.item_valid = 0.6;
  slow.grant_ready = 0.3;
  slow.ready_delay = 40;
  slow.done_delay = 6;
  slow.noise_events = 0.01;

  // All fit
  if (want("all-fit")) {
    printf("test all-fit: small demands on every port\n");
    Scenario scen;
    scen.name = "all-fit";
    scen.cfg = plain_cfg(2, 0);
    for (uint16_t i = 0; i < 40; i++) {
      scen.entries.push_back(make_item(uint16_t(i * 7 % kAllocs), uint8_t(i % kOnus), 0, i % 3 ? 0 : 20, 30,
                                       500, uint8_t(1 + i % 2), uint8_t(1 + i), 300));
    }
    bool ok = run_repeated(bench, scen, 0, 3, fast, false);
    report("all-fit", ok);
  }

  // Uneven lanes
  const int uneven[][2] = {{3, 0}, {0, 3}, {6, 1}, {1, 6}, {1, 0}, {0, 1}, {0, 0}};
  for (const auto& counts : uneven) {
    const std::string name = "lanes-" + std::to_string(counts[0]) + "-" + std::to_string(counts[1]);
    if (!want(name)) continue;
    printf("test %s: %d even and %d odd entries\n", name.c_str(), counts[0], counts[1]);
    Scenario scen;
    scen.name = name;
    scen.cfg = plain_cfg(2, 0);
    for (int l = 0; l < 2; l++) {
      for (int n = 0; n < counts[l]; n++) {
        const uint16_t index = uint16_t((4 * n + l) % kAllocs);
        scen.entries.push_back(make_item(index, uint8_t(n % kOnus), 0, 10, 0, 500, 1, uint8_t(1 + n), 200));
      }
    }
    bool ok = run_repeated(bench, scen, 0, 2, fast, false);
    report(name, ok);
  }

  // Overcommit
  if (want("overcommit")) {
    printf("test overcommit: fixed words above the capacity\n");
    Scenario scen;
    scen.name = "overcommit";
    scen.cfg = plain_cfg(1, 0);
    for (uint16_t i = 0; i < 64 && i < kAllocs; i++) {
      scen.entries.push_back(
          make_item(i, uint8_t(i % kOnus), 0, 200, 100, 2000, uint8_t(i % 3), uint8_t(1 + i), 1500));
    }
    scen.entries[0].fixed = 200000;
    scen.entries[0].maximum = 250000;
    bool ok = run_repeated(bench, scen, 1 % kPorts, 3, fast, false);
    report("overcommit", ok);
  }

  // DR-9
  // Run the DR cases only in the full build, which their entries need
  const bool full_size = kAllocs == 1024 && kOnus == 256;
  if (full_size && want("dr9")) {
    printf("test dr9: 512 allocs of weight 1 and 512 of weight 3, 64 jobs\n");
    bool ok = run_repeated(bench, scenario_dr9(), 0, 64, fast, true);
    report("dr9", ok);
  }

  // DR-10
  for (int v = 0; v < 3; v++) {
    const std::string name = "dr10-" + std::to_string(v);
    if (!full_size || !want(name)) continue;
    printf("test %s: eleven demand groups, 64 jobs\n", name.c_str());
    bool ok = run_repeated(bench, scenario_dr10(v), v % kPorts, 64, v == 1 ? slow : fast, true);
    report(name, ok);
  }

  // Shares of 1 to 4 words
  for (int v = 0; v < 3; v++) {
    const std::string name = "small-shares-" + std::to_string(v);
    if (!want(name)) continue;
    printf("test %s: shares of 1 to 4 words per job, 64 jobs\n", name.c_str());
    bool ok = run_repeated(bench, scenario_small_shares(v, kAllocs, kOnus), (v + 1) % kPorts, 64,
                           v == 1 ? slow : fast, true);
    report(name, ok);
  }

  // Best-effort residues behind non-assured fills that fit
  const uint32_t residues[] = {2, 3, 5, 8, 13};
  for (uint32_t residue : residues) {
    const std::string name = "be-residue-" + std::to_string(residue);
    if (!want(name)) continue;
    printf("test %s: %u words left to the best-effort fill, 64 jobs\n", name.c_str(), residue);
    bool ok = run_repeated(bench, scenario_be_residue(residue, kAllocs, kOnus), int(residue % kPorts), 64,
                           residue % 2 ? slow : fast, true);
    report(name, ok);
  }

  // Both fills level-searched over every entry, the longest job
  if (want("two-fills")) {
    printf("test two-fills: every entry in an overloaded non-assured or best-effort fill, 4 jobs\n");
    Scenario scen;
    scen.name = "two-fills";
    scen.cfg = plain_cfg(2, 0);
    for (int i = 0; i < kAllocs; i++) {
      scen.entries.push_back(make_item(uint16_t(i), uint8_t(i % kOnus), 0, 0, 0, 2000, uint8_t(1 + ((i >> 1) & 1)),
                                       uint8_t(1 + i % 255), 300000));
    }
    bool ok = run_repeated(bench, scen, 0, 4, fast, false);
    report("two-fills", ok);
  }

  // Fills with little or no capacity and a large weight sum
  const uint32_t low_caps[] = {0, 1, 3, 7, 30, 200, 2000};
  for (uint32_t cap : low_caps) {
    const std::string name = "low-capacity-" + std::to_string(cap);
    if (!want(name)) continue;
    printf("test %s: heavy weights over a fill capacity of %u words\n", name.c_str(), cap);
    Scenario scen;
    scen.name = name;
    scen.cfg = plain_cfg(2, 0);
    for (int i = 0; i < kAllocs && i < 700; i++) {
      scen.entries.push_back(make_item(uint16_t(i), uint8_t(i % kOnus), 0, 0, 0, 400, uint8_t(1 + (i % 7 == 0)),
                                       uint8_t(200 + i % 56), uint32_t(30 + i % 50)));
    }
    scen.entries[0].fixed = 1;
    scen.entries[0].maximum += 1;
    scen.entries[0].demand += 1;
    std::vector<GatherItem> lane0, lane1;
    worklist_order(scen.entries, kAllocs, 0, lane0, lane1);
    JobParams params;
    params.cfg = scen.cfg;
    const AllocResult probe = alloc_job(lane0, lane1, params);
    const uint64_t room = probe.capacity - probe.guaranteed;
    if (room > cap) {
      scen.entries[0].fixed += uint32_t(room - cap);
      scen.entries[0].maximum += uint32_t(room - cap);
      scen.entries[0].demand += uint32_t(room - cap);
    }
    bool ok = run_repeated(bench, scen, int(cap % kPorts), 4, cap % 2 ? slow : fast, false);
    report(name, ok);
  }

  // Random fairness and random bit-exact jobs
  for (uint64_t seed = 1; seed <= 24; seed++) {
    const std::string name = "random-" + std::to_string(seed);
    if (!want(name)) continue;
    const bool fairness = seed % 3 == 0;
    Scenario scen = scenario_random(seed, int(1 + (seed * 97) % kAllocs), !fairness, fairness);
    printf("test %s: %zu items, %s\n", name.c_str(), scen.entries.size(),
           fairness ? "fairness over 64 jobs" : "4 jobs with backpressure");
    bool ok = run_repeated(bench, scen, int(seed % kPorts), fairness ? 64 : 4, seed % 2 ? slow : fast, fairness);
    report(name, ok);
  }

  // Random fills with FEC profiles, checked bit for bit
  for (uint64_t seed = 1; seed <= 8; seed++) {
    const std::string name = "random-fec-" + std::to_string(seed);
    if (!want(name)) continue;
    Scenario scen = scenario_random(1000 + seed, int(1 + (seed * 131) % kAllocs), true, true);
    scen.check_fairness = false;
    printf("test %s: %zu items with FEC profiles, 6 jobs\n", name.c_str(), scen.entries.size());
    bool ok = run_repeated(bench, scen, int(seed % kPorts), 6, seed % 2 ? slow : fast, false);
    report(name, ok);
  }

  // Jobs of several ports back to back
  if (want("queue")) {
    printf("test queue: jobs of every port queued back to back\n");
    const int errors_before = bench.errors();
    std::vector<Scenario> scen;
    for (int p = 0; p < kPorts; p++) scen.push_back(scenario_random(100 + p, 50 + 60 * p, true, false));
    int issued[kPorts] = {};
    int done = 0;
    auto source = [&](int p, Job& job) {
      if (issued[p] >= 12) return false;
      Scenario s = scen[p];
      if (issued[p] % 3 == 2) s.entries.clear();
      if (issued[p] % 4 == 1) {
        s.cfg.cycle_len = uint8_t((s.cfg.cycle_len + 1) % 3);
        s.dyn_start = {uint16_t(100 * p), 7, 0, 1000};
      }
      offer(s, uint32_t(issued[p]), job);
      job.id = issued[p]++;
      return true;
    };
    auto sink = [&](const Job&) {
      if (++done % 12 == 0) printf("  queue: %d jobs done\n", done);
    };
    Timing queue = fast;
    queue.job_gap = 0;
    queue.ready_delay = 1;
    bool ok = bench.run(queue, source, sink, 2000000) && bench.errors() == errors_before;
    Timing queue_slow = slow;
    queue_slow.job_gap = 0;
    for (int p = 0; p < kPorts; p++) issued[p] = 0;
    ok = bench.run(queue_slow, source, sink, 4000000) && ok && bench.errors() == errors_before;
    report("queue", ok);
  }

  // Jobs held past their port's next boundary, with and without a commit there. The held job
  // waits for its own port, or in the queue behind a job of another port that waits.
  for (int v = 0; v < 4; v++) {
    const bool commit = v & 1;
    const bool queued = v & 2;
    const std::string name = std::string("late-job-") + (queued ? "queue" : "wait") + (commit ? "-commit" : "");
    if (queued && kPorts < 2) continue;
    if (!want(name)) continue;
    printf("test %s: a job held past its port's next boundary%s\n", name.c_str(),
           commit ? ", which applies a commit" : "");
    const int port = (v + 1) % kPorts;
    Scenario first = scenario_random(300 + uint64_t(v), 40 + 30 * v, true, false);
    Scenario second = first;
    second.dyn_start[0] = uint16_t(second.dyn_start[0] + 17);
    if (commit) {
      second = scenario_random(400 + uint64_t(v), 60 + 20 * v, true, false);
      second.cfg.cycle_len = uint8_t((first.cfg.cycle_len + 1) % 3);
      second.dyn_start = {uint16_t(300 + v), 11, 0, 900};
    }
    Scenario blocker = scenario_random(500 + uint64_t(v), 30, true, false);
    Job first_job, second_job, blocker_job;
    offer(first, 0, first_job);
    offer(second, 1, second_job);
    offer(blocker, 0, blocker_job);
    first_job.id = 0;
    second_job.id = 1;
    blocker_job.id = 0;
    const int errors_before = bench.errors();
    bool ok = bench.run_late(port, queued, std::move(first_job), std::move(second_job), std::move(blocker_job));
    report(name, ok && bench.errors() == errors_before);
  }

  // A deadline one or more cycles after the boundary finds the job of that boundary late. One
  // cycle after it is the cycle of the post, which a snapshot offset at the deadline count gives
  for (int after : {1, 2, 3}) {
    const std::string name = "late-deadline-" + std::to_string(after);
    if (!want(name)) continue;
    printf("test %s: the first deadline of a cycle %d cycles after its boundary\n", name.c_str(), after);
    Scenario first = scenario_random(600 + uint64_t(after), 50, true, false);
    Scenario second = scenario_random(700 + uint64_t(after), 40, true, false);
    Job first_job, second_job;
    offer(first, 0, first_job);
    offer(second, 1, second_job);
    first_job.id = 0;
    second_job.id = 1;
    const int errors_before = bench.errors();
    bool ok = bench.run_deadline_late(0, after, std::move(first_job), std::move(second_job));
    report(name, ok && bench.errors() == errors_before);
  }

  // Two ports late in one cycle among four queued jobs
  if (kPorts >= 4 && want("late-deadline-two")) {
    printf("test late-deadline-two: two queued jobs late at one deadline cycle, then posted together\n");
    std::vector<Job> jobs(6);
    for (int i = 0; i < 6; i++) {
      Scenario scen = scenario_random(800 + uint64_t(i), 30 + 10 * i, true, false);
      offer(scen, uint32_t(i), jobs[i]);
      jobs[i].id = i;
    }
    const int errors_before = bench.errors();
    bool ok = bench.run_two_late(std::move(jobs));
    report("late-deadline-two", ok && bench.errors() == errors_before);
  }

  // Backpressure stalls
  if (want("stall")) {
    printf("test stall: heavy backpressure and gaps\n");
    Timing stall = slow;
    stall.grant_ready = 0.05;
    stall.item_valid = 0.2;
    Scenario scen = scenario_random(200, 300, true, false);
    bool ok = run_repeated(bench, scen, 0, 3, stall, false);
    report("stall", ok);
  }

  if (listing) return 0;
  printf("gd_alloc bench: fill words and class checked on %llu records\n",
         (unsigned long long)bench.fills_checked());
  printf("gd_alloc bench: %d tests failed, %d errors\n", test_failures, bench.errors());
  for (const std::string& name : failed_tests) printf("  failed: %s\n", name.c_str());
  gd_cover::write(ctx.get());
  return test_failures ? 1 : 0;
}
