// Power unit bench

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vtb_pwr_top.h"
#include "verilated.h"
#include "../cover/tb_coverage.h"

namespace {

constexpr int kOnus = 64;
constexpr int kPeriod = 700;
constexpr uint32_t kFrameWords[3] = {0, 9720, 38880};

enum State { kAwake = 0, kDoze = 1, kCyclic = 2, kWatchful = 3 };

int g_errors = 0;

void error(const char* fmt, ...) {
  va_list args;
  va_start(args, fmt);
  std::printf("ERROR: ");
  std::vprintf(fmt, args);
  std::printf("\n");
  va_end(args);
  if (++g_errors > 20) {
    std::printf("pwr: too many errors, stopping\n");
    std::exit(1);
  }
}

// Port settings as committed
struct Config {
  int rate = 2;
  int cycle_len = 0;
  uint32_t report = 4;
  uint32_t fec = 0;
  uint32_t guard[3] = {4, 8, 12};
  uint32_t preamble[3] = {2, 6, 10};
  uint32_t cal_start = 0;

  int frames() const { return cycle_len == 2 ? 4 : cycle_len == 1 ? 2 : 1; }
  uint32_t overhead(int r) const { return guard[r] + preamble[r]; }
  uint32_t slot(int r) const {
    uint32_t wire = report;
    if ((fec >> r) & 1) {
      wire += 8 * ((report + 53) / 54);
    }
    return overhead(r) + wire;
  }
};

struct Entry {
  bool prov = false;
  int profile = 0;
  uint32_t alloc = 0;
  uint32_t doze = 0, sleep = 0, aware = 0;
};

struct Onu {
  Entry entry;
  int state = kAwake;
  bool aware = false;
  uint32_t left = 0;
  bool woken = false;
  bool cmd = false;
  int cmd_state = 0;
  bool wake = false;
};

struct Grant {
  int onu;
  bool planned;
  int profile;
  uint32_t gen;
  uint32_t alloc;
  uint32_t start;
};

uint32_t gen_of(uint32_t alloc) { return (alloc * 7 + 3) & 15; }

// Reference model of the port's power states, as the specification words them
class Model {
 public:
  Config cfg;
  Onu onu[kOnus];
  uint64_t gather = ~0ull;
  uint32_t ds[4] = {0, 0, 0, 0};
  std::vector<int32_t> planned[4];
  int drops = 0;

  // Cases seen, by name
  std::map<std::string, int> seen;

  static uint32_t phase_len(const Entry& e, int state, bool aware) {
    uint32_t len = aware ? (state == kWatchful ? 1 : e.aware) : (state == kDoze ? e.doze : e.sleep);
    return len == 0 ? 1 : len;
  }

  static void advance(const Entry& e, int state, bool& aware, uint32_t& left) {
    if (left <= 1) {
      aware = !aware;
      left = phase_len(e, state, aware);
    } else {
      --left;
    }
  }

  bool sleeping(int o) const { return onu[o].state != kAwake; }

  uint64_t awake_mask() const {
    uint64_t m = 0;
    for (int o = 0; o < kOnus; ++o) {
      if (!sleeping(o)) m |= 1ull << o;
    }
    return m;
  }

  void command(int o, int state) {
    onu[o].cmd = true;
    onu[o].cmd_state = state;
  }

  void copy(int o, const Entry& e) {
    onu[o].entry = e;
    if (!e.prov) {
      onu[o].state = kAwake;
      onu[o].aware = false;
      onu[o].left = 0;
      onu[o].woken = false;
      onu[o].cmd = false;
    }
  }

  void settle(bool boundary) {
    if (cfg.rate == 0) return;
    for (int o = 0; o < kOnus; ++o) {
      Onu& u = onu[o];
      const bool wake = u.wake || (u.cmd && u.cmd_state == kAwake);
      if (u.cmd && (boundary || u.cmd_state == kAwake)) {
        ++seen["command " + std::to_string(u.cmd_state) + " in state " + std::to_string(u.state)];
      }
      if (u.wake && u.cmd && u.cmd_state != kAwake && boundary) ++seen["wake and sleep command at one boundary"];
      if (wake) {
        if (u.wake && !u.entry.prov) ++seen["wake of an ONU not provisioned"];
        if (u.entry.prov && sleeping(o)) ++seen["woken from state " + std::to_string(u.state)];
        if (u.wake && !u.entry.prov) ++drops;
        if (u.entry.prov && sleeping(o)) {
          u.state = kAwake;
          u.aware = false;
          u.left = 0;
          u.woken = true;
        }
        u.cmd = false;
      } else if (boundary && u.cmd) {
        u.cmd = false;
        if (u.entry.prov) {
          u.state = u.cmd_state;
          u.aware = false;
          u.left = phase_len(u.entry, u.state, false);
          u.woken = false;
        }
      } else if (sleeping(o)) {
        if (u.left <= 1) ++seen["state " + std::to_string(u.state) + (u.aware ? " aware to sleep" : " sleep to aware")];
        advance(u.entry, u.state, u.aware, u.left);
      }
      u.wake = false;
    }
    if (boundary) plan();
  }

