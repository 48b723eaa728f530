// AXI4-Stream agents
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

#include "Vgd_top.h"
#include "tb_common.h"

namespace tb {

// Record stream driver of one port
class RptDriver {
 public:
  using Listener = std::function<void(int port, uint64_t beat, uint64_t cycle)>;

  RptDriver(int port, Rng& rng) : port_(port), rng_(rng) {}

  void set_gap_prob(double prob) { gap_prob_ = prob; }
  void set_listener(Listener listener) { listener_ = std::move(listener); }
  void push(uint64_t beat) { queue_.push_back(beat); }
  void push_front(uint64_t beat) { queue_.push_front(beat); }
  size_t pending() const { return queue_.size() + (valid_ ? 1 : 0); }
  void clear() {
    queue_.clear();
    valid_ = false;
  }
  void hold(bool on) { hold_ = on; }
  uint64_t accepted() const { return accepted_; }
  bool ready_seen() const { return ready_seen_; }
  void clear_ready_seen() { ready_seen_ = false; }
  bool last_ready() const { return last_ready_; }
  bool valid() const { return valid_; }
  bool carries(uint32_t type) const {
    if (valid_ && (data_ >> 60) == type) return true;
    for (uint64_t beat : queue_) {
      if ((beat >> 60) == type) return true;
    }
    return false;
  }

  void drive(Vgd_top& dut, uint64_t cycle, bool in_reset);
  void sample(Vgd_top& dut, uint64_t cycle, bool in_reset);

 private:
  int port_;
  Rng& rng_;
  Listener listener_;
  double gap_prob_ = 0.3;
  bool hold_ = false;
  std::deque<uint64_t> queue_;
  bool valid_ = false;
  uint64_t data_ = 0;
  uint64_t accepted_ = 0;
  bool ready_seen_ = false;
  bool last_ready_ = false;
};

// Map stream sink of one port
class GntSink {
 public:
  using Listener = std::function<void(int port, uint64_t beat, bool last, uint64_t cycle)>;

  GntSink(int port, Rng& rng) : port_(port), rng_(rng) {}

  void set_ready_prob(double prob) { ready_prob_ = prob; }
  void set_listener(Listener listener) { listener_ = std::move(listener); }
  void reset_state() { held_ = false; }
  void hold(bool on) { hold_ = on; }

  void drive(Vgd_top& dut, uint64_t cycle, bool in_reset);
  void sample(Vgd_top& dut, uint64_t cycle, bool in_reset);

 private:
  int port_;
  Rng& rng_;
  Listener listener_;
  double ready_prob_ = 0.8;
  bool hold_ = false;
  bool ready_ = false;
  bool held_ = false;
  uint64_t held_data_ = 0;
  bool held_last_ = false;
};

// Hint or wake stream driver
class SideDriver {
 public:
  using Listener = std::function<void(uint64_t beat, uint64_t cycle)>;

  SideDriver(const char* name, Rng& rng) : name_(name), rng_(rng) {}

  void set_listener(Listener listener) { listener_ = std::move(listener); }
  void set_gap_prob(double prob) { gap_prob_ = prob; }
  void push(uint64_t beat) { queue_.push_back(beat); }
  size_t pending() const { return queue_.size() + (valid_ ? 1 : 0); }
  void clear() {
    queue_.clear();
    valid_ = false;
  }
  uint64_t accepted() const { return accepted_; }
  uint64_t ready_cycles() const { return ready_cycles_; }
  uint64_t stall_cycles() const { return stall_cycles_; }
  bool valid() const { return valid_; }

  void drive(uint64_t& data, uint8_t& valid, uint64_t cycle, bool in_reset);
  void sample(bool ready, uint64_t cycle, bool in_reset);

 private:
  const char* name_;
  Rng& rng_;
  Listener listener_;
  double gap_prob_ = 0.0;
  std::deque<uint64_t> queue_;
  bool valid_ = false;
  uint64_t data_ = 0;
  uint64_t accepted_ = 0;
  uint64_t ready_cycles_ = 0;
  uint64_t stall_cycles_ = 0;
};

}  // namespace tb
