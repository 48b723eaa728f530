// Demand check of status-reported allocs
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "tb_env.h"

namespace tb {

// Recomputes the status-reported demand of every alloc at each boundary from the records and
// maps on the ports and holds the model's demand to it. It holds the grants taken off a report
// to those that the ONU was issued after the report, and the demand above zero while the queue
// that the ONU reported is above those grants.
class DemandWatch {
 public:
  DemandWatch(Env& env, std::vector<int> ports, uint64_t warm_boundaries, bool print);

  // Take the record, map and snapshot hooks of the environment
  void attach();

  uint64_t checked() const { return checked_; }
  uint64_t gaps() const { return gaps_; }
  uint64_t mismatches() const { return mismatches_; }
  uint64_t history_errors() const { return history_errors_; }
  unsigned largest_age() const { return largest_age_; }
  void summary() const;

 private:
  struct Pending {
    uint64_t cycle = 0;
    uint8_t frame = 0;
    uint32_t occupancy = 0;
  };
  struct Reported {
    bool valid = false;
    uint8_t frame = 0;
    uint32_t occupancy = 0;
  };
  struct PortWatch {
    std::array<std::deque<Pending>, kAllocIndices> pending;
    std::array<Reported, kAllocIndices> reported;
    std::map<uint16_t, std::map<int, uint64_t>> granted;
    std::array<int32_t, 256> served_frame{};
    std::vector<uint64_t> served;
    uint64_t boundaries = 0;
  };

  Env& env_;
  std::vector<int> ports_;
  uint64_t warm_;
  bool print_;
  std::array<PortWatch, kMaxPorts> watch_;
  uint64_t checked_ = 0;
  uint64_t gaps_ = 0;
  uint64_t mismatches_ = 0;
  uint64_t history_errors_ = 0;
  unsigned largest_age_ = 0;

  bool watched(int port) const;
  void on_record(int port, uint64_t beat, uint64_t cycle);
  void on_map(int port, const std::vector<uint64_t>& beats);
  void on_frame(int port, uint16_t frame);
  void on_snapshot(int port, uint64_t cycle, uint16_t map_frame, bool job);
};

}  // namespace tb
