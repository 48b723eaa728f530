// Table entry encodings
#pragma once

#include <array>
#include <cstdint>

namespace tb {

using EntryWords = std::array<uint32_t, 4>;

struct SlaFields {
  bool valid = true;
  uint32_t alloc_id = 0;
  uint32_t onu = 0;
  uint32_t elig = 0;
  uint32_t est_mode = 0;
  uint32_t timing = 0;
  uint32_t fixed = 0;
  uint32_t weight = 0;
  uint32_t assured = 0;
  uint32_t maximum = 1;
};

constexpr EntryWords sla_words(const SlaFields& f) {
  return {(f.alloc_id & 0x3FFF) | ((f.onu & 0xFF) << 16) | (static_cast<uint32_t>(f.valid) << 24) |
              ((f.elig & 3) << 25) | ((f.est_mode & 1) << 27) | ((f.timing & 3) << 28),
          (f.fixed & 0x3FFFF) | ((f.weight & 0xFF) << 24), f.assured & 0x3FFFF, f.maximum & 0x3FFFF};
}

// Defined bits of each word
constexpr EntryWords kSlaMask = {0x3FFF3FFF, 0xFF03FFFF, 0x0003FFFF, 0x0003FFFF};
constexpr EntryWords kOnuMask = {0x0003FF0F, 0xFFFFFFFF, 0x0000FFFF, 0};
constexpr EntryWords kCalMask = {0x070103FF, 0x000FFFFF, 0xFFFFFFFF, 0};

struct OnuFields {
  bool valid = true;
  uint32_t profile = 0;
  bool calendar = false;
  uint32_t report_alloc = 0;
  uint32_t doze = 0;
  uint32_t sleep = 0;
  uint32_t aware = 0;
};

constexpr EntryWords onu_words(const OnuFields& f) {
  return {static_cast<uint32_t>(f.valid) | ((f.profile & 3) << 1) |
              (static_cast<uint32_t>(f.calendar) << 3) | ((f.report_alloc & 0x3FF) << 8),
          (f.doze & 0xFFFF) | ((f.sleep & 0xFFFF) << 16), f.aware & 0xFFFF, 0};
}

struct CalFields {
  uint32_t alloc = 0;
  bool valid = true;
  uint32_t interval = 0;
  uint32_t fixed_size = 0;
  uint32_t phase = 0;
  uint32_t default_size = 0;
  uint32_t max_size = 0;
};

constexpr EntryWords cal_words(const CalFields& f) {
  return {(f.alloc & 0x3FF) | (static_cast<uint32_t>(f.valid) << 16) | ((f.interval & 7) << 24),
          (f.fixed_size & 0xFFFF) | ((f.phase & 0xF) << 16),
          (f.default_size & 0xFFFF) | ((f.max_size & 0xFFFF) << 16), 0};
}

}  // namespace tb