  void plan() {
    gather = awake_mask();
    for (int k = 0; k < 4; ++k) {
      planned[k].assign(kOnus, -1);
      uint32_t pos = cfg.cal_start;
      bool left_out = false;
      if (k < cfg.frames() && cfg.report != 0) {
        for (int o = 0; o < kOnus; ++o) {
          const Onu& u = onu[o];
          bool want = u.entry.prov && u.woken;
          if (u.entry.prov && sleeping(o)) {
            bool aware = u.aware;
            uint32_t left = u.left;
            for (int j = 0; j < k; ++j) advance(u.entry, u.state, aware, left);
            want = aware;
          }
          const uint32_t slot = cfg.slot(u.entry.profile);
          if (want && pos + slot <= kFrameWords[cfg.rate]) {
            planned[k][o] = int32_t(pos);
            pos += slot;
            ++seen["planned slot in frame " + std::to_string(k)];
            if (left_out) ++seen["planned slot after one that does not fit"];
          } else if (want) {
            ++seen["planned slot that does not fit"];
            left_out = true;
          }
        }
      }
      ds[k] = pos;
    }
  }

  std::vector<Grant> report_list(int k, uint64_t burst) {
    std::vector<Grant> list;
    for (int o = 0; o < kOnus && cfg.report != 0; ++o) {
      Onu& u = onu[o];
      const bool need = (sleeping(o) && u.aware) || (u.woken && !((burst >> o) & 1));
      if (!need) continue;
      Grant g{o, planned[k][o] >= 0, u.entry.profile, gen_of(u.entry.alloc), u.entry.alloc, 0};
      if (g.planned) g.start = uint32_t(planned[k][o]) + cfg.overhead(u.entry.profile);
      ++seen[g.planned ? "planned report grant" : "extra report grant"];
      list.push_back(g);
    }
    for (int o = 0; o < kOnus; ++o) {
      if ((burst >> o) & 1) onu[o].woken = false;
    }
    return list;
  }
};

class Bench {
 public:
  Bench() : top_(new Vtb_pwr_top), rng_(7) {}

  void run(int frames);
  int wake_type_expected = 0;
  int port1_expected = 0;

 private:
  std::unique_ptr<Vtb_pwr_top> top_;
  std::mt19937 rng_;
  Model model_;
  uint64_t cycle_ = 0;
  uint64_t next_snapshot_ = 0;
  uint16_t epoch_ = 0;
  int frames_left_ = 0;
  int frame_index_ = 0;
  int drop_pulses_ = 0;
  int type_pulses_ = 0;
  int port1_pulses_ = 0;
  bool gen_wait_ = false;
  uint32_t gen_alloc_ = 0;
  std::deque<std::pair<uint64_t, std::pair<int, int>>> cmd_queue_;
  std::deque<std::pair<uint64_t, int>> wake_queue_;
  uint64_t wake_beat_ = 0;
  bool wake_pending_ = false;
  bool copying_ = false;
  uint64_t last_snapshot_ = 0;

  uint32_t below(uint32_t n) { return n == 0 ? 0 : rng_() % n; }
  bool chance(int percent) { return int(below(100)) < percent; }

  void drive_cfg() {
    const Config& c = model_.cfg;
    top_->rate_i = c.rate;
    top_->cycle_len_i = c.cycle_len;
    top_->report_words_i = c.report;
    top_->fec_i = c.fec;
    top_->guard_i = c.guard[0] | (c.guard[1] << 8) | (c.guard[2] << 16);
    top_->preamble_i = c.preamble[0] | (c.preamble[1] << 8) | (c.preamble[2] << 16);
    top_->cal_start_i = c.cal_start;
  }

