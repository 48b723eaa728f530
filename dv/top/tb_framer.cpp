// Framer model: map format, release margin and grant checkers of one port

#include "tb_framer.h"

#include <algorithm>
#include <set>

#include "tb_report.h"

namespace tb {

namespace {

constexpr size_t kMaxMapBeats = 4096;
constexpr size_t kMatchWindow = 64;
constexpr size_t kResolvedFrames = 512;

uint32_t type_of(uint64_t beat) { return static_cast<uint32_t>(bits(beat, 63, 60)); }

}  // namespace

void Framer::clear() {
  expected_.clear();
  current_.clear();
  done_.clear();
  pending_margin_.clear();
  cycles_.clear();
  resolved_.clear();
  resolved_order_.clear();
  window_slack_ = ~0ULL;
  spill_ = {0, 0};
}

void Framer::expect(const ExpectedMap& map) { expected_.push_back(map); }

void Framer::start_cycle(const CycleCheck& check) {
  // A held framer resolves the maps of several cycles only once it takes their markers
  const size_t open_cycles = allow_truncation_ ? 16 : 2;
  while (cycles_.size() > open_cycles) {
    rep().error("port %d: allocation cycle %llu ended with %d of %d maps", port_,
                static_cast<unsigned long long>(cycles_.front().cycle_id), cycles_.front().maps_seen,
                cycles_.front().frames);
    cycles_.pop_front();
  }
  cycles_.push_back(check);
}

void Framer::deadline(uint16_t frame, uint64_t cycle) {
  for (auto it = done_.begin(); it != done_.end(); ++it) {
    if (it->frame != frame) continue;
    const uint64_t slack = cycle >= it->last_cycle ? cycle - it->last_cycle : 0;
    if (it->last_cycle > cycle) {
      rep().error("port %d: map of frame %u completed %llu cycles after its deadline", port_, frame,
                  static_cast<unsigned long long>(it->last_cycle - cycle));
    }
    stats_.min_slack = std::min(stats_.min_slack, slack);
    window_slack_ = std::min(window_slack_, slack);
    done_.erase(done_.begin(), it + 1);
    return;
  }

  // Flag a map that is still pending at its deadline
  for (const ExpectedMap& map : expected_) {
    if (map.frame != frame) continue;
    ++stats_.late_maps;
    if (!allow_truncation_) {
      rep().error("port %d: map of frame %u not complete at its deadline (snapshot @%llu)", port_,
                  frame, static_cast<unsigned long long>(map.snapshot_cycle));
    }
    return;
  }
}

void Framer::real_edge(uint64_t cycle, bool measure) {
  while (!pending_margin_.empty() && pending_margin_.front() <= cycle) {
    const uint64_t margin = cycle - pending_margin_.front();
    pending_margin_.pop_front();
    if (!measure) continue;
    ++stats_.margins;
    stats_.min_margin = std::min(stats_.min_margin, margin);
    if (margin < kReleaseMargin) {
      rep().error("port %d: map released %llu cycles before its frame edge, below %u", port_,
                  static_cast<unsigned long long>(margin), kReleaseMargin);
    }
  }
}

void Framer::beat(uint64_t data, bool last, uint64_t cycle) {
  if (current_.empty()) current_first_ = cycle;
  current_.push_back(data);
  ++stats_.beats;
  if (last) {
    finish_map(cycle);
  } else if (current_.size() > kMaxMapBeats) {
    rep().error("port %d: map of %zu beats without tlast", port_, current_.size());
    current_.clear();
  }
}

void Framer::finish_map(uint64_t cycle) {
  std::vector<uint64_t> beats;
  beats.swap(current_);
  ++stats_.maps;
  const uint32_t first_type = type_of(beats[0]);
  const uint16_t frame = static_cast<uint16_t>(bits(beats[0], 55, 40));
  if (first_type != kDescHeader && first_type != kDescTrunc) {
    rep().error("port %d: map starts with %s", port_, describe_beat(beats[0]).c_str());
  }

  // Take a marker of maps missed whole
  if (first_type == kDescTrunc) {
    ++stats_.truncated_maps;
    if (!allow_truncation_) {
      rep().error("port %d: truncation marker %s", port_, describe_beat(beats[0]).c_str());
    }
    if (beats.size() != 1) rep().error("port %d: marker followed by %zu beats", port_, beats.size() - 1);
    take_marker(beats[0], -1, 0);
    if (listener_) listener_(port_, beats);
    return;
  }

  // Match the map with the snapshot that closed it
  size_t match = expected_.size();
  for (size_t i = 0; i < expected_.size() && i < kMatchWindow; ++i) {
    if (expected_[i].frame == frame) {
      match = i;
      break;
    }
  }
  if (match == expected_.size()) {
    rep().error("port %d: map of frame %u was not expected (%s)", port_, frame,
                describe_beat(beats[0]).c_str());
    ++stats_.mismatched_maps;
    if (listener_) listener_(port_, beats);
    return;
  }
  for (size_t i = 0; i < match; ++i) {
    rep().error("port %d: map of frame %u is missing and no marker covers it", port_,
                expected_.front().frame);
    expected_.pop_front();
  }
  const ExpectedMap expected = expected_.front();
  expected_.pop_front();
  if (current_first_ <= expected.snapshot_cycle) {
    rep().error("port %d: map of frame %u began in cycle %llu, not after its snapshot %llu", port_,
                frame, static_cast<unsigned long long>(current_first_),
                static_cast<unsigned long long>(expected.snapshot_cycle));
  }

  bool truncated = false;
  check_format(beats, expected, truncated);

  // Compare beat for beat with the model
  if (compare_) {
    const size_t compared = truncated ? beats.size() - 1 : beats.size();
    bool differs = !truncated && beats.size() != expected.beats.size();
    size_t first_diff = std::min(compared, expected.beats.size());
    for (size_t i = 0; i < std::min(compared, expected.beats.size()); ++i) {
      if (i == 0 && truncated) continue;
      if (beats[i] != expected.beats[i]) {
        differs = true;
        first_diff = i;
        break;
      }
    }
    if (truncated && beats.size() > 1 && type_of(beats[0]) == kDescHeader &&
        beats[0] != expected.beats[0]) {
      differs = true;
      first_diff = 0;
    }
    if (differs) {
      ++stats_.mismatched_maps;
      rep().error("port %d: map of frame %u differs from the model at beat %zu (seen %zu beats, "
                  "expected %zu)", port_, frame, first_diff, beats.size(), expected.beats.size());
      for (size_t i = first_diff; i < first_diff + 3; ++i) {
        rep().info("  beat %zu expected %s", i,
                   i < expected.beats.size() ? describe_beat(expected.beats[i]).c_str() : "none");
        rep().info("  beat %zu seen     %s", i,
                   i < beats.size() ? describe_beat(beats[i]).c_str() : "none");
      }
    }
  }

  check_geometry(beats, expected);
  if (!truncated) check_windows(beats, expected);
  if (expected.version) check_version(beats, expected);
  account_cycle(beats, expected, truncated);
  if (truncated) {
    take_marker(beats.back(), frame, beats.size() - 2);
  } else {
    note_frame(frame, true);
  }

  // Keep the release for the deadline and margin checks
  done_.push_back({frame, cycle, expected.snapshot_cycle});
  if (done_.size() > 16) done_.pop_front();
  pending_margin_.push_back(cycle);
  stats_.last_map_end = cycle - expected.snapshot_cycle;
  stats_.max_map_end = std::max(stats_.max_map_end, stats_.last_map_end);
  if (listener_) listener_(port_, beats);
}

void Framer::check_format(const std::vector<uint64_t>& beats, const ExpectedMap& expected,
                          bool& truncated) {
  const uint64_t tail = beats.back();
  truncated = type_of(tail) == kDescTrunc;
  if (truncated) {
    ++stats_.truncated_maps;
    if (!allow_truncation_) {
      rep().error("port %d: map of frame %u was truncated (%s)", port_, expected.frame,
                  describe_beat(tail).c_str());
    }
  }

  // Header and grant count
  size_t grants = 0;
  for (size_t i = 0; i < beats.size(); ++i) {
    const uint32_t type = type_of(beats[i]);
    if (i == 0 && type == kDescHeader) continue;
    if (type == kDescGrant) {
      ++grants;
    } else if (!(type == kDescTrunc && i + 1 == beats.size())) {
      rep().error("port %d: map of frame %u beat %zu is %s", port_, expected.frame, i,
                  describe_beat(beats[i]).c_str());
    }
  }
  stats_.grants += grants;
  if (type_of(beats[0]) == kDescHeader) {
    if (bits(beats[0], 59, 58) != static_cast<uint64_t>(port_) || bits(beats[0], 57, 56) != 0 ||
        bits(beats[0], 23, 0) != 0) {
      rep().error("port %d: bad header fields %s", port_, describe_beat(beats[0]).c_str());
    }
    if (!truncated && bits(beats[0], 39, 24) != grants) {
      rep().error("port %d: header of frame %u counts %u grants, map has %zu", port_,
                  expected.frame, static_cast<unsigned>(bits(beats[0], 39, 24)), grants);
    }
  }
}

// Check one marker and resolve the maps that it covers, the last maps_missed frames up to its frame
void Framer::take_marker(uint64_t marker, int header_frame, size_t grants) {
  const uint16_t frame = static_cast<uint16_t>(bits(marker, 55, 40));
  const uint64_t sent = bits(marker, 39, 24);
  const uint64_t missed = bits(marker, 15, 0);
  ++stats_.markers;
  stats_.missed_maps += missed;
  stats_.largest_merge = std::max(stats_.largest_merge, missed);
  if (bits(marker, 59, 58) != static_cast<uint64_t>(port_) || bits(marker, 57, 56) != 0 ||
      bits(marker, 23, 17) != 0 || missed == 0) {
    rep().error("port %d: bad truncation marker fields %s", port_, describe_beat(marker).c_str());
    return;
  }
  const bool no_job = bits(marker, 16, 16) != 0;
  if (no_job && !allow_skips_) {
    rep().error("port %d: marker %s has no_job set, but this test skips no job", port_,
                describe_beat(marker).c_str());
  }

  // The cut map is one of the covered maps, and grants_sent counts its grants only when it is the newest
  if (header_frame >= 0) {
    const uint16_t age = static_cast<uint16_t>(frame - static_cast<uint16_t>(header_frame));
    const uint64_t expect_sent = age == 0 ? grants : 0;
    if (age >= missed || sent != expect_sent) {
      rep().error("port %d: marker %s after %zu grants of the map of frame %d does not cover it as "
                  "the rules say (grants_sent %llu expected)", port_, describe_beat(marker).c_str(),
                  grants, header_frame, static_cast<unsigned long long>(expect_sent));
    }
  } else if (sent != 0) {
    rep().error("port %d: marker %s without a header counts grants", port_, describe_beat(marker).c_str());
  }

  // Resolve every covered map, oldest first
  for (uint64_t back = missed; back-- > 0;) {
    const uint16_t covered = static_cast<uint16_t>(frame - back);
    if (header_frame >= 0 && covered == static_cast<uint16_t>(header_frame)) {
      note_frame(covered, false);
      continue;
    }
    const auto seen = resolved_.find(covered);
    if (seen != resolved_.end()) {
      rep().error("port %d: marker %s covers frame %u, which was %s", port_, describe_beat(marker).c_str(),
                  covered, seen->second ? "sent whole" : "covered by an earlier marker");
      continue;
    }
    size_t at = 0;
    while (at < expected_.size() && at < kMatchWindow && expected_[at].frame != covered) ++at;
    if (at == expected_.size() || at == kMatchWindow) {
      rep().error("port %d: marker %s covers frame %u, for which no map was due", port_,
                  describe_beat(marker).c_str(), covered);
      continue;
    }
    for (size_t i = 0; i < at; ++i) {
      rep().error("port %d: map of frame %u is missing and no marker covers it", port_,
                  expected_.front().frame);
      expected_.pop_front();
    }
    account_cycle({}, expected_.front(), true, no_job && allow_skips_, missed > 1);
    expected_.pop_front();
    note_frame(covered, false);
  }
}

// Remember how a recent frame's map was resolved
void Framer::note_frame(uint16_t frame, bool whole) {
  resolved_[frame] = whole;
  resolved_order_.push_back(frame);
  if (resolved_order_.size() > kResolvedFrames) {
    resolved_.erase(resolved_order_.front());
    resolved_order_.pop_front();
  }
}

void Framer::check_geometry(const std::vector<uint64_t>& beats, const ExpectedMap& expected) {
  const gd::PortCfg& cfg = expected.version ? expected.version->cfg : expected.cfg;
  const int64_t frame_words = cfg.frame_words();
  int64_t previous_end = 0;
  int64_t previous_start = -1;
  int64_t burst_end = 0;
  int burst_onu = -1;
  uint32_t burst_kind = 0;
  int region_rank = 0;
  std::set<uint32_t> onus;
  const std::vector<uint8_t>& power = expected.info.power;

  for (size_t i = 1; i < beats.size(); ++i) {
    if (type_of(beats[i]) != kDescGrant) continue;
    const GrantDesc g = decode_grant(beats[i]);

    // A window grant opens its window, which the window checker follows
    if (g.kind == 3) {
      const int64_t begin = static_cast<int64_t>(g.start) - cfg.overhead(0);
      if (begin < previous_end || static_cast<int64_t>(g.start) <= previous_start) {
        rep().error("port %d frame %u: window at %lld inside an earlier grant or burst ending at %lld", port_,
                    expected.frame, static_cast<long long>(begin), static_cast<long long>(previous_end));
      }
      previous_start = g.start;
      previous_end = begin + gd::window_length(cfg);
      burst_onu = -1;

      // A discovery grant is a burst of no ONU. A ranging grant is its ONU's burst, never for a sleeping ONU.
      if (!(g.tag & gd::kWindowRanging)) continue;
      if (g.onu < power.size() && power[g.onu] != gd::kClassAwake) {
        ++stats_.sleep_violations;
        rep().error("port %d frame %u: ranging grant for ONU %u, which sleeps", port_, expected.frame, g.onu);
      }
      if (!onus.insert(g.onu).second) {
        rep().error("port %d frame %u: ranging grant of ONU %u after another burst of it in one frame", port_,
                    expected.frame, g.onu);
      }
      continue;
    }

    // Calendar, report and dynamic grants come in that order
    const int rank = g.kind == 1 ? 0 : g.kind == 2 ? 1 : 2;
    if (rank < region_rank) {
      rep().error("port %d frame %u: grant of kind %u for ONU %u after a grant of a later region", port_,
                  expected.frame, g.kind, g.onu);
    }
    region_rank = std::max(region_rank, rank);

    // A sleeping ONU gets nothing in its sleep phase and only a report grant in its aware phase
    if (g.onu < power.size() && power[g.onu] != gd::kClassAwake &&
        (power[g.onu] == gd::kClassAsleep || g.kind != 2)) {
      ++stats_.sleep_violations;
      rep().error("port %d frame %u: grant of kind %u for ONU %u, which is in its %s phase", port_,
                  expected.frame, g.kind, g.onu, power[g.onu] == gd::kClassAsleep ? "sleep" : "aware");
    }
    if (g.profile > 2) {
      rep().error("port %d frame %u: grant profile %u", port_, expected.frame, g.profile);
      continue;
    }
    if (g.kind == 2) check_report(g, expected);
    // Without a committed version, the tables in use when the map ends
    if (!expected.version) {
      const gd::OnuEntry& onu = model_.active_onu(port_, static_cast<int>(g.onu));
      if (!onu.valid || onu.profile != g.profile) {
        rep().error("port %d frame %u: grant for ONU %u with profile %u, ONU valid %d profile %u",
                    port_, expected.frame, g.onu, g.profile, onu.valid, onu.profile);
      }
      if (g.kind != 2 && onu.calendar != (g.kind == 1)) {
        rep().error("port %d frame %u: grant of kind %u for ONU %u whose calendar bit is %d", port_,
                    expected.frame, g.kind, g.onu, onu.calendar);
      }
      const gd::EstEntry& est = model_.est(port_, static_cast<int>(g.tag & 0x3FF));
      if (g.kind != 2 && est.sla.onu != g.onu) {
        rep().error("port %d frame %u: tag %u.%u belongs to ONU %u, grant names ONU %u", port_,
                    expected.frame, g.tag >> 10, g.tag & 0x3FF, est.sla.onu, g.onu);
      }
    }
    if (g.size == 0) rep().error("port %d frame %u: grant of size 0", port_, expected.frame);
    if (g.report_request != (g.kind != 1)) {
      rep().error("port %d frame %u: grant of kind %u with report request %d", port_, expected.frame,
                  g.kind, g.report_request);
    }
    if (static_cast<int64_t>(g.start) <= previous_start) {
      rep().error("port %d frame %u: grant start %u not after %lld", port_, expected.frame, g.start,
                  static_cast<long long>(previous_start));
    }
    previous_start = g.start;

    // Bursts never overlap, guard and preamble included
    const gd::Profile& prof = cfg.profile[g.profile];
    const int64_t wire = wire_words(g.size, prof.fec);
    if (g.burst_first) {
      const int64_t begin = static_cast<int64_t>(g.start) - prof.guard - prof.preamble;
      if (begin < previous_end) {
        rep().error("port %d frame %u: burst of ONU %u begins at %lld inside the previous burst "
                    "ending at %lld", port_, expected.frame, g.onu, static_cast<long long>(begin),
                    static_cast<long long>(previous_end));
      }
      if (!onus.insert(g.onu).second) {
        rep().error("port %d frame %u: second burst of ONU %u in one frame", port_, expected.frame,
                    g.onu);
      }
      burst_onu = static_cast<int>(g.onu);
      burst_kind = g.kind;
    } else {
      if (burst_kind == 2 || g.kind == 2) {
        rep().error("port %d frame %u: report grant of ONU %u shares a burst", port_, expected.frame,
                    g.onu);
      }
      if (burst_onu != static_cast<int>(g.onu)) {
        rep().error("port %d frame %u: grant of ONU %u continues a burst of ONU %d", port_,
                    expected.frame, g.onu, burst_onu);
      } else if (static_cast<int64_t>(g.start) != burst_end) {
        rep().error("port %d frame %u: grant of ONU %u starts at %u, burst continues at %lld", port_,
                    expected.frame, g.onu, g.start, static_cast<long long>(burst_end));
      }
    }
    burst_end = static_cast<int64_t>(g.start) + wire;
    if (burst_end > frame_words) {
      rep().error("port %d frame %u: burst of ONU %u ends at %lld past the frame end %lld", port_,
                  expected.frame, g.onu, static_cast<long long>(burst_end),
                  static_cast<long long>(frame_words));
    }
    previous_end = burst_end;
  }
}

// Window grants: their fields, the quiet span [w, w + Lw) in this frame and the next, and the
// low-latency grants that the model expects
void Framer::check_windows(const std::vector<uint64_t>& beats, const ExpectedMap& expected) {
  const gd::PortCfg& cfg = expected.cfg;
  const int64_t frame_words = cfg.frame_words();
  const int64_t length = gd::window_length(cfg);
  std::vector<std::pair<int64_t, int64_t>> spans;
  std::vector<std::pair<int64_t, int64_t>> quiet;
  int windows = 0;

  // Take the span of the window that the last map runs into this frame
  if (spill_.first == expected.frame && spill_.second > 0) quiet.push_back({0, spill_.second});
  spill_ = {0, 0};

  for (size_t i = 1; i < beats.size(); ++i) {
    if (type_of(beats[i]) != kDescGrant) continue;
    const GrantDesc g = decode_grant(beats[i]);
    const gd::Profile& prof = cfg.profile[g.profile & 3];
    if (g.kind != 3) {
      const int64_t begin = static_cast<int64_t>(g.start) - (g.burst_first ? prof.guard + prof.preamble : 0);
      spans.push_back({begin, static_cast<int64_t>(g.start) + wire_words(g.size, prof.fec)});
      continue;
    }
    // Take the kind from the window field alone, and hold it to the model's window of the frame
    ++windows;
    ++stats_.windows;
    const bool ranging = (g.tag & gd::kWindowRanging) != 0;
    if (ranging) {
      ++stats_.ranging_windows;
      if (g.onu == gd::kDiscoveryOnu) ++stats_.ranging_onu_ff;
    } else {
      ++stats_.discovery_windows;
    }
    if (g.profile != 0 || !g.burst_first || g.report_request || (g.tag & gd::kWindowReserved) != 0 ||
        (!ranging && g.onu != gd::kDiscoveryOnu) || g.size != cfg.window_grant_words) {
      rep().error("port %d frame %u: window grant %s, expected profile 0, burst_first, no report request, "
                  "window field bits 52:40 zero, ONU 0xFF for discovery and %u words", port_, expected.frame,
                  describe_beat(beats[i]).c_str(), cfg.window_grant_words);
    }
    const gd::WindowPlace& placed = expected.info.window;
    if (placed.valid && (placed.ranging != ranging || (ranging && placed.onu != g.onu))) {
      rep().error("port %d frame %u: %s grant for ONU %u, the model places a %s window for ONU %u", port_,
                  expected.frame, ranging ? "ranging" : "discovery", g.onu, placed.ranging ? "ranging" : "discovery",
                  placed.onu);
    }
    const int64_t begin = static_cast<int64_t>(g.start) - cfg.overhead(0);
    quiet.push_back({begin, std::min(begin + length, frame_words)});
    if (begin + length > frame_words) {
      ++stats_.spilled_windows;
      spill_ = {static_cast<uint16_t>(expected.frame + 1), begin + length - frame_words};
    }
  }
  if (windows > 1) rep().error("port %d frame %u: %d window grants in one map", port_, expected.frame, windows);

  // No other grant has a word inside a window
  for (const auto& q : quiet) {
    for (const auto& span : spans) {
      if (span.first < q.second && q.first < span.second) {
        ++stats_.window_violations;
        rep().error("port %d frame %u: grant words %lld to %lld inside the window span %lld to %lld", port_,
                    expected.frame, static_cast<long long>(span.first), static_cast<long long>(span.second),
                    static_cast<long long>(q.first), static_cast<long long>(q.second));
      }
    }
  }

  // Deliver every low-latency grant due to an awake ONU, ranged ONUs included, with its size
  std::multiset<uint64_t> seen(beats.begin() + 1, beats.end());
  const std::vector<gd::CalUse>& used = expected.calendar.used;
  for (size_t i = 0; i < used.size(); ++i) {
    const gd::CalUse& use = used[i];
    if (use.cls != gd::CalClass::kLowLatency) continue;
    if (use.onu < expected.info.power.size() && expected.info.power[use.onu] != gd::kClassAwake) continue;
    const uint32_t size = i < expected.info.cal_sizes.size() ? expected.info.cal_sizes[i] : use.default_size;
    if (size == 0) continue;
    ++stats_.low_latency_expected;
    auto it = std::find_if(seen.begin(), seen.end(), [&](uint64_t beat) {
      const GrantDesc g = decode_grant(beat);
      return type_of(beat) == kDescGrant && g.kind == 1 && g.onu == use.onu &&
             g.tag == ((static_cast<uint32_t>(use.gen) << 10) | use.alloc) && g.size == size;
    });
    if (it != seen.end()) {
      seen.erase(it);
    } else {
      ++stats_.low_latency_missing;
      rep().error("port %d frame %u: low-latency grant of ONU %u alloc %u.%u of %u words was not delivered", port_,
                  expected.frame, static_cast<unsigned>(use.onu), static_cast<unsigned>(use.gen),
                  static_cast<unsigned>(use.alloc), size);
    }
  }
}

// Hold every grant to the one committed version that the map must come from
void Framer::check_version(const std::vector<uint64_t>& beats, const ExpectedMap& expected) {
  const TableVersion& version = *expected.version;
  const gd::PortCfg& cfg = version.cfg;
  const unsigned long long number = static_cast<unsigned long long>(version.number);
  ++stats_.version_maps;
  if (cfg.rate == 0) {
    rep().error("port %d: map of frame %u while version %llu has the port off", port_, expected.frame,
                number);
  }

  // The model builds from the same settings
  bool same = cfg.rate == expected.cfg.rate && cfg.cycle_len == expected.cfg.cycle_len;
  for (int i = 0; i < gd::kNumProfiles; ++i) {
    same = same && cfg.profile[i].guard == expected.cfg.profile[i].guard &&
           cfg.profile[i].preamble == expected.cfg.profile[i].preamble &&
           cfg.profile[i].fec == expected.cfg.profile[i].fec;
  }
  if (!same) {
    rep().error("port %d frame %u: the model's settings (rate %u, N %d) are not those of version %llu "
                "(rate %u, N %d)", port_, expected.frame, expected.cfg.rate, expected.cfg.frames(),
                number, cfg.rate, cfg.frames());
  }

  for (size_t i = 1; i < beats.size(); ++i) {
    if (type_of(beats[i]) != kDescGrant) continue;
    const GrantDesc g = decode_grant(beats[i]);
    if (g.kind > 1 || g.profile > 2) continue;
    const uint32_t index = g.tag & 0x3FF;
    const uint32_t gen = g.tag >> 10;
    const gd::SlaEntry& sla = version.sla[index];
    const gd::OnuEntry& onu = version.onu[g.onu];
    const std::string grant = describe_beat(beats[i]);

    // Alloc, generation, ONU and profile
    if (!sla.valid || version.gen[index] != gen) {
      rep().error("port %d frame %u: %s, but alloc %u of version %llu is %s at generation %u", port_,
                  expected.frame, grant.c_str(), index, number, sla.valid ? "valid" : "deleted",
                  version.gen[index]);
      continue;
    }
    if (sla.onu != g.onu || !onu.valid || onu.profile != g.profile) {
      rep().error("port %d frame %u: %s, but version %llu gives alloc %u to ONU %u, valid %d, profile %u",
                  port_, expected.frame, grant.c_str(), number, index, sla.onu, onu.valid, onu.profile);
      continue;
    }
    const gd::Profile& prof = cfg.profile[g.profile];
    const uint32_t wire = wire_words(g.size, prof.fec);

    // Dynamic grants after the calendar region
    if (g.kind == 0) {
      if (sla.timing != 0 || onu.calendar) {
        rep().error("port %d frame %u: dynamic %s for a calendar alloc of version %llu", port_,
                    expected.frame, grant.c_str(), number);
      }
      if (g.burst_first && g.start < version.region + prof.guard + prof.preamble) {
        rep().error("port %d frame %u: %s opens its burst inside the calendar region of %u words of "
                    "version %llu", port_, expected.frame, grant.c_str(), version.region, number);
      }
      if (g.size > sla.maximum) {
        rep().error("port %d frame %u: %s above the maximum %u of version %llu", port_, expected.frame,
                    grant.c_str(), sla.maximum, number);
      }
      continue;
    }

    // Calendar grants inside their slot, due and sized by one used entry
    const auto slot = version.slots.find(g.onu);
    if (slot == version.slots.end() || g.start < slot->second.anchor ||
        g.start + wire > slot->second.anchor + slot->second.size) {
      rep().error("port %d frame %u: calendar %s outside its ONU's slot of version %llu", port_,
                  expected.frame, grant.c_str(), number);
    }
    bool placed = false;
    for (int e = 0; e < kCalEntries && !placed; ++e) {
      const gd::CalEntry& cal = version.cal[e];
      if (!version.cal_used(e) || cal.alloc != index) continue;
      if (sla.timing == 1) {
        const bool due = (expected.frame & ((1u << cal.interval) - 1)) == cal.phase;
        placed = due && g.size == cal.fixed_size;
      } else {
        placed = g.size <= cal.max_size;
      }
    }
    if (!placed) {
      rep().error("port %d frame %u: calendar %s matches no due entry of version %llu", port_,
                  expected.frame, grant.c_str(), number);
    }
  }
}

// Report grant: the ONU's report alloc, REPORT words, a burst of its own after the calendar region
void Framer::check_report(const GrantDesc& g, const ExpectedMap& expected) {
  const gd::PortCfg& cfg = expected.cfg;
  const gd::OnuEntry& onu = model_.active_onu(port_, static_cast<int>(g.onu));
  const gd::EstEntry& est = model_.est(port_, onu.report_alloc);
  const uint32_t tag = (static_cast<uint32_t>(est.gen) << 10) | onu.report_alloc;
  const gd::Profile& prof = cfg.profile[g.profile & 3];
  const int64_t slot_start = static_cast<int64_t>(g.start) - prof.guard - prof.preamble;
  ++stats_.report_grants;
  if (g.tag != tag || g.size != cfg.report_words || !g.burst_first || !g.report_request) {
    rep().error("port %d frame %u: report grant of ONU %u has tag %u.%u size %u burst_first %d "
                "report_request %d, expected tag %u.%u size %u and both bits", port_, expected.frame,
                g.onu, g.tag >> 10, g.tag & 0x3FF, g.size, g.burst_first, g.report_request, tag >> 10,
                tag & 0x3FF, cfg.report_words);
  }
  if (cfg.report_words == 0) {
    rep().error("port %d frame %u: report grant for ONU %u with REPORT 0", port_, expected.frame, g.onu);
  }
  if (slot_start < static_cast<int64_t>(expected.info.cal_region)) {
    rep().error("port %d frame %u: report slot of ONU %u starts at %lld inside the calendar region of "
                "%u words", port_, expected.frame, g.onu, static_cast<long long>(slot_start),
                expected.info.cal_region);
  }
}

void Framer::account_cycle(const std::vector<uint64_t>& beats, const ExpectedMap& expected,
                           bool truncated, bool skipped, bool merged) {
  for (auto it = cycles_.begin(); it != cycles_.end(); ++it) {
    if (it->cycle_id != expected.cycle_id) continue;
    for (size_t i = 1; i < beats.size(); ++i) {
      if (type_of(beats[i]) != kDescGrant) continue;
      const GrantDesc g = decode_grant(beats[i]);
      if (g.kind == 0) it->seen[g.tag] += g.size;
    }

    // Trimmed words count as granted by the job
    if (!beats.empty()) {
      for (const auto& trim : expected.info.trims) it->seen[trim.first] += trim.second;
    }
    // Hold a no_job marker to the frames before the job's gather started. A merged marker takes the
    // no_job bit of its newest miss, so it may cover older frames of the cycle as well.
    if (skipped && !merged && it->skipped_maps != it->maps_seen) {
      rep().error("port %d: marker with no_job = 1 for the map of frame %u, after a map of its cycle that "
                  "shows the job started", port_, expected.frame);
    }
    it->truncated |= truncated;
    it->skipped_maps += skipped;
    stats_.no_job_maps += skipped;
    ++it->maps_seen;
    if (it->maps_seen == it->frames) {
      // A job that never started shows as no_job markers on every frame of its cycle, and the model
      // undoes it. A job with only its first frame covered started late and ran, and the model keeps it.
      if (it->skipped_maps == it->frames) {
        ++stats_.skipped_cycles;
        if (skip_listener_) skip_listener_(port_, it->cycle_id);
      } else if (it->skipped_maps != 0) {
        ++stats_.late_cycles;
      }
      evaluate_cycle(*it);
      if (cycle_listener_) cycle_listener_(port_, *it);
      cycles_.erase(it);
    }
    return;
  }
}

void Framer::evaluate_cycle(CycleCheck& check) {
  ++stats_.checked_cycles;
  std::set<uint32_t> tags;
  const bool exact = !check.overcommit && !check.shortened && !check.truncated;
  for (const gd::GatherItem& item : check.items) {
    const uint32_t tag = (static_cast<uint32_t>(item.gen) << 10) | item.index;
    tags.insert(tag);
    gd::SlaEntry sla;
    sla.valid = true;
    sla.onu = item.onu;
    sla.fixed = item.fixed;
    sla.assured = item.assured;
    sla.maximum = item.maximum;
    sla.elig = item.elig;
    sla.weight = item.weight;
    const gd::ItemParts parts = gd::item_parts(item.demand, sla, item.poll_pending, check.poll_size);
    const uint64_t need = static_cast<uint64_t>(parts.fixed) + parts.assured + parts.poll;
    const uint64_t got = check.seen.count(tag) ? check.seen[tag] : 0;
    if (exact && got < need) {
      rep().error("port %d cycle %llu: alloc %u got %llu words, below fixed %u + assured %u + poll "
                  "%u for demand %u", port_, static_cast<unsigned long long>(check.cycle_id),
                  item.index, static_cast<unsigned long long>(got), parts.fixed, parts.assured,
                  parts.poll, item.demand);
    }
    if (got > item.maximum) {
      rep().error("port %d cycle %llu: alloc %u got %llu words, above its maximum %u", port_,
                  static_cast<unsigned long long>(check.cycle_id), item.index,
                  static_cast<unsigned long long>(got), item.maximum);
    }
  }
  // Totals against the independent job, when nothing was cut
  if (exact) {
    for (const auto& entry : check.spec_payload) {
      const auto seen = check.seen.find(entry.first);
      const uint64_t got = seen == check.seen.end() ? 0 : seen->second;
      if (got != entry.second) {
        rep().error("port %d cycle %llu: alloc %u got %llu words, the allocation document gives %llu",
                    port_, static_cast<unsigned long long>(check.cycle_id), entry.first & 0x3FF,
                    static_cast<unsigned long long>(got), static_cast<unsigned long long>(entry.second));
      }
    }
  }
  for (const auto& entry : check.seen) {
    if (!tags.count(entry.first)) {
      rep().error("port %d cycle %llu: tag %u.%u granted %llu words without a work item", port_,
                  static_cast<unsigned long long>(check.cycle_id), entry.first >> 10,
                  entry.first & 0x3FF, static_cast<unsigned long long>(entry.second));
    }
  }
}

}  // namespace tb
