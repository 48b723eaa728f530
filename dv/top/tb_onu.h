// ONU and upstream deframer models of one port
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <optional>
#include <vector>

#include "tb_common.h"
#include "tb_stream.h"

namespace tb {

// Traffic source and queue of one alloc
struct AllocSource {
  double rate = 0;
  double fraction = 0;
  uint64_t queue = 0;
  uint64_t queue_cap = (1u << 20) - 1;
  uint64_t arrived = 0;
  uint64_t sent = 0;
  uint64_t granted = 0;
  uint64_t lost = 0;
  uint64_t grants = 0;
};

// Ranging results that the deframer model sent
struct RangingFigures {
  uint64_t grants = 0;
  uint64_t results = 0;
  uint64_t negative = 0;
  uint64_t saturating = 0;
  uint64_t wrong_frame = 0;
  uint64_t wrong_onu = 0;
  uint64_t duplicates = 0;
};

// Allocation answered by an ONU, before the deframer encodes it
struct UpstreamAlloc {
  int onu = 0;
  RecordDesc record;
};

class OnuPort {
 public:
  using Filter = std::function<bool(UpstreamAlloc&)>;
  using Delay = std::function<uint64_t(const UpstreamAlloc&)>;

  OnuPort(int port, Rng& rng);

  void clear();
  void set_eqd(int onu, uint64_t cycles) { eqd_[onu] = cycles; }
  uint64_t eqd(int onu) const { return eqd_[onu]; }
  AllocSource& source(int index) { return sources_[index]; }
  const AllocSource& source(int index) const { return sources_[index]; }
  void set_respond(bool respond) { respond_ = respond; }
  void set_filter(Filter filter) { filter_ = std::move(filter); }
  // Cycles that each record waits beyond its equalization delay and line position
  void set_delay(Delay delay) { delay_ = std::move(delay); }
  void set_ranging_errors(bool on) { ranging_errors_ = on; }
  // Same offset in every ranging answer, none for random answers
  void set_ranging_offset(std::optional<int32_t> offset) { ranging_offset_ = offset; }
  const RangingFigures& ranging() const { return ranging_; }
  void add_words(int index, uint64_t words);

  // A complete map taken by the framer, used in the next frame
  void map_received(const std::vector<uint64_t>& beats);

  // Frame start: arrivals, then one allocation per grant of the map for this frame
  void frame_start(uint64_t cycle, uint32_t period, uint32_t frame_words);

  // Deliver one beat at a given cycle, ahead of the records queued then
  void schedule(uint64_t cycle, uint64_t beat) { urgent_.emplace(cycle, beat); }

  // Move the records that are due to the record stream
  void tick(uint64_t cycle, RptDriver& driver);

  uint64_t pending() const { return deliveries_.size(); }
  uint64_t next_ranging() const {
    for (const auto& delivery : deliveries_) {
      if ((delivery.second >> 60) == kDescRanging) return delivery.first;
    }
    return ~0ULL;
  }
  uint64_t records_sent() const { return records_; }
  uint64_t maps_used() const { return maps_used_; }
  uint64_t maps_dropped() const { return maps_dropped_; }

 private:
  int port_;
  Rng& rng_;
  bool respond_ = true;
  Filter filter_;
  Delay delay_;
  bool ranging_errors_ = true;
  std::optional<int32_t> ranging_offset_;
  RangingFigures ranging_;
  std::array<uint64_t, kOnuIds> eqd_{};
  std::vector<AllocSource> sources_;
  std::vector<std::vector<uint64_t>> maps_;
  std::multimap<uint64_t, uint64_t> deliveries_;
  std::multimap<uint64_t, uint64_t> urgent_;
  uint64_t records_ = 0;
  uint64_t maps_used_ = 0;
  uint64_t maps_dropped_ = 0;

  void answer_ranging(const GrantDesc& grant, uint32_t frame, uint64_t due);
};

}  // namespace tb