  // One clock cycle, with the handshakes of the cycle taken before the edge
  void tick() {
    top_->clk_i = 0;
    top_->eval();
    if (top_->wake_tvalid_i && top_->wake_tready_o) accept_wake();
    if (top_->gen_req_valid_o && top_->gen_req_ready_i) {
      gen_wait_ = true;
      gen_alloc_ = top_->gen_req_index_o;
    } else {
      gen_wait_ = false;
    }
    if (top_->cmd_valid_i) {
      if (copying_) ++model_.seen["command during a commit copy"];
      const int64_t to_snap = int64_t(cycle_) - int64_t(next_snapshot_);
      if (to_snap >= -2 && to_snap <= 0) ++model_.seen["command at S" + std::to_string(to_snap)];
      if (cycle_ == last_snapshot_) ++model_.seen["command at S0"];
      cmd_queue_.push_back({cycle_ + 1, {int(top_->cmd_onu_i), int(top_->cmd_state_i)}});
    }
    if (top_->rst_ni) {
      drop_pulses_ += top_->wake_evt_o & 1;
      type_pulses_ += (top_->wake_evt_o >> 1) & 1;
      port1_pulses_ += top_->wake_port1_o;
    }
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;

    // Inputs of the next cycle
    top_->snapshot_i = 0;
    top_->boundary_i = 0;
    top_->cmd_valid_i = 0;
    top_->copy_valid_i = 0;
    top_->copy_done_i = 0;
    top_->onu_burst_valid_i = 0;
    top_->gen_rsp_valid_i = gen_wait_;
    top_->gen_rsp_gen_i = gen_of(gen_alloc_);
    top_->gen_req_ready_i = chance(60);
    top_->rep_ready_i = chance(70);
    if (top_->wake_tvalid_i && top_->wake_tready_o) top_->wake_tvalid_i = 0;
  }

  void accept_wake() {
    const uint64_t d = top_->wake_tdata_i;
    const int64_t to_snap = int64_t(cycle_) - int64_t(next_snapshot_);
    if (to_snap >= -1 && to_snap <= 1) ++model_.seen["wake at S" + std::string(to_snap < 0 ? "-1" : to_snap > 0 ? "+1" : "")];
    if (to_snap >= -1 - kPeriod && to_snap <= 1 - kPeriod) {
      ++model_.seen["wake at S" + std::string(to_snap + kPeriod > 0 ? "+1" : to_snap + kPeriod < 0 ? "-1" : "")];
    }
    const int type = int(d >> 60);
    const int port = int((d >> 58) & 3);
    const int onu = int((d >> 48) & 0xFF);
    if (type != 4 || port >= 2) {
      ++wake_type_expected;
      ++model_.seen[type != 4 ? "wake of a wrong type" : "wake for a port out of range"];
    } else if (onu >= kOnus || (port == 0 && top_->rate_i == 0)) {
      ++model_.drops;
      ++model_.seen[onu >= kOnus ? "wake for an ONU out of range" : "wake while the port is off"];
    } else if (port == 1) {
      ++port1_expected;
    } else {
      wake_queue_.push_back({cycle_, onu});
    }
  }

  void send_wake(int onu, int port = 0, int type = 4) {
    top_->wake_tdata_i = (uint64_t(type) << 60) | (uint64_t(port) << 58) | (uint64_t(onu) << 48) |
                         (rng_() & 0xFFFF);
    top_->wake_tvalid_i = 1;
  }

  void send_cmd(int onu, int state) {
    top_->cmd_valid_i = 1;
    top_->cmd_onu_i = onu;
    top_->cmd_state_i = state;
  }

  // Move the commands and wakes that are pending at a snapshot in cycle s into the model
  void absorb(uint64_t s) {
    while (!cmd_queue_.empty() && cmd_queue_.front().first < s) {
      model_.command(cmd_queue_.front().second.first, cmd_queue_.front().second.second);
      cmd_queue_.pop_front();
    }
    while (!wake_queue_.empty() && wake_queue_.front().first < s) {
      model_.onu[wake_queue_.front().second].wake = true;
      wake_queue_.pop_front();
    }
  }

  Entry random_entry() {
    Entry e;
    e.prov = chance(85);
    e.profile = int(below(3));
    e.alloc = below(1024);
    auto len = [&]() { return chance(10) ? 100 + below(2000) : below(6); };
    e.doze = len();
    e.sleep = len();
    e.aware = len();
    return e;
  }

