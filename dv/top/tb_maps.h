// Counts of the maps and markers of each port
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "tb_common.h"
#include "tb_env.h"

namespace tb {

// Maps of a port sent whole and covered by markers, and the no_job markers among them
struct MapCount {
  uint64_t whole = 0;
  uint64_t markers = 0;
  uint64_t no_job = 0;
};

class MapCounter {
 public:
  explicit MapCounter(Env& env) {
    env.set_map_hook([this](int port, const std::vector<uint64_t>& beats) {
      MapCount& count = counts_[port];
      const uint64_t tail = beats.back();
      if (bits(tail, 63, 60) == kDescTrunc) {
        ++count.markers;
        if (bits(tail, 16, 16)) ++count.no_job;
      } else {
        ++count.whole;
      }
    });
  }
  const MapCount& operator[](int port) const { return counts_[port]; }

 private:
  std::array<MapCount, kPorts> counts_{};
};

}  // namespace tb
