// Block-level reference model

#include "gd_model.h"

#include <algorithm>
#include <cassert>

namespace gd {

namespace {

enum EventKind {
  kEventWrite = 0,
  kEventRecord = 1,
  kEventWriteback = 2,
  kEventHint = 3,
  kEventWake = 4,
  kEventRangeRefused = 5,
  kEventEqdPost = 6,
};

// Register offsets
constexpr uint16_t kRegId = 0x00;
constexpr uint16_t kRegVersion = 0x04;
constexpr uint16_t kRegConfig = 0x08;
constexpr uint16_t kRegStatus = 0x0C;
constexpr uint16_t kRegIrqStatus = 0x10;
constexpr uint16_t kRegIrqEnable = 0x14;
constexpr uint16_t kRegIrqGlb = 0x18;
constexpr uint16_t kRegIrqGlbEn = 0x1C;
constexpr uint16_t kRegTblSel = 0x20;
constexpr uint16_t kRegTblCmd = 0x24;
constexpr uint16_t kRegTblData0 = 0x30;
constexpr uint16_t kRegHintLate = 0x40;
constexpr uint16_t kRegHintType = 0x54;
constexpr uint16_t kRegWakeDrop = 0x58;
constexpr uint16_t kRegWakeType = 0x5C;

constexpr uint16_t kPortCtrl = 0x00;
constexpr uint16_t kPortCommit = 0x04;
constexpr uint16_t kPortFrameNum = 0x08;
constexpr uint16_t kPortSnapshot = 0x0C;
constexpr uint16_t kPortSync = 0x10;
constexpr uint16_t kPortProfile0 = 0x14;
constexpr uint16_t kPortPoll = 0x20;
constexpr uint16_t kPortStale = 0x24;
constexpr uint16_t kPortDiscovery = 0x28;
constexpr uint16_t kPortReport = 0x2C;
constexpr uint16_t kPortStatus = 0x30;
constexpr uint16_t kPortPeriod = 0x34;
constexpr uint16_t kPortMinMargin = 0x3C;
constexpr uint16_t kPortCntBadTag = 0x40;
constexpr uint16_t kPortCntRefused = 0x60;
constexpr uint16_t kPortCntEqdLost = 0x70;
constexpr uint16_t kPortCntRangeRefused = 0x74;
constexpr uint16_t kPortPwrCmd = 0x80;
constexpr uint16_t kPortPwrState = 0x84;
constexpr uint16_t kPortRangeCmd = 0x88;
constexpr uint16_t kPortEqdFifo = 0x8C;

// Port status bits
constexpr int kStatusOvercommit = 3;
constexpr int kStatusShortened = 4;
constexpr int kStatusRefused = 5;
constexpr int kStatusBadTag = 6;
constexpr int kStatusBadType = 7;
constexpr uint32_t kStatusSticky = 0xFFF;

constexpr int kMaxMaps = 64;

// FRAME_NUM writes and taking boundaries kept for STATUS [17]
constexpr size_t kFrameLoadHistory = 64;

bool port_offset_mapped(uint16_t offset) {
  if (offset & 3) return false;
  return offset <= kPortCntRangeRefused || (offset >= kPortPwrCmd && offset <= kPortEqdFifo);
}

bool global_mapped(uint16_t addr) {
  if (addr & 3) return false;
  switch (addr) {
    case kRegId:
    case kRegVersion:
    case kRegConfig:
    case kRegStatus:
    case kRegIrqStatus:
    case kRegIrqEnable:
    case kRegIrqGlb:
    case kRegIrqGlbEn:
    case kRegTblSel:
    case kRegTblCmd:
      return true;
    default:
      return (addr >= kRegTblData0 && addr <= kRegTblData0 + 12) || (addr >= kRegHintLate && addr <= kRegWakeType);
  }
}

uint64_t saturate_add(uint64_t value) { return value < 0xFFFFFFFFull ? value + 1 : value; }

// Hint counter of a register, counters held in IRQ_GLB bit order
int hint_counter_of(uint16_t addr) {
  switch (addr) {
    case 0x40: return kHintLate;
    case 0x44: return kHintFar;
    case 0x48: return kHintUnknown;
    case 0x4C: return kHintSize;
    case 0x50: return kHintStale;
    default: return kHintType;
  }
}

}  // namespace

Model::Model(int ports, int onus, int allocs) : num_ports_(ports), num_onus_(onus), num_allocs_(allocs) {
  reset();
}

void Model::reset() {
  ports_.assign(num_ports_, PortState());
  for (PortState& port : ports_) {
    port.sla_shadow.assign(num_allocs_, SlaEntry());
    port.onu_shadow.assign(num_onus_, OnuEntry());
    port.cal_shadow.assign(kCalEntries, CalEntry());
    port.sla_mark.assign(num_allocs_, false);
    port.onu_mark.assign(num_onus_, false);
    port.est.assign(num_allocs_, EstEntry());
    port.onu.assign(num_onus_, OnuEntry());
    port.pwr.assign(kMaxOnus, PwrOnu());
    port.eqd.assign(kMaxOnus, 0);
    port.range_flag.assign(kMaxOnus, -1);
  }
  front_ = ports_;
  events_.clear();
  seq_ = 0;
  tbl_sel_ = 0;
  tbl_data_.fill(0);
  front_tbl_sel_ = 0;
  front_tbl_data_.fill(0);
  irq_status_ = 0;
  irq_enable_ = 0;
  global_ = GlobalCounters();
  hint_outcomes_.clear();
}

// Register writes
int Model::check_write(const std::vector<PortState>& state, uint32_t sel, uint16_t addr, uint32_t data,
                       uint8_t wstrb) const {
  if (addr < 0x100) {
    if (!global_mapped(addr)) return kRespSlvErr;
    if (wstrb != 0xF || addr != kRegTblCmd) return kRespOkay;
    if (data == 2) return check_table_write(state, sel);
    if (data == 1) return table_index_ok(sel) ? kRespOkay : kRespSlvErr;
    return kRespSlvErr;
  }
  const int port = (addr >> 8) - 1;
  const uint16_t offset = addr & 0xFF;
  if (port >= num_ports_ || !port_offset_mapped(offset)) return kRespSlvErr;
  if (wstrb != 0xF) return kRespOkay;
  if (offset == kPortCtrl) {
    if ((data & 3) == 3 || ((data >> 4) & 3) == 3) return kRespSlvErr;
  } else if (offset == kPortPoll) {
    if ((data & 0xF) < 3 || (data & 0xF) > 7) return kRespSlvErr;
  } else if (offset == kPortStale) {
    if ((data & 0xF) < 1 || (data & 0xF) > 8) return kRespSlvErr;
  } else if (offset == kPortReport) {
    if (((data >> 8) & 0xFF) == 0) return kRespSlvErr;
  } else if (offset == kPortPwrCmd || offset == kPortRangeCmd) {
    if (int(data & 0xFF) >= num_onus_) return kRespSlvErr;
  }
  return kRespOkay;
}

bool Model::table_index_ok(uint32_t sel) const {
  const unsigned table = sel & 0xF;
  const int port = (sel >> 8) & 3;
  const unsigned index = (sel >> 16) & 0x3FF;
  if (port >= num_ports_) return false;
  if (table == 0) return index < unsigned(num_allocs_);
  if (table == 1) return index < unsigned(num_onus_);
  if (table == 2) return index < unsigned(kCalEntries);
  return false;
}

int Model::check_table_write(const std::vector<PortState>& state, uint32_t sel) const {
  if (!table_index_ok(sel)) return kRespSlvErr;
  const unsigned table = sel & 0xF;
  const PortState& port = state[(sel >> 8) & 3];
  const unsigned index = (sel >> 16) & 0x3FF;
  const std::array<uint32_t, 4>& words = (&state == &front_) ? front_tbl_data_ : tbl_data_;
  if (table == 0) {
    const SlaEntry sla = SlaEntry::decode(words.data());
    if (!sla.valid) return kRespOkay;
    if (sla.onu >= num_onus_) return kRespSlvErr;
    if (sla.maximum == 0) return kRespSlvErr;
    if (uint64_t(sla.fixed) + sla.assured > sla.maximum) return kRespSlvErr;
    if (sla.elig == 3 || sla.timing == 3) return kRespSlvErr;
    if (sla.elig != 0 && sla.weight == 0) return kRespSlvErr;
    if ((sla.timing == 0) == port.onu_shadow[sla.onu].calendar) return kRespSlvErr;
    if (sla.timing != 0 && (sla.elig != 0 || sla.fixed != 0 || sla.assured != 0)) return kRespSlvErr;
    return kRespOkay;
  }
  if (table == 1) {
    const OnuEntry onu = OnuEntry::decode(words.data());
    const OnuEntry& old = port.onu_shadow[index];
    if (onu.profile == 3) return kRespSlvErr;
    if (onu.report_alloc >= num_allocs_) return kRespSlvErr;
    if (old.calendar == onu.calendar) return kRespOkay;

    // Refuse a calendar bit change while the ONU is valid or a valid SLA entry names it, so that
    // no committed state puts an alloc of the wrong timing on the ONU
    if (old.valid) return kRespSlvErr;
    for (const SlaEntry& sla : port.sla_shadow) {
      if (sla.valid && sla.onu == index) return kRespSlvErr;
    }
    return kRespOkay;
  }
  // Calendar rules hold for an invalid entry too
  const CalEntry cal = CalEntry::decode(words.data());
  if (cal.alloc >= num_allocs_) return kRespSlvErr;
  if (cal.interval > 4) return kRespSlvErr;
  if (cal.phase >= (1u << cal.interval)) return kRespSlvErr;
  if (cal.default_size > cal.max_size) return kRespSlvErr;
  const SlaEntry& sla = port.sla_shadow[cal.alloc];
  if (sla.valid && sla.timing == 2 && cal.interval != 0) return kRespSlvErr;
  return kRespOkay;
}

// Apply a write to one view of the shadow state
void Model::write_view(std::vector<PortState>& state, uint32_t& sel, std::array<uint32_t, 4>& data_regs,
                       uint16_t addr, uint32_t data, bool back) {
  if (addr < 0x100) {
    if (addr == kRegTblSel) {
      sel = data & 0x03FF030F;
    } else if (addr >= kRegTblData0 && addr <= kRegTblData0 + 12) {
      data_regs[(addr - kRegTblData0) >> 2] = data;
    } else if (addr == kRegTblCmd) {
      PortState& port = state[(sel >> 8) & 3];
      const unsigned table = sel & 0xF;
      const unsigned index = (sel >> 16) & 0x3FF;
      if (data == 1) {
        uint32_t words[4] = {0, 0, 0, 0};
        if (table == 0) port.sla_shadow[index].encode(words);
        if (table == 1) port.onu_shadow[index].encode(words);
        if (table == 2) port.cal_shadow[index].encode(words);
        for (int w = 0; w < 4; w++) data_regs[w] = words[w];
      } else if (data == 2) {
        if (table == 0) {
          port.sla_shadow[index] = SlaEntry::decode(data_regs.data());
          port.sla_mark[index] = true;
        } else if (table == 1) {
          port.onu_shadow[index] = OnuEntry::decode(data_regs.data());
          port.onu_mark[index] = true;
        } else {
          port.cal_shadow[index] = CalEntry::decode(data_regs.data());
        }
      }
    } else if (back && addr == kRegIrqStatus) {
      irq_status_ &= ~data;
    } else if (back && addr == kRegIrqEnable) {
      // Bits of ports that the build leaves out are not defined
      irq_enable_ = num_ports_ < 4 ? data & ((1u << (8 * num_ports_)) - 1) : data;
    } else if (back && addr == kRegIrqGlb) {
      global_.irq_glb &= ~data;
    } else if (back && addr == kRegIrqGlbEn) {
      global_.irq_glb_en = data & 0xFF;
    } else if (back && addr >= kRegHintLate && addr <= kRegHintType) {
      global_.hint[hint_counter_of(addr)] = 0;
    } else if (back && addr == kRegWakeDrop) {
      global_.wake_drop = 0;
    } else if (back && addr == kRegWakeType) {
      global_.wake_type = 0;
    }
    return;
  }

  PortState& port = state[(addr >> 8) - 1];
  const uint16_t offset = addr & 0xFF;
  PortCfg& cfg = port.shadow;
  if (offset == kPortCtrl) {
    cfg.rate = data & 3;
    cfg.cycle_len = (data >> 4) & 3;
  } else if (offset == kPortCommit) {
    if (data & 1) port.commit_pending = true;
  } else if (offset == kPortFrameNum) {
    port.frame_num = data & 0xFFFF;
  } else if (offset == kPortSnapshot) {
    cfg.snapshot_offset = data & 0xFFFF;
  } else if (offset == kPortSync) {
    port.sync_word = data & 0x0F01FFFF;
  } else if (offset >= kPortProfile0 && offset < kPortPoll) {
    Profile& prof = cfg.profile[(offset - kPortProfile0) >> 2];
    prof.guard = data & 0xFF;
    prof.preamble = (data >> 8) & 0xFF;
    prof.fec = (data >> 16) & 1;
  } else if (offset == kPortPoll) {
    cfg.poll_interval_log2 = data & 0xF;
    cfg.poll_size = (data >> 8) & 0xFF;
  } else if (offset == kPortStale) {
    cfg.stale_limit = data & 0xF;
  } else if (offset == kPortDiscovery) {
    cfg.discovery_period = data & 0xFFFF;
    cfg.discovery_words = data >> 16;
  } else if (offset == kPortReport) {
    cfg.report_words = data & 0xFF;
    cfg.window_grant_words = (data >> 8) & 0xFF;
  } else if (offset == kPortPwrCmd) {
    port.pwr[data & 0xFF].cmd = int((data >> 8) & 3);
  } else if (offset == kPortPwrState) {
    port.pwr_sel = data & 0xFF;
  } else if (back && offset == kPortRangeCmd) {
    port.range_queue.push_back(uint8_t(data));
  } else if (back && offset == kPortStatus) {
    port.counters.status &= ~(data & kStatusSticky);
  } else if (back && offset >= kPortCntBadTag && offset <= kPortCntRangeRefused) {
    PortCounters& cnt = port.counters;
    switch (offset) {
      case 0x40: cnt.bad_tag = 0; break;
      case 0x44: cnt.bad_type = 0; break;
      case 0x48: cnt.ranging = 0; break;
      case 0x58: cnt.overcommit = 0; break;
      case 0x5C: cnt.shortened = 0; break;
      case 0x60: cnt.refused = 0; break;
      case 0x64: cnt.win_open = 0; break;
      case 0x68: cnt.win_moved = 0; break;
      case 0x6C: cnt.win_skip = 0; break;
      case 0x70: cnt.eqd_lost = 0; break;
      case 0x74: cnt.range_refused = 0; break;
      default: break;
    }
  }
}

int Model::reg_write(uint16_t addr, uint32_t data, uint64_t resp_cycle, uint8_t wstrb) {
  int resp = check_write(front_, front_tbl_sel_, addr, data, wstrb);

  // Refuse a ranging request for an ONU of the active calendar, counted, then one that finds
  // the queue holding 8, counting the requests not yet applied
  if (resp == kRespOkay && wstrb == 0xF && addr >= 0x100 && (addr & 0xFF) == kPortRangeCmd) {
    advance(resp_cycle);
    const int port = (addr >> 8) - 1;
    if (range_calendar(port, resp_cycle).holds(int(data & 0xFF))) {
      events_.push_back(Event{resp_cycle, seq_++, kEventRangeRefused, port, addr, data, 0});
      return kRespSlvErr;
    }
    size_t queued = ports_[port].range_queue.size();
    for (const Event& event : events_) queued += event.kind == kEventWrite && event.addr == addr;
    if (queued >= kRangeQueueDepth) resp = kRespSlvErr;
  }
  if (resp == kRespOkay && wstrb == 0xF) {
    write_view(front_, front_tbl_sel_, front_tbl_data_, addr, data, false);
    Event event{resp_cycle, seq_++, kEventWrite, 0, addr, data, 0};
    events_.push_back(event);
  }
  return resp;
}

// Active calendar that judges a RANGE_CMD write answered in a cycle. A commit applied in that
// cycle or later, but already mirrored, does not count yet.
const Calendar& Model::range_calendar(int port, uint64_t resp_cycle) const {
  const PortState& state = ports_[port];
  return state.cal_cycle != ~0ull && state.cal_cycle >= resp_cycle ? state.prev_cal : state.cal;
}

// Whether a COMMIT request has its response in a cycle, still queued as an event
bool Model::commit_write_at(int port, uint64_t cycle) const {
  const uint16_t addr = uint16_t(0x100 + 0x100 * port + kPortCommit);
  for (const Event& event : events_) {
    if (event.kind == kEventWrite && event.addr == addr && (event.data & 1) && event.cycle <= cycle) return true;
  }
  return false;
}

// Whether a FRAME_NUM write has its response in a cycle, still queued as an event
bool Model::frame_write_at(int port, uint64_t cycle) const {
  const uint16_t addr = uint16_t(0x100 + 0x100 * port + kPortFrameNum);
  for (const Event& event : events_) {
    if (event.kind == kEventWrite && event.addr == addr && event.cycle <= cycle) return true;
  }
  return false;
}

bool Model::take_frame_load(int port, uint64_t cycle, uint64_t lock_cycle, uint16_t& value) {
  advance(cycle);
  PortState& state = ports_[port];
  if (!state.frame_load_pending) return false;
  if (state.frame_load_cycle < lock_cycle) {
    state.frame_load_pending = false;
    return false;
  }
  if (state.carry > 0) return false;
  state.frame_load_pending = false;
  value = state.frame_num;
  state.frame_takes.push_back(cycle);
  if (state.frame_takes.size() > kFrameLoadHistory) state.frame_takes.pop_front();
  return true;
}

// Only the newest write answered before the read cycle decides, since a boundary takes every
// write pending at it
bool Model::frame_pending_at(int port, uint64_t cycle, uint64_t lock_cycle) {
  advance(cycle);
  const PortState& state = ports_[port];
  for (auto write = state.frame_writes.rbegin(); write != state.frame_writes.rend(); ++write) {
    if (*write >= cycle) continue;
    if (*write < lock_cycle) return false;
    for (const uint64_t take : state.frame_takes) {
      if (take > *write && take <= cycle) return false;
    }
    return true;
  }
  return false;
}

// Register reads
bool Model::reg_read(uint16_t addr, uint64_t cycle, uint32_t& data, int& resp) {
  advance(cycle);
  data = 0;
  resp = kRespOkay;
  if (addr < 0x100) {
    if (!global_mapped(addr)) {
      resp = kRespSlvErr;
      return true;
    }
    switch (addr) {
      case kRegId: data = 0x47444241; return true;
      case kRegVersion: data = 0x00010000; return true;
      case kRegConfig:
        data = uint32_t(num_ports_) | (uint32_t(num_onus_) << 4) | (uint32_t(num_allocs_) << 16);
        return true;
      case kRegIrqEnable: data = irq_enable_; return true;
      case kRegIrqGlb: data = global_.irq_glb; return true;
      case kRegIrqGlbEn: data = global_.irq_glb_en; return true;
      case kRegTblSel: data = front_tbl_sel_; return true;
      case kRegTblCmd: return true;
      default: break;
    }
    if (addr >= kRegTblData0 && addr <= kRegTblData0 + 12) {
      data = front_tbl_data_[(addr - kRegTblData0) >> 2];
      return true;
    }
    if (addr >= kRegHintLate && addr <= kRegHintType) {
      data = uint32_t(global_.hint[hint_counter_of(addr)]);
      return true;
    }
    if (addr == kRegWakeDrop || addr == kRegWakeType) {
      data = uint32_t(addr == kRegWakeDrop ? global_.wake_drop : global_.wake_type);
      return true;
    }
    return false;
  }
  const int port = (addr >> 8) - 1;
  const uint16_t offset = addr & 0xFF;
  if (port >= num_ports_ || !port_offset_mapped(offset)) {
    resp = kRespSlvErr;
    return true;
  }
  const PortState& state = front_[port];
  const PortState& back = ports_[port];
  const PortCfg& cfg = state.shadow;
  switch (offset) {
    case kPortCtrl: data = cfg.rate | (uint32_t(cfg.cycle_len) << 4); return true;
    case kPortCommit:
      data = uint32_t(back.commit_pending) | (uint32_t(back.last_refused) << 1) |
             (uint32_t(back.last_reason) << 4) | (uint32_t(back.counters.commits & 0xFFFF) << 16);
      return true;
    case kPortSnapshot: data = cfg.snapshot_offset; return true;
    case kPortSync: data = state.sync_word; return true;
    case kPortPoll: data = cfg.poll_interval_log2 | (uint32_t(cfg.poll_size) << 8); return true;
    case kPortStale: data = cfg.stale_limit; return true;
    case kPortDiscovery: data = cfg.discovery_period | (uint32_t(cfg.discovery_words) << 16); return true;
    case kPortReport: data = cfg.report_words | (uint32_t(cfg.window_grant_words) << 8); return true;
    case kPortPwrState: data = pwr_state_word(state.pwr_sel, back.pwr[state.pwr_sel]); return true;
    case kPortPwrCmd:
    case kPortRangeCmd: return true;
    case 0x40: data = uint32_t(back.counters.bad_tag); return true;
    case 0x44: data = uint32_t(back.counters.bad_type); return true;
    case 0x48: data = uint32_t(back.counters.ranging); return true;
    case 0x58: data = uint32_t(back.counters.overcommit); return true;
    case 0x5C: data = uint32_t(back.counters.shortened); return true;
    case 0x60: data = uint32_t(back.counters.refused); return true;
    case 0x64: data = uint32_t(back.counters.win_open); return true;
    case 0x68: data = uint32_t(back.counters.win_moved); return true;
    case 0x6C: data = uint32_t(back.counters.win_skip); return true;
    case 0x70: data = uint32_t(back.counters.eqd_lost); return true;
    case 0x74: data = uint32_t(back.counters.range_refused); return true;
    case kPortEqdFifo:
      // Take and pop the head in the read cycle, the cycle after the address
      advance(cycle + 1);
      if (!back.eqd_fifo.empty()) {
        data = (1u << 31) | back.eqd_fifo.front();
        ports_[port].eqd_fifo.pop_front();
        ports_[port].eqd_pop_cycle = cycle + 1;
      }
      return true;
    default: break;
  }
  if (offset >= kPortProfile0 && offset < kPortPoll) {
    const Profile& prof = cfg.profile[(offset - kPortProfile0) >> 2];
    data = prof.guard | (uint32_t(prof.preamble) << 8) | (uint32_t(prof.fec) << 16);
    return true;
  }
  (void)kPortPeriod;
  (void)kPortMinMargin;
  return false;
}

// Record ingest
void Model::rpt_accepted(int port, uint64_t beat, uint64_t cycle) {
  Event event{cycle, seq_++, kEventRecord, port, 0, 0, beat};
  events_.push_back(event);
}

void Model::hint_accepted(uint64_t beat, uint64_t cycle) {
  Event event{cycle, seq_++, kEventHint, 0, 0, 0, beat};
  events_.push_back(event);
}

void Model::wake_accepted(uint64_t beat, uint64_t cycle) {
  Event event{cycle, seq_++, kEventWake, 0, 0, 0, beat};
  events_.push_back(event);
}

void Model::wake_event(int bit) {
  uint64_t& counter = bit == kGlobalWakeDrop ? global_.wake_drop : global_.wake_type;
  counter = saturate_add(counter);
  global_.irq_glb |= 1u << bit;
}

// Check a wake request at acceptance and keep it pending for the next snapshot of its port
void Model::apply_wake(uint64_t beat) {
  const unsigned type = unsigned(beat >> 60) & 0xF;
  const int port = int(beat >> 58) & 3;
  if (type != kDescWake || port >= num_ports_) {
    wake_event(kGlobalWakeType);
    return;
  }
  PortState& state = ports_[port];
  if (state.active.rate == 0) {
    wake_event(kGlobalWakeDrop);
    return;
  }
  state.pwr[(beat >> 48) & 0xFF].wake = true;
}

std::vector<HintOutcome> Model::take_hint_outcomes() {
  std::vector<HintOutcome> result;
  result.swap(hint_outcomes_);
  return result;
}

void Model::hint_event(int code) {
  global_.hint[code] = saturate_add(global_.hint[code]);
  global_.irq_glb |= 1u << code;
}

// Judge a hint in its acceptance cycle. In the boundary cycle of an applied commit the port
// still holds the calendar and rate from before the copy.
void Model::apply_hint(uint64_t beat, uint64_t cycle) {
  const HintFields hint = HintFields::decode(beat);
  HintOutcome outcome;
  outcome.cycle = cycle;
  outcome.port = int(hint.port);
  outcome.hint = hint;
  if (hint.type != kDescHint || int(hint.port) >= num_ports_) {
    outcome.code = kHintType;
  } else {
    PortState& state = ports_[hint.port];
    const bool old_view = cycle == state.cal_cycle;
    const Calendar& cal = old_view ? state.prev_cal : state.cal;
    const bool on = old_view ? state.prev_on : state.active.rate != 0;
    outcome.map_frame = state.map_frame;
    outcome.code = judge_hint(hint, num_ports_, on, cal, state.map_frame, outcome.entry);
    // Discard a hint that the boundary of its acceptance cycle judged with the old rate
    if (outcome.code == kHintStored && cycle == state.rate_change_cycle) outcome.code = kHintDiscarded;
    if (outcome.code == kHintStored) {
      const uint64_t target = state.map_seq + uint16_t(hint.target_frame - state.map_frame);
      state.hints[{outcome.entry, target}] = {hint.alloc_id, hint.size};
    }
  }
  if (outcome.code >= 0) hint_event(outcome.code);
  hint_outcomes_.push_back(outcome);
}

// Sizes of the used calendar entries in one frame, checking and dropping the stored hints of it
std::vector<uint32_t> Model::calendar_sizes(int port, uint16_t frame, uint64_t cycle) {
  PortState& state = ports_[port];
  const Calendar& cal = state.cal;
  std::vector<uint32_t> sizes(cal.used.size());
  for (size_t i = 0; i < cal.used.size(); i++) {
    const CalUse& use = cal.used[i];
    sizes[i] = use.cls == CalClass::kLowLatency ? use.default_size : use.fixed_size;
  }
  for (auto it = state.hints.begin(); it != state.hints.end();) {
    if (it->first.second != state.map_seq) {
      ++it;
      continue;
    }
    const int entry = it->first.first;
    const uint16_t alloc_id = it->second.first;
    const uint16_t size = it->second.second;
    const CalUse* use = cal.find(entry);
    const bool good = use != nullptr && use->cls == CalClass::kLowLatency && use->alloc_id == alloc_id &&
                      use->max_size >= size;
    if (good) {
      sizes[use - cal.used.data()] = size;
    } else {
      hint_event(kHintStale);
      HintOutcome outcome;
      outcome.cycle = cycle;
      outcome.port = port;
      outcome.code = kHintStale;
      outcome.entry = entry;
      outcome.map_frame = frame;
      outcome.hint.type = kDescHint;
      outcome.hint.port = unsigned(port);
      outcome.hint.alloc_id = alloc_id;
      outcome.hint.target_frame = frame;
      outcome.hint.size = size;
      hint_outcomes_.push_back(outcome);
    }
    it = state.hints.erase(it);
  }
  return sizes;
}

void Model::advance(uint64_t cycle) {
  std::stable_sort(events_.begin(), events_.end(), [](const Event& a, const Event& b) {
    return a.cycle != b.cycle ? a.cycle < b.cycle : a.seq < b.seq;
  });
  while (!events_.empty() && events_.front().cycle < cycle) {
    const Event event = events_.front();
    events_.pop_front();
    apply_event(event);
  }
}

void Model::apply_event(const Event& event) {
  if (event.kind == kEventWrite) {
    write_view(ports_, tbl_sel_, tbl_data_, event.addr, event.data, true);
    if (event.addr >= 0x100 && (event.addr & 0xFF) == kPortFrameNum) {
      PortState& state = ports_[(event.addr >> 8) - 1];
      state.frame_load_pending = true;
      state.frame_load_cycle = event.cycle;
      state.frame_writes.push_back(event.cycle);
      if (state.frame_writes.size() > kFrameLoadHistory) state.frame_writes.pop_front();
    }
  } else if (event.kind == kEventRecord) {
    apply_record(event.port, event.beat, event.cycle);
  } else if (event.kind == kEventEqdPost) {
    post_eqd(event.port, event.data, event.cycle);
  } else if (event.kind == kEventHint) {
    apply_hint(event.beat, event.cycle);
  } else if (event.kind == kEventWake) {
    apply_wake(event.beat);
  } else if (event.kind == kEventRangeRefused) {
    count_range_refused(event.port);
  } else {
    PortState& state = ports_[event.port];
    auto it = state.pending_wb.find(event.addr);
    if (it == state.pending_wb.end()) return;
    apply_writeback(state.est[it->first], it->second, state.pending_epoch);
    state.pending_wb.erase(it);
  }
}

// Write-back timing
void Model::writeback_landed(int port, uint16_t index, uint64_t cycle) {
  Event event{cycle, seq_++, kEventWriteback, port, index, 0, 0};
  events_.push_back(event);
}

void Model::land_writebacks(int port) {
  PortState& state = ports_[port];
  for (const auto& pending : state.pending_wb) {
    apply_writeback(state.est[pending.first], pending.second, state.pending_epoch);
  }
  state.pending_wb.clear();
}

void Model::set_status(int port, int bit) { ports_[port].counters.status |= 1u << bit; }

void Model::count_range_refused(int port) {
  PortCounters& cnt = ports_[port].counters;
  cnt.range_refused = saturate_add(cnt.range_refused);
  cnt.range_refusals++;
  set_status(port, kStatusRangeRefused);
}

uint32_t Model::windowed_granted(const PortState& state, const EstEntry& entry, uint8_t frame) const {
  if (!state.cycle_seen || uint8_t(state.cycle_last - frame) >= 8) return 0;
  return entry.granted(frame);
}

// Queue the post of a delay update in cycle order among the queued events, which advance has sorted
void Model::queue_eqd_post(int port, uint32_t entry, uint64_t cycle) {
  const Event event{cycle, seq_++, kEventEqdPost, port, 0, entry, 0};
  const auto later = std::upper_bound(events_.begin(), events_.end(), event, [](const Event& a, const Event& b) {
    return a.cycle != b.cycle ? a.cycle < b.cycle : a.seq < b.seq;
  });
  events_.insert(later, event);
}

void Model::apply_record(int port, uint64_t beat, uint64_t cycle) {
  PortState& state = ports_[port];
  PortCounters& cnt = state.counters;
  const unsigned type = unsigned(beat >> 60);
  if (type == kDescRanging) {
    apply_ranging(port, beat, cycle);
    return;
  }
  if (type != kDescRecord) {
    cnt.bad_type = saturate_add(cnt.bad_type);
    set_status(port, kStatusBadType);
    return;
  }
  const bool report = (beat >> 58) & 1;
  const unsigned gen = (beat >> 54) & 0xF;
  const unsigned index = (beat >> 44) & 0x3FF;
  const uint8_t frame = (beat >> 36) & 0xFF;
  const uint32_t occ = (beat >> 16) & 0xFFFFF;
  const uint32_t used = beat & 0xFFFF;

  // Check the tag
  if (state.active.rate == 0 || index >= unsigned(num_allocs_) || !state.est[index].sla.valid ||
      state.est[index].gen != gen) {
    cnt.bad_tag = saturate_add(cnt.bad_tag);
    set_status(port, kStatusBadTag);
    return;
  }
  EstEntry& entry = state.est[index];

  // Take the snapshot copy
  if (entry.snap_epoch != state.epoch) {
    entry.snap = entry.live;
    entry.snap_epoch = state.epoch;
  }

  // Take a newer report
  if (report && (!entry.live.rep_valid || uint8_t(frame - entry.live.rep_frame) < 128)) {
    entry.live.occ = occ;
    entry.live.rep_frame = frame;
    entry.live.rep_valid = true;
  }

  // Update the traffic estimate, reading the history only inside the window of the newest cycle
  const uint32_t h = windowed_granted(state, entry, frame);
  const uint64_t tm = entry.live.tm;
  const uint64_t t1 = tm - (tm >> 3) + 2ull * used;
  const bool full = h > 0 && used >= h;
  const uint64_t t2 = full ? t1 + (t1 >> 2) + 16 : t1;

  // Count a record that the old history would have judged otherwise
  auto prior = state.prior_hist.find(uint16_t(index));
  if (prior != state.prior_hist.end()) {
    EstEntry old;
    old.hist = prior->second.first;
    old.hist_last = prior->second.second;
    const uint32_t h_old = windowed_granted(state, old, frame);
    if ((h_old > 0 && used >= h_old) != full) state.history_races++;
  }
  entry.live.tm = uint32_t(std::min<uint64_t>(t2, (1u << 24) - 1));
  cnt.records_applied++;
}

// Commit at a boundary, checked against the calendar that the shadow state gives
int Model::commit(int port, uint64_t cycle, bool window_open) {
  PortState& state = ports_[port];
  if (!state.commit_pending) return 0;

  // Hold the commit for a cycle while a window of the last cycle runs into this one
  if (window_open) {
    state.last_reason = kRefuseWindowOpen;
    return 2;
  }
  state.commit_pending = false;
  const Calendar check = build_calendar(state.shadow, state.cal_shadow, state.sla_shadow, state.onu_shadow, {});
  const uint8_t reason = calendar_refusal(check, state.shadow);
  if (reason != 0) {
    state.last_refused = true;
    state.last_reason = reason;
    state.counters.refused = saturate_add(state.counters.refused);
    set_status(port, kStatusRefused);
    return -1;
  }
  // Keep the reason of the last refusal, which COMMIT reports apart from the last outcome
  state.last_refused = false;
  state.prev_on = state.active.rate != 0;

  // Discard every stored hint at a change of the rate, off and on included
  if (state.shadow.rate != state.active.rate) {
    state.hints.clear();
    state.rate_change_cycle = cycle;
  }
  state.active = state.shadow;
  for (int i = 0; i < num_allocs_; i++) {
    if (!state.sla_mark[i]) continue;
    state.sla_mark[i] = false;
    EstEntry& entry = state.est[i];
    const SlaEntry old = entry.sla;
    entry.sla = state.sla_shadow[i];
    entry.recip = recip_of(entry.sla.weight);
    if (old.valid != entry.sla.valid || old.alloc_id != entry.sla.alloc_id) {
      entry.gen = (entry.gen + 1) & 0xF;
      entry.live = DemandState();
      entry.snap = DemandState();
      entry.hist.fill(0);
      entry.hist_last = 0;
      entry.credit = 0;
      entry.poll_pending = false;
      entry.snap_epoch = state.epoch;
      entry.last_grant_epoch = state.epoch;
    }
  }
  for (int i = 0; i < num_onus_; i++) {
    if (!state.onu_mark[i]) continue;
    state.onu_mark[i] = false;
    const bool was_valid = state.onu[i].valid;
    state.onu[i] = state.onu_shadow[i];

    // Wake an ONU that the copy takes out of service, keeping a wake request to be dropped
    if (was_valid && !state.onu[i].valid) {
      const bool wake = state.pwr[i].wake;
      state.pwr[i] = PwrOnu();
      state.pwr[i].wake = wake;
    }
  }
  state.counters.commits++;

  // Take the calendar with the generations after the copy
  std::vector<uint8_t> gens(num_allocs_);
  for (int i = 0; i < num_allocs_; i++) gens[i] = state.est[i].gen;
  state.prev_cal = state.cal;
  state.cal = build_calendar(state.active, state.cal_shadow, state.sla_shadow, state.onu_shadow, gens);
  state.cal_cycle = cycle;
  return 1;
}

// Poll sweep
void Model::sweep(int port, uint16_t map_frame) {
  PortState& state = ports_[port];
  const unsigned interval = state.active.poll_interval_log2;
  const uint32_t visits = std::max(1u, unsigned(num_allocs_) >> interval);
  for (uint32_t v = 0; v < visits; v++) {
    EstEntry& entry = state.est[(state.sweep + v) % unsigned(num_allocs_)];

    // Refresh the snapshot copy
    if (entry.snap_epoch != state.epoch) {
      entry.snap = entry.live;
      entry.snap_epoch = state.epoch;
    }

    // Mark a due poll
    const uint16_t age = uint16_t(state.epoch - entry.last_grant_epoch);
    if (entry.sla.valid && entry.sla.timing == 0 && entry.sla.onu < num_onus_ &&
        state.onu[entry.sla.onu].valid && !state.pwr[entry.sla.onu].sleeping() &&
        (entry.poll_pending || age >= (1u << interval))) {
      entry.poll_pending = true;
    }

    // Keep the last grant epoch within 128 snapshots
    if (age >= 128) entry.last_grant_epoch = uint16_t(state.epoch - 128);

    // Drop a live report that no longer counts
    const uint8_t report_age = uint8_t(uint8_t(map_frame) - entry.live.rep_frame);
    if (entry.sla.valid && entry.live.rep_valid && report_age > state.active.stale_limit) {
      entry.live.rep_valid = false;
    }
  }
  state.sweep = (state.sweep + visits) % unsigned(num_allocs_);
}

// Demand of one entry
ItemParts Model::entry_parts(int port, int index, uint16_t first_frame, uint32_t& demand) const {
  const PortState& state = ports_[port];
  const EstEntry& entry = state.est[index];
  const PortCfg& cfg = state.active;
  demand = 0;
  if (!entry.sla.valid || entry.sla.timing != 0) return ItemParts();
  if (entry.sla.onu >= num_onus_ || !state.onu[entry.sla.onu].valid) return ItemParts();
  if (state.pwr[entry.sla.onu].sleeping() || entry.sla.onu == state.ranged_onu) return ItemParts();
  const DemandState& copy = entry.snap_epoch == state.epoch ? entry.snap : entry.live;
  uint64_t d = 0;
  if (entry.sla.est_mode == 0) {
    const uint8_t age = uint8_t(uint8_t(first_frame) - copy.rep_frame);
    if (copy.rep_valid && age <= cfg.stale_limit) {
      const int64_t left = int64_t(copy.occ) - entry.inflight(copy.rep_frame);
      d = left > 0 ? uint64_t(left) : 0;
    }
  } else {
    d = uint64_t(copy.tm >> 4) * cfg.frames();
  }
  demand = uint32_t(std::min<uint64_t>(d, (1u << 19) - 1));
  return item_parts(demand, entry.sla, entry.poll_pending, cfg.poll_size);
}

// Allocation job, packing and write-back of one boundary
void Model::run_job(int port, uint64_t cycle, uint16_t first_frame) {
  PortState& state = ports_[port];
  JobTrace& trace = state.last_job;
  trace = JobTrace();
  trace.valid = true;
  trace.cycle = cycle;
  trace.epoch = state.epoch;
  trace.k = state.boundaries - 1;
  trace.first_frame = first_frame;

  // Gather every entry
  std::vector<GatherItem> items;
  for (int i = 0; i < num_allocs_; i++) {
    uint32_t demand = 0;
    const ItemParts parts = entry_parts(port, i, first_frame, demand);
    if (!parts.is_work()) continue;
    const EstEntry& entry = state.est[i];
    GatherItem item;
    item.index = uint16_t(i);
    item.gen = entry.gen;
    item.onu = entry.sla.onu;
    item.profile = state.onu[entry.sla.onu].profile;
    item.fixed = entry.sla.fixed;
    item.assured = entry.sla.assured;
    item.maximum = entry.sla.maximum;
    item.elig = entry.sla.elig;
    item.weight = entry.sla.weight;
    item.recip = entry.recip;
    item.demand = demand;
    item.credit = entry.credit;
    item.poll_pending = entry.poll_pending;
    items.push_back(item);
  }
  worklist_order(items, num_allocs_, trace.k, trace.lane0, trace.lane1);

  // Allocate
  JobParams job;
  job.cfg = state.active;
  job.dyn_start = state.dyn_start;
  trace.dyn_start = state.dyn_start;
  trace.alloc = alloc_job(trace.lane0, trace.lane1, job);
  JobUndo& undo = state.undo;
  undo = JobUndo();
  undo.valid = true;
  const uint32_t status_before = state.counters.status;
  undo.overcommit = trace.alloc.summary.overcommit;
  if (trace.alloc.summary.overcommit) {
    state.counters.overcommit = saturate_add(state.counters.overcommit);
    set_status(port, kStatusOvercommit);
  }

  // Pack and write back
  PackParams pk;
  pk.cfg = state.active;
  pk.dyn_start = state.dyn_start;
  pk.first_frame = first_frame;
  pk.k = trace.k;
  pk.num_onus = num_onus_;
  trace.pack = pack(trace.alloc.records, pk);
  for (size_t i = 0; i < trace.pack.shortened.size(); i++) {
    state.counters.shortened = saturate_add(state.counters.shortened);
  }
  if (!trace.pack.shortened.empty()) set_status(port, kStatusShortened);
  undo.shortened = trace.pack.shortened.size();
  undo.status_set = state.counters.status & ~status_before;
  state.pending_epoch = state.epoch;
  for (const HistWb& wb : trace.pack.writebacks) {
    const EstEntry& before = state.est[wb.index];
    undo.entries.push_back(
        {wb.index, before.hist, before.hist_last, before.credit, before.last_grant_epoch, before.poll_pending});
    if (report_writebacks_) {
      state.pending_wb[wb.index] = wb;
      continue;
    }
    EstEntry& entry = state.est[wb.index];
    state.prior_hist[wb.index] = {entry.hist, entry.hist_last};
    apply_writeback(entry, wb, state.epoch);
  }
  state.cycle_pack = trace.pack;
}

// Skipped job
bool Model::skip_job(int port) {
  PortState& state = ports_[port];
  JobUndo& undo = state.undo;
  if (!undo.valid) return false;
  undo.valid = false;

  // Drop the write-backs and put back the fields that they wrote
  state.pending_wb.clear();
  for (const EntryBefore& before : undo.entries) {
    EstEntry& entry = state.est[before.index];
    entry.hist = before.hist;
    entry.hist_last = before.hist_last;
    entry.credit = before.credit;
    entry.last_grant_epoch = before.last_grant_epoch;
    entry.poll_pending = before.poll_pending;
    state.prior_hist.erase(before.index);
  }

  // Take back the counts of the fill and the packing
  PortCounters& cnt = state.counters;
  if (undo.overcommit && cnt.overcommit > 0) cnt.overcommit--;
  cnt.shortened -= std::min(cnt.shortened, undo.shortened);
  cnt.status &= ~undo.status_set;

  // Keep the woken state of ONUs whose grants were never sent
  for (uint8_t onu : undo.woken_ended) state.pwr[onu].woken = true;
  state.cycle_pack = PackResult();
  state.skipped_jobs++;
  return true;
}

// Snapshot
SnapInfo Model::snapshot(int port, uint64_t cycle, uint16_t map_frame) {
  advance(cycle);
  PortState& state = ports_[port];
  SnapInfo info;

  // Land the last job's write-backs
  land_writebacks(port);
  state.prior_hist.clear();

  // Close the epoch
  state.epoch++;
  info.epoch = state.epoch;
  state.map_frame = map_frame;
  state.map_seq++;

  // Count down to the boundary
  if (state.frames_left == 0) {
    info.boundary = true;
    const int applied = commit(port, cycle, state.carry > 0);
    info.commit_held = applied == 2;
    info.commit_applied = applied == 1;
    info.commit_refused = applied < 0;
    state.frames_left = uint32_t(state.active.frames() - 1);
    state.boundaries++;
    state.frame_index = 0;
    state.cycle_seen = true;
    state.cycle_last = uint8_t(map_frame + state.active.frames() - 1);
  } else {
    state.frames_left--;
    state.frame_index++;
  }
  info.job_number = state.boundaries - 1;
  info.frame_index = state.frame_index;

  // Settle the power states, then plan the report regions of a new cycle
  if (state.active.rate != 0) settle_power(port, info.boundary);
  for (PwrOnu& pwr : state.pwr) pwr.woken_settled = pwr.woken;
  if (info.boundary) {
    state.cycle_first = map_frame;
    plan_reports(port, state.carry);
    open_windows(port, cycle);
  }

  // Sweep, then run the job
  sweep(port, map_frame);
  if (info.boundary) {
    state.undo = JobUndo();
    state.cycle_has_job = state.active.rate != 0;
    if (state.cycle_has_job) run_job(port, cycle, map_frame);
    info.job = state.cycle_has_job;
  }

  // Assemble the map
  if (state.cycle_has_job && state.frame_index < kMaxCycleFrames) {
    state.maps.push_back(assemble(port, map_frame, cycle));
    if (state.maps.size() > kMaxMaps) state.maps.pop_front();
    info.map = true;
  }

  // Forget hints of frames at or before this one that no map used
  for (auto it = state.hints.begin(); it != state.hints.end();) {
    it = it->first.second <= state.map_seq ? state.hints.erase(it) : std::next(it);
  }
  return info;
}

std::vector<uint64_t> Model::expected_map(int port, uint16_t frame) const {
  const std::deque<MapEntry>& maps = ports_[port].maps;
  for (auto it = maps.rbegin(); it != maps.rend(); ++it) {
    if (it->frame == frame) return it->beats;
  }
  return {};
}

MapInfo Model::map_info(int port, uint16_t frame) const {
  const std::deque<MapEntry>& maps = ports_[port].maps;
  for (auto it = maps.rbegin(); it != maps.rend(); ++it) {
    if (it->frame == frame) return it->info;
  }
  return MapInfo();
}

uint64_t Model::woken_count(int port) const {
  uint64_t count = 0;
  for (const PwrOnu& pwr : ports_[port].pwr) count += pwr.woken;
  return count;
}

uint64_t Model::sleeping_count(int port) const {
  uint64_t count = 0;
  for (const PwrOnu& pwr : ports_[port].pwr) count += pwr.sleeping();
  return count;
}

// Settle the power state of every ONU at a snapshot: wakes, commands at a boundary, then timers
void Model::settle_power(int port, bool boundary) {
  PortState& state = ports_[port];
  for (int i = 0; i < kMaxOnus; i++) {
    PwrOnu& pwr = state.pwr[i];
    const bool provisioned = i < num_onus_ && state.onu[i].valid;

    // Wake
    const bool wake = pwr.wake;
    pwr.wake = false;
    if (wake && !provisioned) wake_event(kGlobalWakeDrop);
    if ((wake && provisioned) || pwr.cmd == kPwrAwake) {
      if (pwr.sleeping()) pwr.woken = true;
      pwr.state = kPwrAwake;
      pwr.aware = false;
      pwr.left = 0;
      pwr.cmd = -1;
    }
    if (i >= num_onus_) continue;

    // Commands
    if (boundary && pwr.cmd > 0) {
      if (provisioned) {
        pwr.state = uint8_t(pwr.cmd);
        pwr.aware = false;
        pwr.left = phase_length(state.onu[i], pwr.state, false);
        pwr.woken = false;
        pwr.cmd = -1;
        continue;
      }
      pwr.cmd = -1;
    }

    // Timers
    step_timer(pwr, state.onu[i]);
  }
}

// Plan the report region of every frame of the new cycle
void Model::plan_reports(int port, uint32_t carry) {
  PortState& state = ports_[port];
  const PortCfg& cfg = state.active;
  const int frames = cfg.frames();
  const int64_t frame_len = cfg.frame_words();
  std::vector<PwrOnu> ahead(state.pwr.begin(), state.pwr.begin() + num_onus_);
  const uint32_t first_base = std::max(state.cal.region, carry);
  state.dyn_start.fill(uint16_t(state.cal.region));
  state.dyn_start[0] = uint16_t(first_base);
  for (int k = 0; k < kMaxCycleFrames; k++) state.plan[k].clear();
  for (int k = 0; k < frames && cfg.report_words != 0 && cfg.rate != 0; k++) {
    if (k > 0) {
      for (int i = 0; i < num_onus_; i++) step_timer(ahead[i], state.onu[i]);
    }
    int64_t pos = k == 0 ? first_base : state.cal.region;
    for (int i = 0; i < num_onus_; i++) {
      const OnuEntry& onu = state.onu[i];
      if (!onu.valid || !(ahead[i].woken || (ahead[i].sleeping() && ahead[i].aware))) continue;
      const Profile& prof = cfg.profile[onu.profile];
      const int64_t slot = int64_t(prof.guard) + prof.preamble + wire_words(cfg.report_words, prof.fec);

      // Leave out a slot past the frame end, and go on to the later ONUs
      if (pos + slot > frame_len) continue;
      state.plan[k].push_back({uint8_t(i), uint32_t(pos)});
      pos += slot;
    }
    state.dyn_start[k] = uint16_t(pos);
  }
}

// Take trimmed words off the history slot of a frame of the cycle, or off a write-back still to land
void Model::trim_history(int port, uint16_t index, int frame_index, uint32_t words) {
  PortState& state = ports_[port];
  auto pending = state.pending_wb.find(index);
  if (pending != state.pending_wb.end()) {
    pending->second.packed_words[frame_index] = uint16_t(pending->second.packed_words[frame_index] - words);
    return;
  }
  EstEntry& entry = state.est[index];
  const uint8_t frame = uint8_t(state.cycle_first + frame_index);
  if (uint8_t(entry.hist_last - frame) < 8) entry.hist[frame % 8] = uint16_t(entry.hist[frame % 8] - words);
}

// Calendar grants of awake ONUs, report grants, then the trimmed and shifted dynamic grants
Model::MapEntry Model::assemble(int port, uint16_t map_frame, uint64_t cycle) {
  PortState& state = ports_[port];
  const PortCfg& cfg = state.active;
  const int k = state.frame_index;
  MapEntry entry;
  entry.frame = map_frame;
  MapInfo& info = entry.info;
  info.frame = map_frame;
  info.power.assign(num_onus_, kClassAwake);
  for (int i = 0; i < num_onus_; i++) info.power[i] = state.pwr[i].power_class();
  info.dyn_start = state.dyn_start[k];
  info.cal_region = state.cal.region;

  // Keep the calendar grants of awake ONUs. A ranged ONU holds no calendar entry.
  const int ranged = k == state.ranged_frame ? state.ranged_onu : -1;
  const std::vector<uint32_t> sizes = calendar_sizes(port, map_frame, cycle);
  info.cal_sizes = sizes;
  std::vector<GrantDesc> grants;
  std::vector<bool> burst(num_onus_, false);
  for (const GrantDesc& grant : calendar_grants(state.cal, cfg, map_frame, sizes)) {
    if (state.pwr[grant.onu].sleeping()) continue;
    grants.push_back(grant);
    burst[grant.onu] = true;
  }
  const std::vector<GrantDesc>& dynamic = state.cycle_pack.frame_grants[k];
  const std::vector<GrantOrigin>& origins = state.cycle_pack.frame_origins[k];
  std::vector<uint8_t> elig(dynamic.size());
  for (size_t i = 0; i < dynamic.size(); i++) {
    burst[dynamic[i].onu] = true;
    elig[i] = state.est[origins[i].index].sla.elig;
  }

  // List the report grants that the frame wants
  std::vector<ReportWant> wants;
  size_t planned = 0;
  for (int i = 0; i < num_onus_ && cfg.report_words != 0; i++) {
    const PwrOnu& pwr = state.pwr[i];
    const OnuEntry& onu = state.onu[i];
    if (!onu.valid || i == ranged) continue;
    if (!(pwr.power_class() == kClassAware || (pwr.woken && !burst[i]))) continue;
    ReportWant want;
    want.onu = uint8_t(i);
    want.profile = onu.profile;
    want.tag = uint16_t((uint32_t(state.est[onu.report_alloc].gen) << 10) | onu.report_alloc);
    while (planned < state.plan[k].size() && state.plan[k][planned].first < i) planned++;
    if (planned < state.plan[k].size() && state.plan[k][planned].first == i) {
      want.planned_start = int64_t(state.plan[k][planned].second) + cfg.overhead(onu.profile);
    }
    wants.push_back(want);
  }

  // Place them, trim the dynamic grants and take the trims off the history
  const FrameAssembly done = assemble_reports(cfg, state.dyn_start[k], wants, dynamic, origins, elig);
  // Put the window grant after the report grants that start before it, keeping the start order
  std::vector<GrantDesc> middle = done.report;
  info.window = state.windows[k];
  if (info.window.valid) {
    const GrantDesc window = window_grant(cfg, info.window);
    if (info.window.ranging) state.range_flag[info.window.onu] = int(uint8_t(map_frame));
    auto at = std::find_if(middle.begin(), middle.end(), [&](const GrantDesc& g) { return g.start > window.start; });
    middle.insert(at, window);
  }
  grants.insert(grants.end(), middle.begin(), middle.end());
  grants.insert(grants.end(), done.dynamic.begin(), done.dynamic.end());
  for (size_t i = 0; i < dynamic.size(); i++) {
    if (done.trim[i] == 0) continue;
    trim_history(port, origins[i].index, k, done.trim[i]);
    info.trims[dynamic[i].tag] += done.trim[i];
  }
  info.report_grants = uint32_t(done.report.size());
  info.extra_words = done.extra_words;
  info.refused_reports = uint32_t(done.refused.size());

  // End the woken state of ONUs with a calendar or dynamic grant
  for (int i = 0; i < num_onus_; i++) {
    if (burst[i] && state.pwr[i].woken) state.undo.woken_ended.push_back(uint8_t(i));
    if (burst[i]) state.pwr[i].woken = false;
  }

  entry.beats.push_back(encode_map_header(port, map_frame, uint16_t(grants.size())));
  for (const GrantDesc& grant : grants) entry.beats.push_back(grant.encode());
  return entry;
}

bool Model::has_map(int port, uint16_t frame) const {
  const std::deque<MapEntry>& maps = ports_[port].maps;
  for (const MapEntry& entry : maps) {
    if (entry.frame == frame) return true;
  }
  return false;
}

}  // namespace gd
