// Power states and report grants

#include <algorithm>

#include "gd_model.h"

namespace gd {

uint32_t phase_length(const OnuEntry& onu, uint8_t state, bool aware) {
  uint32_t frames = 1;
  if (aware) {
    frames = state == kPwrWatchful ? 1 : onu.aware_frames;
  } else {
    frames = state == kPwrDoze ? onu.doze_frames : onu.sleep_frames;
  }
  return frames ? frames : 1;
}

void step_timer(PwrOnu& pwr, const OnuEntry& onu) {
  if (!pwr.sleeping()) return;
  if (pwr.left > 1) {
    pwr.left--;
    return;
  }
  pwr.aware = !pwr.aware;
  pwr.left = phase_length(onu, pwr.state, pwr.aware);
}

uint32_t pwr_state_word(int onu, const PwrOnu& pwr) {
  const uint32_t left = pwr.sleeping() ? std::min<uint32_t>(pwr.left, 0xFFFF) : 0;
  return uint32_t(onu & 0xFF) | (uint32_t(pwr.state & 3) << 8) | (uint32_t(pwr.aware) << 10) |
         (uint32_t(pwr.woken_settled) << 11) | (uint32_t(pwr.cmd >= 0) << 12) | (left << 16);
}

FrameAssembly assemble_reports(const PortCfg& cfg, uint32_t dyn_start, const std::vector<ReportWant>& wants,
                               const std::vector<GrantDesc>& dynamic, const std::vector<GrantOrigin>& origins,
                               const std::vector<uint8_t>& elig) {
  FrameAssembly out;
  const int64_t frame_len = cfg.frame_words();
  const size_t count = dynamic.size();
  out.dynamic = dynamic;
  out.trim.assign(count, 0);

  // Place the planned slots
  auto report_grant = [&](const ReportWant& want, int64_t start) {
    GrantDesc grant;
    grant.kind = 2;
    grant.profile = want.profile;
    grant.burst_first = true;
    grant.report_request = true;
    grant.tag = want.tag;
    grant.onu = want.onu;
    grant.start = uint16_t(start);
    grant.size = cfg.report_words;
    return grant;
  };
  std::vector<const ReportWant*> extra;
  for (const ReportWant& want : wants) {
    if (want.planned_start >= 0) {
      out.report.push_back(report_grant(want, want.planned_start));
    } else {
      extra.push_back(&want);
    }
  }

  // Find the end of the dynamic grants and the trimmable words of each class
  int64_t end = dyn_start;
  std::vector<uint32_t> trimmable(count, 0);
  int64_t free_be = 0;
  int64_t free_na = 0;
  for (size_t i = 0; i < count; i++) {
    const GrantDesc& grant = dynamic[i];
    const bool fec = cfg.profile[grant.profile].fec;
    end = int64_t(grant.start) + wire_words(grant.size, fec);
    const GrantOrigin& origin = origins[i];
    const int64_t fill_from = int64_t(origin.payload) - origin.fill;
    const int64_t in_fill = int64_t(origin.offset) + grant.size - fill_from;
    const uint32_t u = uint32_t(std::max<int64_t>(0, std::min<int64_t>(grant.size, in_fill)));
    trimmable[i] = std::min<uint32_t>(grant.size - 1u, u);
    const int64_t freed = int64_t(wire_words(grant.size, fec)) - wire_words(grant.size - trimmable[i], fec);
    if (elig[i] == 2) free_be += freed;
    if (elig[i] == 1) free_na += freed;
  }

  // Give the extra slots in ONU order while they fit
  const int64_t room = frame_len - end;
  int64_t taken = 0;
  for (size_t j = 0; j < extra.size(); j++) {
    const ReportWant& want = *extra[j];
    const Profile& prof = cfg.profile[want.profile];
    const int64_t slot = int64_t(prof.guard) + prof.preamble + wire_words(cfg.report_words, prof.fec);
    if (taken + slot > room + free_be + free_na) {
      for (size_t r = j; r < extra.size(); r++) out.refused.push_back(extra[r]->onu);
      break;
    }
    out.report.push_back(report_grant(want, int64_t(dyn_start) + taken + prof.guard + prof.preamble));
    taken += slot;
  }
  out.extra_words = uint32_t(taken);

  // Trim best-effort grants, then non-assured grants, in start order
  const int64_t need = std::max<int64_t>(0, taken - room);
  std::vector<int64_t> freed(count, 0);
  for (int cls = 2; cls >= 1; cls--) {
    int64_t running = cls == 2 ? need : std::max<int64_t>(0, need - free_be);
    for (size_t i = 0; i < count; i++) {
      if (elig[i] != cls) continue;
      const GrantDesc& grant = dynamic[i];
      const bool fec = cfg.profile[grant.profile].fec;
      const uint32_t x = uint32_t(std::min<int64_t>(trimmable[i], running));
      out.trim[i] = x;
      freed[i] = int64_t(wire_words(grant.size, fec)) - wire_words(grant.size - x, fec);
      running = std::max<int64_t>(0, running - freed[i]);
    }
  }

  // Shift every dynamic grant by the extra words less the words freed ahead of it
  int64_t freed_ahead = 0;
  for (size_t i = 0; i < count; i++) {
    GrantDesc& grant = out.dynamic[i];
    grant.start = uint16_t(int64_t(grant.start) + taken - freed_ahead);
    grant.size = uint16_t(grant.size - out.trim[i]);
    freed_ahead += freed[i];
  }
  return out;
}

}  // namespace gd
