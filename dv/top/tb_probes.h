// Activity probes read through public signals
#pragma once

#include <cstdint>
#include <string>
#include <vector>

class VerilatedContext;

namespace tb {

// The activity tests hold every kActiveCycles probe to the enable target, so a probe of a level
// that is not an enable, such as the placement ready, counts its bits instead. A kWithPrevious
// probe counts the cycles in which both it and the entry just above it in the table are nonzero,
// such as a RAM's write select in the cycles of its request.
enum class ProbeKind {
  kActiveCycles,
  kBitCount,
  kWithPrevious,
};

// One probed signal. The build marks module.signal public from this table, so keep one entry a
// line in this exact form.
struct ProbeSpec {
  const char* label;
  ProbeKind kind;
  const char* module;
  const char* signal;
  const char* scope;
  int port;
};

// Probes are on unless the harness is built without them, as it is for a netlist, whose internal
// signals no longer exist. A test that measures through probes then fails, since resolve()
// refuses an empty table. An entry names the port of its scope, or -1 for a shared unit, and the
// entries of ports that the harness does not build are left out.
#ifndef GD_TB_PROBES
#define GD_TB_PROBES 1
#endif

// Probe table: allocator enable, burst builder enables, est table reads, requests and writes, the
// parked entries, list reads and gather ready of each port, the events, EQD_FIFO pops and placement ends of each window unit,
// and the frame events and the ends of each unit's work after a snapshot
// PROBE-TABLE-BEGIN
inline const std::vector<ProbeSpec>& probe_table() {
  static const std::vector<ProbeSpec> table = {
#if GD_TB_PROBES
    {"alloc_enable", ProbeKind::kActiveCycles, "gd_alloc", "stage_enable", "TOP.gd_top.u_alloc", -1},
    {"burst_enable", ProbeKind::kActiveCycles, "gd_burst", "stage_enable", "TOP.gd_top.g_port[0].u_burst", 0},
    {"burst_enable", ProbeKind::kActiveCycles, "gd_burst", "stage_enable", "TOP.gd_top.g_port[1].u_burst", 1},
    {"burst_enable", ProbeKind::kActiveCycles, "gd_burst", "stage_enable", "TOP.gd_top.g_port[2].u_burst", 2},
    {"burst_enable", ProbeKind::kActiveCycles, "gd_burst", "stage_enable", "TOP.gd_top.g_port[3].u_burst", 3},
    {"est_read", ProbeKind::kBitCount, "gd_ram_1rw", "read_en", "TOP.gd_top.g_port[0].u_est.g_half[0].u_ram", 0},
    {"est_read", ProbeKind::kBitCount, "gd_ram_1rw", "read_en", "TOP.gd_top.g_port[0].u_est.g_half[1].u_ram", 0},
    {"est_read", ProbeKind::kBitCount, "gd_ram_1rw", "read_en", "TOP.gd_top.g_port[1].u_est.g_half[0].u_ram", 1},
    {"est_read", ProbeKind::kBitCount, "gd_ram_1rw", "read_en", "TOP.gd_top.g_port[1].u_est.g_half[1].u_ram", 1},
    {"est_read", ProbeKind::kBitCount, "gd_ram_1rw", "read_en", "TOP.gd_top.g_port[2].u_est.g_half[0].u_ram", 2},
    {"est_read", ProbeKind::kBitCount, "gd_ram_1rw", "read_en", "TOP.gd_top.g_port[2].u_est.g_half[1].u_ram", 2},
    {"est_read", ProbeKind::kBitCount, "gd_ram_1rw", "read_en", "TOP.gd_top.g_port[3].u_est.g_half[0].u_ram", 3},
    {"est_read", ProbeKind::kBitCount, "gd_ram_1rw", "read_en", "TOP.gd_top.g_port[3].u_est.g_half[1].u_ram", 3},
    {"est_request", ProbeKind::kBitCount, "gd_ram_1rw", "req_i", "TOP.gd_top.g_port[0].u_est.g_half[0].u_ram", 0},
    {"est_write", ProbeKind::kWithPrevious, "gd_ram_1rw", "write_i", "TOP.gd_top.g_port[0].u_est.g_half[0].u_ram", 0},
    {"est_request", ProbeKind::kBitCount, "gd_ram_1rw", "req_i", "TOP.gd_top.g_port[0].u_est.g_half[1].u_ram", 0},
    {"est_write", ProbeKind::kWithPrevious, "gd_ram_1rw", "write_i", "TOP.gd_top.g_port[0].u_est.g_half[1].u_ram", 0},
    {"est_request", ProbeKind::kBitCount, "gd_ram_1rw", "req_i", "TOP.gd_top.g_port[1].u_est.g_half[0].u_ram", 1},
    {"est_write", ProbeKind::kWithPrevious, "gd_ram_1rw", "write_i", "TOP.gd_top.g_port[1].u_est.g_half[0].u_ram", 1},
    {"est_request", ProbeKind::kBitCount, "gd_ram_1rw", "req_i", "TOP.gd_top.g_port[1].u_est.g_half[1].u_ram", 1},
    {"est_write", ProbeKind::kWithPrevious, "gd_ram_1rw", "write_i", "TOP.gd_top.g_port[1].u_est.g_half[1].u_ram", 1},
    {"est_request", ProbeKind::kBitCount, "gd_ram_1rw", "req_i", "TOP.gd_top.g_port[2].u_est.g_half[0].u_ram", 2},
    {"est_write", ProbeKind::kWithPrevious, "gd_ram_1rw", "write_i", "TOP.gd_top.g_port[2].u_est.g_half[0].u_ram", 2},
    {"est_request", ProbeKind::kBitCount, "gd_ram_1rw", "req_i", "TOP.gd_top.g_port[2].u_est.g_half[1].u_ram", 2},
    {"est_write", ProbeKind::kWithPrevious, "gd_ram_1rw", "write_i", "TOP.gd_top.g_port[2].u_est.g_half[1].u_ram", 2},
    {"est_request", ProbeKind::kBitCount, "gd_ram_1rw", "req_i", "TOP.gd_top.g_port[3].u_est.g_half[0].u_ram", 3},
    {"est_write", ProbeKind::kWithPrevious, "gd_ram_1rw", "write_i", "TOP.gd_top.g_port[3].u_est.g_half[0].u_ram", 3},
    {"est_request", ProbeKind::kBitCount, "gd_ram_1rw", "req_i", "TOP.gd_top.g_port[3].u_est.g_half[1].u_ram", 3},
    {"est_write", ProbeKind::kWithPrevious, "gd_ram_1rw", "write_i", "TOP.gd_top.g_port[3].u_est.g_half[1].u_ram", 3},
    {"park_push", ProbeKind::kBitCount, "gd_est", "park_push", "TOP.gd_top.g_port[0].u_est", 0},
    {"park_push", ProbeKind::kBitCount, "gd_est", "park_push", "TOP.gd_top.g_port[1].u_est", 1},
    {"park_push", ProbeKind::kBitCount, "gd_est", "park_push", "TOP.gd_top.g_port[2].u_est", 2},
    {"park_push", ProbeKind::kBitCount, "gd_est", "park_push", "TOP.gd_top.g_port[3].u_est", 3},
    {"park_return", ProbeKind::kBitCount, "gd_est", "park_ret", "TOP.gd_top.g_port[0].u_est", 0},
    {"park_return", ProbeKind::kBitCount, "gd_est", "park_ret", "TOP.gd_top.g_port[1].u_est", 1},
    {"park_return", ProbeKind::kBitCount, "gd_est", "park_ret", "TOP.gd_top.g_port[2].u_est", 2},
    {"park_return", ProbeKind::kBitCount, "gd_est", "park_ret", "TOP.gd_top.g_port[3].u_est", 3},
    {"list_read", ProbeKind::kBitCount, "gd_ram_1r1w", "read_en", "TOP.gd_top.g_port[0].u_est.u_park.g_half[0].u_link", 0},
    {"list_read", ProbeKind::kBitCount, "gd_ram_1r1w", "read_en", "TOP.gd_top.g_port[0].u_est.u_park.g_half[1].u_link", 0},
    {"list_read", ProbeKind::kBitCount, "gd_ram_1r1w", "read_en", "TOP.gd_top.g_port[1].u_est.u_park.g_half[0].u_link", 1},
    {"list_read", ProbeKind::kBitCount, "gd_ram_1r1w", "read_en", "TOP.gd_top.g_port[1].u_est.u_park.g_half[1].u_link", 1},
    {"list_read", ProbeKind::kBitCount, "gd_ram_1r1w", "read_en", "TOP.gd_top.g_port[2].u_est.u_park.g_half[0].u_link", 2},
    {"list_read", ProbeKind::kBitCount, "gd_ram_1r1w", "read_en", "TOP.gd_top.g_port[2].u_est.u_park.g_half[1].u_link", 2},
    {"list_read", ProbeKind::kBitCount, "gd_ram_1r1w", "read_en", "TOP.gd_top.g_port[3].u_est.u_park.g_half[0].u_link", 3},
    {"list_read", ProbeKind::kBitCount, "gd_ram_1r1w", "read_en", "TOP.gd_top.g_port[3].u_est.u_park.g_half[1].u_link", 3},
    {"gather_ready", ProbeKind::kBitCount, "gd_est", "gather_ready_o", "TOP.gd_top.g_port[0].u_est", 0},
    {"gather_ready", ProbeKind::kBitCount, "gd_est", "gather_ready_o", "TOP.gd_top.g_port[1].u_est", 1},
    {"gather_ready", ProbeKind::kBitCount, "gd_est", "gather_ready_o", "TOP.gd_top.g_port[2].u_est", 2},
    {"gather_ready", ProbeKind::kBitCount, "gd_est", "gather_ready_o", "TOP.gd_top.g_port[3].u_est", 3},
    {"qwin_event", ProbeKind::kBitCount, "gd_qwin", "port_evt_o", "TOP.gd_top.g_port[0].u_qwin", 0},
    {"qwin_event", ProbeKind::kBitCount, "gd_qwin", "port_evt_o", "TOP.gd_top.g_port[1].u_qwin", 1},
    {"qwin_event", ProbeKind::kBitCount, "gd_qwin", "port_evt_o", "TOP.gd_top.g_port[2].u_qwin", 2},
    {"qwin_event", ProbeKind::kBitCount, "gd_qwin", "port_evt_o", "TOP.gd_top.g_port[3].u_qwin", 3},
    {"eqd_pop", ProbeKind::kBitCount, "gd_qwin", "eqd_pop_i", "TOP.gd_top.g_port[0].u_qwin", 0},
    {"eqd_pop", ProbeKind::kBitCount, "gd_qwin", "eqd_pop_i", "TOP.gd_top.g_port[1].u_qwin", 1},
    {"eqd_pop", ProbeKind::kBitCount, "gd_qwin", "eqd_pop_i", "TOP.gd_top.g_port[2].u_qwin", 2},
    {"eqd_pop", ProbeKind::kBitCount, "gd_qwin", "eqd_pop_i", "TOP.gd_top.g_port[3].u_qwin", 3},
    {"place_ready", ProbeKind::kBitCount, "gd_qwin", "dyn_ready_o", "TOP.gd_top.g_port[0].u_qwin", 0},
    {"place_ready", ProbeKind::kBitCount, "gd_qwin", "dyn_ready_o", "TOP.gd_top.g_port[1].u_qwin", 1},
    {"place_ready", ProbeKind::kBitCount, "gd_qwin", "dyn_ready_o", "TOP.gd_top.g_port[2].u_qwin", 2},
    {"place_ready", ProbeKind::kBitCount, "gd_qwin", "dyn_ready_o", "TOP.gd_top.g_port[3].u_qwin", 3},
    {"frame_event", ProbeKind::kBitCount, "gd_out", "frame_evt_o", "TOP.gd_top.g_port[0].u_out", 0},
    {"frame_event", ProbeKind::kBitCount, "gd_out", "frame_evt_o", "TOP.gd_top.g_port[1].u_out", 1},
    {"frame_event", ProbeKind::kBitCount, "gd_out", "frame_evt_o", "TOP.gd_top.g_port[2].u_out", 2},
    {"frame_event", ProbeKind::kBitCount, "gd_out", "frame_evt_o", "TOP.gd_top.g_port[3].u_out", 3},
    {"pwr_ready", ProbeKind::kBitCount, "gd_pwr", "pwr_frame_ready_o", "TOP.gd_top.g_port[0].u_pwr", 0},
    {"pwr_ready", ProbeKind::kBitCount, "gd_pwr", "pwr_frame_ready_o", "TOP.gd_top.g_port[1].u_pwr", 1},
    {"pwr_ready", ProbeKind::kBitCount, "gd_pwr", "pwr_frame_ready_o", "TOP.gd_top.g_port[2].u_pwr", 2},
    {"pwr_ready", ProbeKind::kBitCount, "gd_pwr", "pwr_frame_ready_o", "TOP.gd_top.g_port[3].u_pwr", 3},
    {"cal_ready", ProbeKind::kBitCount, "gd_cal", "dyn_ready_o", "TOP.gd_top.g_port[0].u_cal", 0},
    {"cal_ready", ProbeKind::kBitCount, "gd_cal", "dyn_ready_o", "TOP.gd_top.g_port[1].u_cal", 1},
    {"cal_ready", ProbeKind::kBitCount, "gd_cal", "dyn_ready_o", "TOP.gd_top.g_port[2].u_cal", 2},
    {"cal_ready", ProbeKind::kBitCount, "gd_cal", "dyn_ready_o", "TOP.gd_top.g_port[3].u_cal", 3},
    {"place_done", ProbeKind::kBitCount, "gd_qwin", "place_done_o", "TOP.gd_top.g_port[0].u_qwin", 0},
    {"place_done", ProbeKind::kBitCount, "gd_qwin", "place_done_o", "TOP.gd_top.g_port[1].u_qwin", 1},
    {"place_done", ProbeKind::kBitCount, "gd_qwin", "place_done_o", "TOP.gd_top.g_port[2].u_qwin", 2},
    {"place_done", ProbeKind::kBitCount, "gd_qwin", "place_done_o", "TOP.gd_top.g_port[3].u_qwin", 3},
    {"job_open", ProbeKind::kBitCount, "gd_burst", "job_open_o", "TOP.gd_top.g_port[0].u_burst", 0},
    {"job_open", ProbeKind::kBitCount, "gd_burst", "job_open_o", "TOP.gd_top.g_port[1].u_burst", 1},
    {"job_open", ProbeKind::kBitCount, "gd_burst", "job_open_o", "TOP.gd_top.g_port[2].u_burst", 2},
    {"job_open", ProbeKind::kBitCount, "gd_burst", "job_open_o", "TOP.gd_top.g_port[3].u_burst", 3},
    {"est_record", ProbeKind::kBitCount, "gd_est", "est_rec_i", "TOP.gd_top.g_port[0].u_est", 0},
    {"est_record", ProbeKind::kBitCount, "gd_est", "est_rec_i", "TOP.gd_top.g_port[1].u_est", 1},
    {"est_record", ProbeKind::kBitCount, "gd_est", "est_rec_i", "TOP.gd_top.g_port[2].u_est", 2},
    {"est_record", ProbeKind::kBitCount, "gd_est", "est_rec_i", "TOP.gd_top.g_port[3].u_est", 3},
    {"est_record_valid", ProbeKind::kBitCount, "gd_est", "est_rec_valid_i", "TOP.gd_top.g_port[0].u_est", 0},
    {"est_record_valid", ProbeKind::kBitCount, "gd_est", "est_rec_valid_i", "TOP.gd_top.g_port[1].u_est", 1},
    {"est_record_valid", ProbeKind::kBitCount, "gd_est", "est_rec_valid_i", "TOP.gd_top.g_port[2].u_est", 2},
    {"est_record_valid", ProbeKind::kBitCount, "gd_est", "est_rec_valid_i", "TOP.gd_top.g_port[3].u_est", 3},
    {"est_record_ready", ProbeKind::kBitCount, "gd_est", "est_rec_ready_o", "TOP.gd_top.g_port[0].u_est", 0},
    {"est_record_ready", ProbeKind::kBitCount, "gd_est", "est_rec_ready_o", "TOP.gd_top.g_port[1].u_est", 1},
    {"est_record_ready", ProbeKind::kBitCount, "gd_est", "est_rec_ready_o", "TOP.gd_top.g_port[2].u_est", 2},
    {"est_record_ready", ProbeKind::kBitCount, "gd_est", "est_rec_ready_o", "TOP.gd_top.g_port[3].u_est", 3},
    {"copy_done", ProbeKind::kBitCount, "gd_cfg", "copy_done_o", "TOP.gd_top.u_cfg", -1},
    {"job_late", ProbeKind::kBitCount, "gd_alloc", "job_late_o", "TOP.gd_top.u_alloc", -1},
#endif
  };
  return table;
}
// PROBE-TABLE-END

struct ProbeValue {
  std::string label;
  ProbeKind kind;
  int port = -1;
  const void* data = nullptr;
  int width = 0;
  uint64_t total = 0;
  // Samples since the last clear, counted from 1, in which the signal was first and last nonzero
  uint64_t first_active = 0;
  uint64_t last_active = 0;
};

class Probes {
 public:
  // Resolves every table entry, false with a reason when one is missing
  bool resolve(VerilatedContext* context, std::string& reason);
  void sample();
  void clear();
  uint64_t total(const std::string& label) const;
  bool has(const std::string& label) const;
  // Current value of one probe of a port, 0 when the table has none
  uint64_t now(const std::string& label, int port) const;
  const std::vector<ProbeValue>& values() const { return values_; }
  uint64_t cycles() const { return cycles_; }

 private:
  std::vector<ProbeValue> values_;
  uint64_t cycles_ = 0;
};

}  // namespace tb
