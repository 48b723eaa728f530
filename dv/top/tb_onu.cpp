// ONU and upstream deframer models of one port

#include "tb_onu.h"

#include <algorithm>

namespace tb {

OnuPort::OnuPort(int port, Rng& rng) : port_(port), rng_(rng), sources_(kAllocIndices) {
  (void)port_;
  (void)rng_;
}

void OnuPort::clear() {
  maps_.clear();
  deliveries_.clear();
  urgent_.clear();
}

void OnuPort::add_words(int index, uint64_t words) {
  AllocSource& src = sources_[index];
  const uint64_t room = src.queue_cap - std::min(src.queue, src.queue_cap);
  const uint64_t taken = std::min(room, words);
  src.queue += taken;
  src.arrived += taken;
  src.lost += words - taken;
}

void OnuPort::map_received(const std::vector<uint64_t>& beats) { maps_.push_back(beats); }

void OnuPort::frame_start(uint64_t cycle, uint32_t period, uint32_t frame_words) {
  // Add the arrivals of the last frame
  for (size_t i = 0; i < sources_.size(); ++i) {
    AllocSource& src = sources_[i];
    if (src.rate <= 0) continue;
    src.fraction += src.rate;
    const uint64_t whole = static_cast<uint64_t>(src.fraction);
    src.fraction -= static_cast<double>(whole);
    add_words(static_cast<int>(i), whole);
  }

  // Use the newest map, older maps were late
  if (maps_.empty()) return;
  maps_dropped_ += maps_.size() - 1;
  const std::vector<uint64_t> beats = maps_.back();
  maps_.clear();
  ++maps_used_;
  if (!respond_ || beats.empty() || bits(beats[0], 63, 60) != kDescHeader) return;
  const uint32_t frame = static_cast<uint32_t>(bits(beats[0], 55, 40));

  // Answer each grant with one allocation
  for (size_t b = 1; b < beats.size(); ++b) {
    if (bits(beats[b], 63, 60) != kDescGrant) continue;
    const GrantDesc grant = decode_grant(beats[b]);
    if (grant.kind == 3 && (grant.tag & kWindowRangingBit) != 0) {
      const uint64_t offset = static_cast<uint64_t>(grant.start) * period / frame_words;
      answer_ranging(grant, frame, cycle + eqd_[grant.onu] + offset);
    }
    if (grant.kind != 0 && grant.kind != 2) continue;
    AllocSource& src = sources_[grant.tag & 0x3FF];
    const uint64_t used = std::min<uint64_t>(src.queue, grant.size);
    src.queue -= used;
    src.sent += used;
    if (grant.kind == 0) src.granted += grant.size;
    ++src.grants;

    UpstreamAlloc alloc;
    alloc.onu = static_cast<int>(grant.onu);
    alloc.record.report_valid = grant.report_request;
    alloc.record.tag = grant.tag;
    alloc.record.frame = frame & 0xFF;
    alloc.record.occupancy = static_cast<uint32_t>(std::min<uint64_t>(src.queue, (1u << 20) - 1));
    alloc.record.used = static_cast<uint32_t>(used);
    if (filter_ && !filter_(alloc)) continue;

    // Deliver after the line position and the equalization delay
    const uint64_t offset = static_cast<uint64_t>(grant.start) * period / frame_words;
    const uint64_t due = cycle + eqd_[alloc.onu] + offset + (delay_ ? delay_(alloc) : 0);
    deliveries_.emplace(due, encode_record(alloc.record));
    ++records_;
  }
}

// Answer a ranging grant with a measured offset, now and then for the wrong frame or ONU, twice, or
// far enough to saturate the delay
void OnuPort::answer_ranging(const GrantDesc& grant, uint32_t frame, uint64_t due) {
  ++ranging_.grants;
  const uint32_t pick = ranging_offset_ ? 0 : ranging_errors_ ? rng_.below(20) : rng_.below(10);
  int32_t offset = ranging_offset_ ? *ranging_offset_ : static_cast<int32_t>(rng_.below(4001)) - 2000;
  uint32_t onu = grant.onu;
  uint32_t result_frame = frame;
  if (pick == 10 || pick == 11) offset = pick == 10 ? 0x7FFFF : -0x80000;
  if (pick == 12 || pick == 13) result_frame = frame + 1 + rng_.below(3);
  if (pick == 14) onu = (onu + 1 + rng_.below(8)) & 0xFF;
  ranging_.negative += offset < 0;
  ranging_.saturating += pick == 10 || pick == 11;
  ranging_.wrong_frame += pick == 12 || pick == 13;
  ranging_.wrong_onu += pick == 14;
  deliveries_.emplace(due, encode_ranging(onu, result_frame, offset));
  ++ranging_.results;
  if (pick >= 15 && pick <= 17) {
    deliveries_.emplace(due + 1 + rng_.below(200), encode_ranging(onu, result_frame, offset));
    ++ranging_.duplicates;
    ++ranging_.results;
  }
}

void OnuPort::tick(uint64_t cycle, RptDriver& driver) {
  while (!urgent_.empty() && urgent_.begin()->first <= cycle) {
    driver.push_front(urgent_.begin()->second);
    urgent_.erase(urgent_.begin());
  }
  while (!deliveries_.empty() && deliveries_.begin()->first <= cycle) {
    driver.push(deliveries_.begin()->second);
    deliveries_.erase(deliveries_.begin());
  }
}

}  // namespace tb
