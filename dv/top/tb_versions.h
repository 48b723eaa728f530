// Committed table versions of every port
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <vector>

#include "gd_model.h"
#include "tb_common.h"

namespace tb {

// One calendar ONU slot of a version
struct VersionSlot {
  uint32_t anchor = 0;
  uint32_t size = 0;
};

// Port settings and active tables that one applied commit put in use
struct TableVersion {
  int port = 0;
  uint64_t number = 0;
  uint64_t boundary_cycle = 0;
  gd::PortCfg cfg;
  std::vector<gd::SlaEntry> sla;
  std::vector<uint8_t> gen;
  std::vector<gd::OnuEntry> onu;
  std::vector<gd::CalEntry> cal;
  std::map<uint32_t, VersionSlot> slots;
  uint32_t region = 0;

  bool cal_used(int entry) const;
};

using VersionPtr = std::shared_ptr<const TableVersion>;

// Follows the shadow state from the register writes that the harness issued, and takes a new
// version at every boundary that applies a commit. It decides the boundaries from the committed
// cycle lengths itself. Only the refusal verdict comes from the model.
class VersionTracker {
 public:
  VersionTracker();
  void reset();

  // A write whose response was first valid in resp_cycle
  void write(uint16_t addr, uint32_t data, uint8_t strb, uint8_t resp, uint64_t resp_cycle);

  // The snapshot of a port, returns the version that its map must come from
  VersionPtr snapshot(int port, uint64_t cycle, uint16_t map_frame, bool boundary, bool model_applied,
                      bool model_refused, bool model_held = false);

  const VersionPtr& current(int port) const { return ports_[port].active; }
  uint64_t applied(int port) const { return ports_[port].applied; }

 private:
  struct Write {
    uint16_t addr;
    uint32_t data;
    uint64_t cycle;
  };

  struct PortShadow {
    gd::PortCfg cfg;
    std::vector<gd::SlaEntry> sla;
    std::vector<bool> sla_mark;
    std::vector<gd::OnuEntry> onu;
    std::vector<bool> onu_mark;
    std::vector<gd::CalEntry> cal;
    bool commit = false;
    uint32_t frames_left = 0;
    uint64_t applied = 0;
    VersionPtr active;
  };

  void apply_write(const Write& write);
  VersionPtr take_version(int port, uint64_t cycle);

  std::array<PortShadow, kPorts> ports_;
  std::deque<Write> queue_;
  uint32_t select_ = 0;
  std::array<uint32_t, 4> data_{};
};

}  // namespace tb
