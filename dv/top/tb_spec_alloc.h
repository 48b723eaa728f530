// Independent allocation job, written from the allocation document
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <vector>

#include "gd_model.h"

namespace tb {

struct SpecJob {
  int64_t capacity = 0;
  int64_t guaranteed = 0;
  bool overcommit = false;
  // Payload words and new credit per tag
  std::map<uint32_t, uint64_t> payload;
  std::map<uint32_t, uint32_t> credit;
};

// Recompute one job from the gather items that the model read, lane by lane
// The calendar words are the sum of the dynamic region starts over the frames of the cycle.
SpecJob spec_job(const std::vector<gd::GatherItem>& lane0, const std::vector<gd::GatherItem>& lane1,
                 const gd::PortCfg& cfg, uint8_t poll_size, int64_t calendar_words = 0);

}  // namespace tb
