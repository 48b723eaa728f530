// Committed table versions of every port

#include "tb_versions.h"

#include "tb_report.h"

namespace tb {

bool TableVersion::cal_used(int entry) const {
  const gd::CalEntry& c = cal[entry];
  if (!c.valid || c.alloc >= kAllocs) return false;
  const gd::SlaEntry& s = sla[c.alloc];
  if (!s.valid || (s.timing != 1 && s.timing != 2)) return false;
  return onu[s.onu].valid && onu[s.onu].calendar;
}

VersionTracker::VersionTracker() { reset(); }

void VersionTracker::reset() {
  for (int p = 0; p < kPorts; ++p) {
    PortShadow& port = ports_[p];
    port = PortShadow();
    port.sla.assign(kAllocIndices, gd::SlaEntry());
    port.sla_mark.assign(kAllocIndices, false);
    port.onu.assign(kOnuIds, gd::OnuEntry());
    port.onu_mark.assign(kOnuIds, false);
    port.cal.assign(kCalEntries, gd::CalEntry());
    auto first = std::make_shared<TableVersion>();
    first->port = p;
    first->sla = port.sla;
    first->gen.assign(kAllocIndices, 0);
    first->onu = port.onu;
    first->cal = port.cal;
    port.active = first;
  }
  queue_.clear();
  select_ = 0;
  data_.fill(0);
}

void VersionTracker::write(uint16_t addr, uint32_t data, uint8_t strb, uint8_t resp, uint64_t resp_cycle) {
  if (resp != kRespOkay || strb != 0xF) return;
  queue_.push_back({addr, data, resp_cycle});
}

void VersionTracker::apply_write(const Write& write) {
  const uint16_t addr = write.addr;
  const uint32_t data = write.data;

  // Table window
  if (addr == kRegTblSel) {
    select_ = data;
    return;
  }
  if (addr >= kRegTblData0 && addr < kRegTblData0 + 16) {
    data_[(addr - kRegTblData0) >> 2] = data;
    return;
  }
  if (addr == kRegTblCmd) {
    const int table = static_cast<int>(select_ & 0xF);
    const int port = static_cast<int>((select_ >> 8) & 3);
    const int index = static_cast<int>((select_ >> 16) & 0x3FF);
    if (port >= kPorts) return;
    PortShadow& shadow = ports_[port];
    if (data == 2) {
      if (table == 0) {
        shadow.sla[index] = gd::SlaEntry::decode(data_.data());
        shadow.sla_mark[index] = true;
      } else if (table == 1) {
        shadow.onu[index] = gd::OnuEntry::decode(data_.data());
        shadow.onu_mark[index] = true;
      } else if (table == 2) {
        shadow.cal[index] = gd::CalEntry::decode(data_.data());
      }
    } else if (data == 1) {
      if (table == 0) shadow.sla[index].encode(data_.data());
      if (table == 1) shadow.onu[index].encode(data_.data());
      if (table == 2) shadow.cal[index].encode(data_.data());
    }
    return;
  }
  if (addr < 0x100 || addr >= 0x100 + 0x100 * kPorts) return;

  // Shadow port registers and the commit request
  PortShadow& shadow = ports_[(addr - 0x100) >> 8];
  gd::PortCfg& cfg = shadow.cfg;
  const uint16_t offset = addr & 0xFF;
  if (offset == kPortCtrl) {
    cfg.rate = static_cast<uint8_t>(data & 3);
    cfg.cycle_len = static_cast<uint8_t>((data >> 4) & 3);
  } else if (offset == kPortCommit) {
    if (data & 1) shadow.commit = true;
  } else if (offset == kPortSnapshot) {
    cfg.snapshot_offset = static_cast<uint16_t>(data);
  } else if (offset >= kPortProfile0 && offset < kPortProfile0 + 12) {
    gd::Profile& prof = cfg.profile[(offset - kPortProfile0) >> 2];
    prof.guard = static_cast<uint8_t>(data);
    prof.preamble = static_cast<uint8_t>(data >> 8);
    prof.fec = ((data >> 16) & 1) != 0;
  } else if (offset == kPortPoll) {
    cfg.poll_interval_log2 = static_cast<uint8_t>(data & 0xF);
    cfg.poll_size = static_cast<uint8_t>(data >> 8);
  } else if (offset == kPortStale) {
    cfg.stale_limit = static_cast<uint8_t>(data & 0xF);
  }
}

// Copy the marked entries and the whole calendar into a new version
VersionPtr VersionTracker::take_version(int port, uint64_t cycle) {
  PortShadow& shadow = ports_[port];
  const TableVersion& old = *shadow.active;
  auto next = std::make_shared<TableVersion>(old);
  next->port = port;
  next->number = ++shadow.applied;
  next->boundary_cycle = cycle;
  next->cfg = shadow.cfg;
  for (int i = 0; i < kAllocs; ++i) {
    if (!shadow.sla_mark[i]) continue;
    shadow.sla_mark[i] = false;
    const gd::SlaEntry& now = shadow.sla[i];
    if (now.valid != old.sla[i].valid || now.alloc_id != old.sla[i].alloc_id) {
      next->gen[i] = static_cast<uint8_t>((old.gen[i] + 1) & 0xF);
    }
    next->sla[i] = now;
  }
  for (int i = 0; i < kOnus; ++i) {
    if (!shadow.onu_mark[i]) continue;
    shadow.onu_mark[i] = false;
    next->onu[i] = shadow.onu[i];
  }
  next->cal = shadow.cal;

  // Place the calendar slots in ascending ONU order
  std::map<uint32_t, uint32_t> words;
  for (int e = 0; e < kCalEntries; ++e) {
    if (!next->cal_used(e)) continue;
    const gd::CalEntry& c = next->cal[e];
    const gd::SlaEntry& s = next->sla[c.alloc];
    const gd::Profile& prof = next->cfg.profile[next->onu[s.onu].profile];
    const uint32_t largest = s.timing == 1 ? c.fixed_size : c.max_size;
    auto it = words.find(s.onu);
    if (it == words.end()) it = words.emplace(s.onu, prof.guard + prof.preamble).first;
    it->second += wire_words(largest, prof.fec);
  }
  next->slots.clear();
  uint32_t anchor = 0;
  for (const auto& slot : words) {
    next->slots[slot.first] = {anchor, slot.second};
    anchor += slot.second;
  }
  next->region = anchor;
  return next;
}

VersionPtr VersionTracker::snapshot(int port, uint64_t cycle, uint16_t map_frame, bool boundary,
                                    bool model_applied, bool model_refused, bool model_held) {
  // Writes of earlier cycles are in the shadow state, later ones wait
  while (!queue_.empty() && queue_.front().cycle < cycle) {
    apply_write(queue_.front());
    queue_.pop_front();
  }

  PortShadow& shadow = ports_[port];
  const bool expected_boundary = shadow.frames_left == 0;
  if (expected_boundary != boundary) {
    rep().error("port %d: snapshot of frame %u is %sa boundary by the committed cycle lengths, but "
                "%sone in the timer", port, map_frame, expected_boundary ? "" : "not ",
                boundary ? "" : "not ");
  }
  if (!expected_boundary) {
    --shadow.frames_left;
    return shadow.active;
  }

  // Keep a commit that a window holds for the next boundary
  if (shadow.commit && model_held) {
    shadow.frames_left = static_cast<uint32_t>(shadow.active->cfg.frames() - 1);
    return shadow.active;
  }

  // Apply the pending commit unless the model refuses it
  if (shadow.commit != (model_applied || model_refused)) {
    rep().error("port %d: boundary of frame %u %s a pending commit, the model %s one", port, map_frame,
                shadow.commit ? "has" : "has no", model_applied || model_refused ? "took" : "took no");
  }
  if (shadow.commit && !model_refused) {
    shadow.active = take_version(port, cycle);
  }
  shadow.commit = false;
  shadow.frames_left = static_cast<uint32_t>(shadow.active->cfg.frames() - 1);
  return shadow.active;
}

}  // namespace tb
