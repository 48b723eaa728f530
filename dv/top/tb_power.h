// Power state agents: commands, wakes and the wake-to-grant tracker
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "tb_env.h"
#include "tb_plan.h"

namespace tb {

inline uint64_t wake_beat(int port, int onu, uint32_t type = kDescWake) {
  return field(type, 63, 60) | field(static_cast<uint64_t>(port), 59, 58) |
         field(static_cast<uint64_t>(onu), 55, 48);
}

// Write one power command
void power_command(Env& env, int port, int onu, int state);

// Read PWR_STATE of one ONU, checked against the model
uint32_t read_power_state(Env& env, int port, int onu);

// Wait until the port is at least a few thousand cycles away from its snapshots
void wait_quiet(Env& env, int port);

// Traffic plan whose ONUs carry sleep and aware lengths
struct PowerShape {
  uint8_t rate = 2;
  uint8_t cycle_code = 0;
  uint16_t snapshot_offset = 20000;
  int onus = 16;
  int allocs_per_onu = 2;
  double load = 1.5;
  bool fec = false;
  uint16_t sleep_min = 2;
  uint16_t sleep_max = 6;
  uint16_t aware_max = 3;
};

PortPlan power_plan(Env& env, const PowerShape& shape);

// Offers wakes at chosen cycles and measures the frames from each acceptance to the ONU's next grant
class WakeTracker {
 public:
  explicit WakeTracker(Env& env);
  ~WakeTracker();

  // Offer a wake in a given cycle, or as soon as possible when the cycle has passed
  void offer(int port, int onu, uint64_t cycle);
  bool outstanding(int port, int onu) const;
  size_t outstanding_count() const;

  // Flag wakes that are older than the limit in frames without a grant
  void check_overdue(uint64_t frames_limit);

  uint64_t largest() const { return largest_; }
  uint64_t measured() const { return measured_; }
  const std::map<uint64_t, uint64_t>& histogram() const { return histogram_; }
  struct Accepted {
    int port;
    int onu;
    uint64_t cycle;
  };
  const std::vector<Accepted>& accepted() const { return accepted_; }
  void report(const char* what) const;

 private:
  struct Pending {
    uint64_t cycle;
    uint16_t frame;
  };

  void on_wake(uint64_t beat, uint64_t cycle);
  void on_map(int port, const std::vector<uint64_t>& beats);
  void on_frame(const FrameEvent& event);
  uint16_t frame_at(int port, uint64_t cycle) const;

  Env& env_;
  std::multimap<uint64_t, uint64_t> offers_;
  std::array<std::map<int, Pending>, kPorts> pending_;
  std::array<std::deque<std::pair<uint64_t, uint16_t>>, kPorts> starts_;
  std::array<uint64_t, kPorts> last_snapshot_{};
  std::map<uint64_t, uint64_t> histogram_;
  std::vector<Accepted> accepted_;
  uint64_t largest_ = 0;
  uint64_t measured_ = 0;
};

}  // namespace tb