  void random_cfg(Config& c) {
    static const uint32_t reports[] = {0, 4, 4, 20, 54, 55, 200, 255};
    c.rate = chance(8) ? 0 : (chance(50) ? 1 : 2);
    c.cycle_len = int(below(3));
    c.report = reports[below(8)];
    c.fec = below(8);
    for (int r = 0; r < 3; ++r) {
      c.guard[r] = below(32);
      c.preamble[r] = below(32);
    }
    const uint32_t fl = kFrameWords[c.rate == 0 ? 1 : c.rate];
    c.cal_start = chance(30) ? fl - below(1500) : below(3000);
  }

  void snapshot(bool edge_case);
  void check_frame(bool boundary);
  void random_traffic(uint64_t until, bool edge_case);
};

void Bench::random_traffic(uint64_t until, bool edge_case) {
  while (cycle_ < until) {
    const uint64_t to_snap = next_snapshot_ - cycle_;
    if (edge_case && to_snap <= 3) {
      // Place a wake and a command at S - 2, S - 1, S and S + 1
      if (!top_->wake_tvalid_i && chance(70)) send_wake(int(below(kOnus)));
      if (chance(70)) send_cmd(int(below(kOnus)), int(below(4)));
    } else if (chance(3)) {
      send_cmd(int(below(kOnus)), int(below(4)));
    } else if (!top_->wake_tvalid_i && chance(2)) {
      if (chance(10)) {
        send_wake(chance(50) ? 100 : int(below(kOnus)), int(below(4)), chance(70) ? 4 : 3);
      } else {
        send_wake(int(below(kOnus)));
      }
    }
    tick();
  }
}

void Bench::check_frame(bool boundary) {
  // Wait for the settled frame
  int wait = 0;
  while (!top_->frame_ready_o) {
    tick();
    if (++wait > 400) {
      error("cycle %lu: no settled frame", (unsigned long)cycle_);
      return;
    }
  }
  if (model_.cfg.rate == 0) return;

  const uint64_t awake = model_.awake_mask();
  if (top_->onu_awake_o != awake) {
    error("cycle %lu: awake bits %016lx, expected %016lx", (unsigned long)cycle_,
          (unsigned long)top_->onu_awake_o, (unsigned long)awake);
  }
  if (top_->onu_gather_o != model_.gather) {
    error("cycle %lu: gather bits %016lx, expected %016lx", (unsigned long)cycle_,
          (unsigned long)top_->onu_gather_o, (unsigned long)model_.gather);
  }
  if (boundary) {
    if (!top_->dyn_ready_o) error("cycle %lu: regions not ready", (unsigned long)cycle_);
    for (int k = 0; k < model_.cfg.frames(); ++k) {
      const uint32_t got = uint32_t(top_->dyn_start_o >> (16 * k)) & 0xFFFF;
      if (got != model_.ds[k]) {
        error("cycle %lu: ds(%d) %u, expected %u", (unsigned long)cycle_, k, got, model_.ds[k]);
      }
    }
  }

  // Read PWR_STATE of some ONUs
  for (int n = 0; n < 12; ++n) {
    const int o = int(below(kOnus));
    top_->sel_i = o;
    for (int i = 0; i < 4; ++i) tick();
    const Onu& u = model_.onu[o];
    bool pending = u.cmd;
    if (!top_->status_valid_o) error("cycle %lu: ONU %d status not valid after the walk", (unsigned long)cycle_, o);
    for (const auto& c : cmd_queue_) pending |= (c.second.first == o);
    if (top_->status_state_o != uint32_t(u.state) || top_->status_aware_o != (u.state != kAwake && u.aware) ||
        top_->status_left_o != u.left || top_->status_woken_o != u.woken ||
        top_->status_pending_o != pending) {
      error("cycle %lu: ONU %d status %u/%u/%u/%u/%u, expected %d/%d/%u/%d/%d", (unsigned long)cycle_, o,
            top_->status_state_o, top_->status_aware_o, top_->status_left_o, top_->status_woken_o,
            top_->status_pending_o, u.state, u.aware, u.left, u.woken, pending);
    }
  }

  // Ask for the report list with the ONUs that have a grant
  uint64_t burst = 0;
  for (int o = 0; o < kOnus; ++o) {
    if (chance(model_.onu[o].woken ? 50 : 20)) burst |= 1ull << o;
  }
  top_->onu_burst_i = burst;
  top_->onu_burst_valid_i = 1;
  tick();
  const std::vector<Grant> expected = model_.report_list(frame_index_, burst);
  size_t got = 0;
  wait = 0;
  for (;;) {
    top_->clk_i = 0;
    top_->eval();
    if (top_->rep_valid_o && top_->rep_ready_i) {
      if (top_->rep_last_o) {
        if (got != expected.size()) {
          error("cycle %lu: report list of %zu grants, expected %zu", (unsigned long)cycle_, got,
                expected.size());
        }
        tick();
        break;
      }
      if (got >= expected.size()) {
        error("cycle %lu: extra report grant for ONU %u", (unsigned long)cycle_, top_->rep_onu_o);
      } else {
        const Grant& g = expected[got];
        if (top_->rep_onu_o != uint32_t(g.onu) || top_->rep_planned_o != g.planned ||
            top_->rep_profile_o != uint32_t(g.profile) || top_->rep_gen_o != g.gen ||
            top_->rep_alloc_o != g.alloc || top_->rep_start_o != g.start) {
          error("cycle %lu: report grant %u/%u/%u/%u/%u/%u, expected %d/%d/%d/%u/%u/%u",
                (unsigned long)cycle_, top_->rep_onu_o, top_->rep_planned_o, top_->rep_profile_o,
                top_->rep_gen_o, top_->rep_alloc_o, top_->rep_start_o, g.onu, g.planned, g.profile,
                g.gen, g.alloc, g.start);
        }
      }
      ++got;
    }
    tick();
    if (++wait > 2000) {
      error("cycle %lu: report list did not end", (unsigned long)cycle_);
      break;
    }
  }
}

void Bench::snapshot(bool edge_case) {
  const bool boundary = (frames_left_ == 0);
  const uint64_t s = cycle_;
  absorb(s);
  ++epoch_;
  top_->snapshot_i = 1;
  top_->boundary_i = boundary;
  top_->epoch_i = epoch_;
  frame_index_ = boundary ? 0 : frame_index_ + 1;
  last_snapshot_ = s;

  // Send a wake and a command in the snapshot cycle itself now and then
  if (edge_case && !top_->wake_tvalid_i) send_wake(int(below(kOnus)));
  if (edge_case && chance(50)) send_cmd(int(below(kOnus)), int(below(4)));

  // Commit a copy at some boundaries, with new port settings
  std::vector<std::pair<int, Entry>> copies;
  if (boundary) {
    if (chance(40)) {
      random_cfg(model_.cfg);
      for (int o = 0; o < kOnus; ++o) {
        if (chance(15)) copies.push_back({o, random_entry()});
      }
    }
    frames_left_ = model_.cfg.frames() - 1;
    for (const auto& c : copies) model_.copy(c.first, c.second);
  } else {
    --frames_left_;
  }
  model_.settle(boundary);
  next_snapshot_ = s + kPeriod;
  tick();

  // New settings from the cycle after the boundary, then the copy beats and copy_done
  if (boundary) {
    drive_cfg();
    top_->cal_ready_i = copies.empty() ? 1 : 0;
    copying_ = true;
    for (size_t i = 0; i < copies.size();) {
      if (chance(70)) {
        const Entry& e = copies[i].second;
        top_->copy_valid_i = 1;
        top_->copy_onu_i = copies[i].first;
        top_->copy_prov_i = e.prov;
        top_->copy_profile_i = e.profile;
        top_->copy_alloc_i = e.alloc;
        top_->copy_doze_i = e.doze;
        top_->copy_sleep_i = e.sleep;
        top_->copy_aware_i = e.aware;
        ++i;
      } else if (chance(30) && !top_->wake_tvalid_i) {
        send_wake(int(below(kOnus)));
      } else if (chance(30)) {
        send_cmd(int(below(kOnus)), int(below(4)));
      }
      tick();
    }
    top_->copy_done_i = 1;
    tick();
    copying_ = false;
    for (int i = 0; i < int(below(20)); ++i) tick();
    top_->cal_ready_i = 1;
  }
  random_traffic(s + 20, false);
  check_frame(boundary);
  random_traffic(next_snapshot_, edge_case);
}

void Bench::run(int frames) {
  top_->rst_ni = 0;
  top_->init_done_i = 0;
  top_->cal_ready_i = 1;
  drive_cfg();
  for (int i = 0; i < 5; ++i) tick();
  top_->rst_ni = 1;
  for (int i = 0; i < 5; ++i) tick();
  if (top_->wake_tready_o) error("wake stream ready before initialization is done");
  top_->init_done_i = 1;
  tick();

  // Provision most ONUs
  model_.cfg.rate = 2;
  drive_cfg();
  next_snapshot_ = cycle_ + 50;
  random_traffic(next_snapshot_, false);
  frames_left_ = 0;
  {
    absorb(cycle_);
    ++epoch_;
    top_->snapshot_i = 1;
    top_->boundary_i = 1;
    top_->epoch_i = epoch_;
    std::vector<std::pair<int, Entry>> copies;
    for (int o = 0; o < kOnus; ++o) {
      Entry e = random_entry();
      e.prov = chance(90);
      copies.push_back({o, e});
      model_.copy(o, e);
    }
    model_.cfg.cycle_len = 2;
    frames_left_ = 3;
    frame_index_ = 0;
    model_.settle(true);
    const uint64_t s = cycle_;
    next_snapshot_ = s + kPeriod;
    tick();
    drive_cfg();
    top_->cal_ready_i = 0;
    for (const auto& c : copies) {
      top_->copy_valid_i = 1;
      top_->copy_onu_i = c.first;
      top_->copy_prov_i = c.second.prov;
      top_->copy_profile_i = c.second.profile;
      top_->copy_alloc_i = c.second.alloc;
      top_->copy_doze_i = c.second.doze;
      top_->copy_sleep_i = c.second.sleep;
      top_->copy_aware_i = c.second.aware;
      tick();
    }
    top_->copy_done_i = 1;
    tick();
    top_->cal_ready_i = 1;
    check_frame(true);
    random_traffic(next_snapshot_, false);
  }

  for (int f = 0; f < frames; ++f) {
    snapshot(chance(50));
    if ((f + 1) % 100 == 0) {
      int sleeping = 0, woken = 0;
      for (int o = 0; o < kOnus; ++o) {
        sleeping += model_.sleeping(o);
        woken += model_.onu[o].woken;
      }
      std::printf("pwr: %d frames, %d sleeping, %d woken, %d wake drops, %d errors\n", f + 1,
                  sleeping, woken, model_.drops, g_errors);
    }
  }

  // Let the drop count drain
  for (int i = 0; i < 300; ++i) tick();
  if (drop_pulses_ != model_.drops) error("%d wake drop events, expected %d", drop_pulses_, model_.drops);
  if (type_pulses_ != wake_type_expected) {
    error("%d wake type events, expected %d", type_pulses_, wake_type_expected);
  }
  if (port1_pulses_ != port1_expected) {
    error("%d wakes passed to port 1, expected %d", port1_pulses_, port1_expected);
  }
  std::printf("pwr: %d wake drops, %d type drops, %d wakes to port 1\n", drop_pulses_, type_pulses_,
              port1_pulses_);

  // Every case of the list must have been seen
  std::vector<std::string> cases = {
      "wake at S-1", "wake at S", "wake at S+1", "command at S-2", "command at S-1", "command at S0",
      "command during a commit copy", "wake and sleep command at one boundary",
      "wake of an ONU not provisioned", "wake while the port is off", "wake for an ONU out of range",
      "wake of a wrong type", "wake for a port out of range", "planned slot that does not fit",
      "planned slot after one that does not fit", "planned report grant", "extra report grant"};
  for (int k = 0; k < 4; ++k) cases.push_back("planned slot in frame " + std::to_string(k));
  for (int st = 1; st < 4; ++st) {
    cases.push_back("woken from state " + std::to_string(st));
    cases.push_back("state " + std::to_string(st) + " aware to sleep");
    cases.push_back("state " + std::to_string(st) + " sleep to aware");
  }
  for (int c = 0; c < 4; ++c) {
    for (int st = 0; st < 4; ++st) {
      cases.push_back("command " + std::to_string(c) + " in state " + std::to_string(st));
    }
  }
  for (const auto& name : cases) {
    const int n = model_.seen.count(name) ? model_.seen.at(name) : 0;
    std::printf("pwr: case %-40s %d\n", name.c_str(), n);
    if (n == 0) error("case not seen: %s", name.c_str());
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  gd_cover::start(argc, argv);
  Bench bench;
  bench.run(1200);
  gd_cover::write(Verilated::threadContextp());
  if (g_errors != 0) {
    std::printf("pwr: FAILED with %d errors\n", g_errors);
    return 1;
  }
  std::printf("pwr: passed\n");
  return 0;
}
