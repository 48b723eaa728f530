// Calendar and hint rules

#include <algorithm>

#include "gd_model.h"

namespace gd {

namespace {

constexpr uint32_t kJitterLimit = 256;
constexpr uint16_t kHintHorizon = 16;
constexpr uint16_t kHintLateFrom = 0x8000;

int class_rank(const CalUse& use) {
  return use.cls == CalClass::kConstant ? 0 : use.cls == CalClass::kPeriodic ? 1 : 2;
}

}  // namespace

bool CalUse::due(uint16_t frame) const {
  if (cls == CalClass::kLowLatency) return true;
  return (frame & ((1u << interval) - 1)) == phase;
}

const CalUse* Calendar::find(int entry) const {
  for (const CalUse& use : used) {
    if (use.entry == entry) return &use;
  }
  return nullptr;
}

const CalUse* Calendar::low_latency(uint16_t alloc_id) const {
  for (const CalUse& use : used) {
    if (use.cls == CalClass::kLowLatency && use.alloc_id == alloc_id) return &use;
  }
  return nullptr;
}

bool Calendar::holds(int onu) const {
  for (const CalUse& use : used) {
    if (use.onu == onu) return true;
  }
  return false;
}

Calendar build_calendar(const PortCfg& cfg, const std::vector<CalEntry>& cal,
                        const std::vector<SlaEntry>& sla, const std::vector<OnuEntry>& onu,
                        const std::vector<uint8_t>& gens) {
  Calendar result;

  // Pick the used entries and their classes
  for (size_t e = 0; e < cal.size(); e++) {
    const CalEntry& entry = cal[e];
    if (!entry.valid || entry.alloc >= sla.size()) continue;
    const SlaEntry& alloc = sla[entry.alloc];
    if (!alloc.valid || (alloc.timing != 1 && alloc.timing != 2)) continue;
    if (alloc.onu >= onu.size() || !onu[alloc.onu].valid || !onu[alloc.onu].calendar) continue;
    CalUse use;
    use.entry = int(e);
    use.alloc = entry.alloc;
    use.gen = entry.alloc < gens.size() ? gens[entry.alloc] : 0;
    use.alloc_id = alloc.alloc_id;
    use.onu = alloc.onu;
    use.profile = onu[alloc.onu].profile;
    use.interval = entry.interval;
    use.phase = entry.phase;
    use.fixed_size = entry.fixed_size;
    use.default_size = entry.default_size;
    use.max_size = entry.max_size;
    if (alloc.timing == 2) {
      use.cls = CalClass::kLowLatency;
      use.largest = entry.max_size;
    } else {
      use.cls = entry.interval == 0 ? CalClass::kConstant : CalClass::kPeriodic;
      use.largest = entry.fixed_size;
    }
    result.used.push_back(use);
  }

  // Group by ONU in ascending order, entries in slot order
  std::vector<int> order(result.used.size());
  for (size_t i = 0; i < order.size(); i++) order[i] = int(i);
  std::stable_sort(order.begin(), order.end(), [&](int a, int b) {
    const CalUse& x = result.used[a];
    const CalUse& y = result.used[b];
    if (x.onu != y.onu) return x.onu < y.onu;
    if (class_rank(x) != class_rank(y)) return class_rank(x) < class_rank(y);
    if (x.cls == CalClass::kPeriodic && x.interval != y.interval) return x.interval < y.interval;
    return x.entry < y.entry;
  });

  // Size the slots and place the anchors
  uint32_t anchor = 0;
  for (int i : order) {
    const CalUse& use = result.used[i];
    if (result.slots.empty() || result.slots.back().onu != use.onu) {
      CalSlot slot;
      slot.onu = use.onu;
      slot.profile = use.profile;
      slot.anchor = anchor;
      slot.size = cfg.overhead(use.profile);
      result.slots.push_back(slot);
      anchor += slot.size;
    }
    const uint32_t wire = wire_words(use.largest, cfg.profile[use.profile].fec);
    result.slots.back().size += wire;
    result.slots.back().order.push_back(i);
    anchor += wire;
  }
  result.region = anchor;
  return result;
}

uint8_t calendar_refusal(const Calendar& calendar, const PortCfg& cfg) {
  // Check the region against the frame of the committed rate
  if (cfg.rate != 0 && calendar.region > cfg.frame_words()) return kRefuseRegionFit;

  // Check the periodic entries ahead of each periodic entry
  for (const CalSlot& slot : calendar.slots) {
    uint32_t ahead = 0;
    for (int i : slot.order) {
      const CalUse& use = calendar.used[i];
      if (use.cls != CalClass::kPeriodic) continue;
      if (ahead > kJitterLimit) return kRefuseFixedJitter;
      ahead += std::min<uint32_t>(wire_words(use.largest, cfg.profile[use.profile].fec),
                                  kJitterLimit + 1);
    }
  }
  return 0;
}

std::vector<GrantDesc> calendar_grants(const Calendar& calendar, const PortCfg& cfg, uint16_t frame,
                                       const std::vector<uint32_t>& sizes) {
  std::vector<GrantDesc> grants;
  for (const CalSlot& slot : calendar.slots) {
    const bool fec = cfg.profile[slot.profile].fec;
    uint32_t cur = slot.anchor + cfg.overhead(slot.profile);
    bool first = true;
    for (int i : slot.order) {
      const CalUse& use = calendar.used[i];
      if (!use.due(frame) || sizes[i] == 0) continue;
      GrantDesc grant;
      grant.kind = 1;
      grant.profile = slot.profile;
      grant.burst_first = first;
      grant.report_request = false;
      grant.tag = uint16_t((uint32_t(use.gen) << 10) | use.alloc);
      grant.onu = slot.onu;
      grant.start = uint16_t(cur);
      grant.size = uint16_t(sizes[i]);
      grants.push_back(grant);
      cur += wire_words(sizes[i], fec);
      first = false;
    }
  }
  return grants;
}

HintFields HintFields::decode(uint64_t beat) {
  HintFields hint;
  hint.type = unsigned(beat >> 60) & 0xF;
  hint.port = unsigned(beat >> 58) & 3;
  hint.alloc_id = uint16_t((beat >> 42) & 0x3FFF);
  hint.target_frame = uint16_t(beat >> 16);
  hint.size = uint16_t(beat);
  return hint;
}

uint64_t HintFields::encode(unsigned port, uint16_t alloc_id, uint16_t target_frame, uint16_t size) {
  return (uint64_t(kDescHint) << 60) | (uint64_t(port & 3) << 58) | (uint64_t(alloc_id & 0x3FFF) << 42) |
         (uint64_t(target_frame) << 16) | size;
}

int judge_hint(const HintFields& hint, int num_ports, bool port_on, const Calendar& calendar,
               uint16_t map_frame, int& entry) {
  entry = -1;
  if (hint.type != kDescHint || int(hint.port) >= num_ports) return kHintType;
  const CalUse* use = port_on ? calendar.low_latency(hint.alloc_id) : nullptr;
  if (use == nullptr) return kHintUnknown;
  const uint16_t d = uint16_t(hint.target_frame - map_frame);
  if (d == 0 || d >= kHintLateFrom) return kHintLate;
  if (d >= kHintHorizon) return kHintFar;
  if (hint.size > use->max_size) return kHintSize;
  entry = use->entry;
  return kHintStored;
}

}  // namespace gd
