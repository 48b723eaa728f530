// Reprovisioning in service

#include <algorithm>
#include <array>
#include <iterator>
#include <map>
#include <set>
#include <string>
#include <utility>

#include "tb_plan.h"
#include "tb_report.h"
#include "tb_tables.h"
#include "tb_test.h"

namespace tb {

namespace {

constexpr uint16_t kCalSizeLimit = 200;

// Provisioning that the random reprovisioning edits, kept by the harness
struct PortBook {
  PortSetup setup;
  std::map<int, OnuSpec> onus;
  std::map<int, AllocSpec> allocs;
  std::vector<gd::CalEntry> cal;
  int cal_onu = -1;
  double rate_share = 0;
};

struct OpCounts {
  uint64_t sla = 0;
  uint64_t added = 0;
  uint64_t deleted = 0;
  uint64_t onu_profile = 0;
  uint64_t onu_added = 0;
  uint64_t onu_deleted = 0;
  uint64_t rate = 0;
  uint64_t cycle = 0;
  uint64_t profile = 0;
  uint64_t calendar = 0;
  uint64_t commits = 0;
};

int free_index(Rng& rng, const std::map<int, AllocSpec>& used, const std::set<int>& reserved) {
  for (;;) {
    const int index = static_cast<int>(rng.below(kAllocs));
    if (!used.count(index) && !reserved.count(index)) return index;
  }
}

// Random limits of a dynamic alloc that follow the SLA rules
void random_sla(Rng& rng, AllocSpec& a, double rate_share) {
  const uint32_t pick = rng.below(5);
  a.elig = pick == 0 ? 0 : pick <= 2 ? 1 : 2;
  a.weight = a.elig ? static_cast<uint8_t>(rng.range(1, 255)) : 0;
  a.est_mode = rng.chance(0.3) ? 1 : 0;
  a.timing = 0;
  a.fixed = rng.chance(0.3) ? rng.below(120) : 0;
  a.assured = rng.chance(0.6) ? rng.below(400) : 0;
  const uint32_t room = a.elig ? static_cast<uint32_t>(rng.uniform() * 3.0 * rate_share * 4) : 0;
  a.maximum = a.fixed + a.assured + room + 1 + rng.below(64);
  a.rate = rate_share * (0.2 + 1.6 * rng.uniform());
}

// Provision a new dynamic alloc of an ONU with random limits
void add_alloc(Env& env, int port, PortBook& book, int index, int onu) {
  AllocSpec a;
  a.index = index;
  a.onu = onu;
  a.alloc_id = static_cast<uint16_t>(env.rng().below(1u << 14));
  random_sla(env.rng(), a, book.rate_share);
  env.provision_alloc(port, a);
  book.allocs[index] = a;
}

void write_port_ctrl(Env& env, int port, const PortSetup& setup) {
  env.write(port_reg(port, kPortCtrl), setup.rate | (static_cast<uint32_t>(setup.cycle_code) << 4));
}

void write_profile(Env& env, int port, int index, const gd::Profile& prof) {
  env.write(port_reg(port, static_cast<uint16_t>(kPortProfile0 + 4 * index)),
            prof.guard | (static_cast<uint32_t>(prof.preamble) << 8) |
                (static_cast<uint32_t>(prof.fec) << 16));
}

// One calendar ONU with a constant, a periodic and a low-latency entry, sized to fit 2.5G
void add_calendar(Env& env, int port, PortBook& book, std::set<int>& reserved) {
  Rng& rng = env.rng();
  int onu = static_cast<int>(rng.below(kOnus));
  while (book.onus.count(onu)) onu = static_cast<int>(rng.below(kOnus));
  OnuSpec spec;
  spec.onu = onu;
  spec.profile = static_cast<uint8_t>(rng.below(3));
  spec.calendar = true;
  spec.eqd = kNominalPeriod + rng.below(kNominalPeriod);
  book.cal_onu = onu;
  book.cal.assign(3, gd::CalEntry());
  std::vector<int> indices;
  for (int i = 0; i < 3; ++i) {
    indices.push_back(free_index(rng, book.allocs, reserved));
    reserved.insert(indices.back());
  }
  spec.report_alloc = static_cast<uint16_t>(indices[0]);
  env.provision_onu(port, spec);
  for (int i = 0; i < 3; ++i) {
    AllocSpec a;
    a.index = indices[i];
    a.onu = onu;
    a.alloc_id = static_cast<uint16_t>(rng.below(1u << 14));
    a.timing = i == 2 ? 2 : 1;
    a.maximum = 1000;
    env.provision_alloc(port, a);
    gd::CalEntry& cal = book.cal[i];
    cal.alloc = static_cast<uint16_t>(a.index);
    cal.valid = true;
    cal.interval = i == 1 ? 2 : 0;
    cal.phase = i == 1 ? static_cast<uint8_t>(rng.below(4)) : 0;
    cal.fixed_size = i == 2 ? 0 : static_cast<uint16_t>(rng.range(16, kCalSizeLimit));
    cal.max_size = i == 2 ? static_cast<uint16_t>(rng.range(32, kCalSizeLimit)) : 0;
    cal.default_size = i == 2 ? static_cast<uint16_t>(rng.below(cal.max_size + 1)) : 0;
    env.calendar_write(port, 10 + 7 * i, cal);
  }
}

// Provision one port from a plan and a calendar ONU, and request its first commit
PortBook provision(Env& env, int port, const PlanShape& shape, std::set<int>& reserved) {
  const PortPlan plan = make_plan(env.rng(), shape);
  fast_axil(env);
  PortBook book;
  book.setup = plan.setup;
  book.rate_share = shape.load * frame_words_of(shape.rate) / (shape.onus * shape.allocs_per_onu);
  env.setup_port(port, plan.setup);
  env.write(port_reg(port, kPortSync), kNominalPeriod | (plan.sync_tolerance << 24));
  for (const OnuSpec& onu : plan.onus) {
    env.provision_onu(port, onu);
    book.onus[onu.onu] = onu;
  }
  for (const AllocSpec& alloc : plan.allocs) {
    env.provision_alloc(port, alloc);
    book.allocs[alloc.index] = alloc;
  }
  add_calendar(env, port, book, reserved);
  env.commit(port);
  normal_axil(env);
  return book;
}

// One random change of the shadow state, sometimes followed by a commit request
void reprovision(Env& env, int port, PortBook& book, OpCounts& counts, std::set<int>& reserved) {
  Rng& rng = env.rng();
  const uint32_t op = rng.below(100);
  std::vector<int> allocs;
  for (const auto& entry : book.allocs) allocs.push_back(entry.first);
  std::vector<int> onus;
  for (const auto& entry : book.onus) onus.push_back(entry.first);

  if (op < 25 && !allocs.empty()) {
    AllocSpec& a = book.allocs[allocs[rng.below(allocs.size())]];
    random_sla(rng, a, book.rate_share);
    env.provision_alloc(port, a);
    ++counts.sla;
  } else if (op < 40 && !onus.empty() && book.allocs.size() < 200) {
    const int index = free_index(rng, book.allocs, reserved);
    add_alloc(env, port, book, index, onus[rng.below(onus.size())]);
    ++counts.added;
  } else if (op < 55 && allocs.size() > 8) {
    const int index = allocs[rng.below(allocs.size())];
    env.delete_alloc(port, index);
    book.allocs.erase(index);
    ++counts.deleted;
  } else if (op < 63 && !onus.empty()) {
    OnuSpec& onu = book.onus[onus[rng.below(onus.size())]];
    onu.profile = static_cast<uint8_t>((onu.profile + 1 + rng.below(2)) % 3);
    env.provision_onu(port, onu);
    ++counts.onu_profile;
  } else if (op < 68 && book.onus.size() < 40) {
    OnuSpec onu;
    onu.onu = static_cast<int>(rng.below(kOnus));
    while (book.onus.count(onu.onu) || onu.onu == book.cal_onu) onu.onu = static_cast<int>(rng.below(kOnus));
    onu.profile = static_cast<uint8_t>(rng.below(3));
    onu.eqd = kNominalPeriod + rng.below(kNominalPeriod);
    const int count = rng.range(1, 3);
    std::vector<int> indices;
    for (int i = 0; i < count; ++i) {
      indices.push_back(free_index(rng, book.allocs, reserved));
      reserved.insert(indices.back());
    }
    onu.report_alloc = static_cast<uint16_t>(indices[0]);
    env.provision_onu(port, onu);
    book.onus[onu.onu] = onu;
    for (int index : indices) {
      reserved.erase(index);
      add_alloc(env, port, book, index, onu.onu);
    }
    ++counts.onu_added;
  } else if (op < 72 && onus.size() > 4) {
    const int victim = onus[rng.below(onus.size())];
    for (int index : allocs) {
      if (book.allocs[index].onu != victim) continue;
      env.delete_alloc(port, index);
      book.allocs.erase(index);
    }
    const uint32_t words[4] = {0, 0, 0, 0};
    env.table_write(1, port, victim, words);
    book.onus.erase(victim);
    ++counts.onu_deleted;
  } else if (op < 80) {
    book.setup.rate = book.setup.rate == 2 ? 1 : 2;
    write_port_ctrl(env, port, book.setup);
    ++counts.rate;
  } else if (op < 87) {
    book.setup.cycle_code = static_cast<uint8_t>((book.setup.cycle_code + 1 + rng.below(2)) % 3);
    write_port_ctrl(env, port, book.setup);
    ++counts.cycle;
  } else if (op < 93) {
    const int index = static_cast<int>(rng.below(3));
    gd::Profile& prof = book.setup.profile[index];
    prof.guard = static_cast<uint8_t>(rng.range(4, 16));
    prof.preamble = static_cast<uint8_t>(rng.range(8, 24));
    prof.fec = rng.chance(0.4);
    write_profile(env, port, index, prof);
    ++counts.profile;
  } else {
    const int which = static_cast<int>(rng.below(3));
    gd::CalEntry& cal = book.cal[which];
    if (which == 0) cal.fixed_size = static_cast<uint16_t>(rng.range(0, kCalSizeLimit));
    if (which == 1) {
      cal.phase = static_cast<uint8_t>(rng.below(4));
      cal.fixed_size = static_cast<uint16_t>(rng.range(16, kCalSizeLimit));
    }
    if (which == 2) {
      cal.max_size = static_cast<uint16_t>(rng.range(32, kCalSizeLimit));
      cal.default_size = static_cast<uint16_t>(rng.below(cal.max_size + 1));
    }
    env.calendar_write(port, 10 + 7 * which, cal);
    ++counts.calendar;
  }
  if (rng.chance(0.75)) {
    env.commit(port);
    ++counts.commits;
  }
}

// Furthest word that any grant of a map reaches, with the map's frame
void note_grant_end(const std::vector<uint64_t>& beats, std::map<uint16_t, uint32_t>& ends) {
  if (beats.empty() || bits(beats[0], 63, 60) != kDescHeader) return;
  uint32_t end = 0;
  for (size_t i = 1; i < beats.size(); ++i) {
    if (bits(beats[i], 63, 60) != kDescGrant) continue;
    const GrantDesc g = decode_grant(beats[i]);
    end = std::max(end, g.start + g.size);
  }
  ends[static_cast<uint16_t>(bits(beats[0], 55, 40))] = end;
}

void check_commit_count(Env& env, int port) {
  const uint32_t commit = env.read_checked(port_reg(port, kPortCommit));
  const uint64_t applied = env.versions().applied(port);
  if ((commit >> 16) != (applied & 0xFFFF)) {
    rep().error("port %d: COMMIT counts %u applied commits, the harness applied %llu", port,
                commit >> 16, static_cast<unsigned long long>(applied));
  }
}

void check_all_held(Env& env, int port) {
  const FramerStats& s = env.framer(port).stats();
  const uint64_t whole = s.maps - s.truncated_maps;
  if (s.version_maps < whole) {
    rep().error("port %d: %llu of %llu maps were held to a committed version", port,
                static_cast<unsigned long long>(s.version_maps), static_cast<unsigned long long>(whole));
  }
}

}  // namespace

// Random reprovisioning of all four ports under overload
TB_TEST(test_uc6_reprovision, "uc6_reprovision", 701) {
  static const uint8_t kCycleCodes[kMaxPorts] = {0, 1, 2, 2};
  static const uint16_t kOffsets[kMaxPorts] = {20000, 15000, 25000, 5000};
  const uint64_t frames = scaled(500, args);
  env.set_watchdog((frames + 20) * 2 * kNominalPeriod);
  env.reset();

  std::array<PortBook, kPorts> books;
  std::array<std::set<int>, kPorts> reserved;
  for (int p = 0; p < kPorts; ++p) {
    PlanShape shape;
    shape.onus = 24;
    shape.allocs_per_onu = 3;
    shape.rate = 2;
    shape.cycle_code = kCycleCodes[p];
    shape.snapshot_offset = kOffsets[p];
    shape.load = 1.6;
    shape.idle_share = 0.05;
    shape.fec = p == 3;
    books[p] = provision(env, p, shape, reserved[p]);
    rep().info("port %d: %zu ONUs, %zu allocs, N %d, snapshot offset %u, calendar ONU %d", p,
               books[p].onus.size(), books[p].allocs.size(), cycle_frames_of(shape.cycle_code),
               shape.snapshot_offset, books[p].cal_onu);
  }
  for (int p = 0; p < kPorts; ++p) env.start_sync(p, 100 + 7919 * p + 4001 * (p & 1), kNominalPeriod);
  run_frames(env, 3, "warm-up");

  // Count the maps that fill their frame, as overload makes the last frame of a cycle
  std::array<uint64_t, kPorts> maps{};
  std::array<uint64_t, kPorts> full{};
  std::array<uint64_t, kPorts> grants{};
  env.set_map_hook([&](int port, const std::vector<uint64_t>& beats) {
    std::map<uint16_t, uint32_t> ends;
    note_grant_end(beats, ends);
    if (ends.empty()) return;
    ++maps[port];
    grants[port] += beats.size() - 1;
    const uint32_t words = env.model().active_cfg(port).frame_words();
    if (ends.begin()->second + words / 100 >= words) ++full[port];
  });

  // Changes at random times, several per frame over the ports
  OpCounts counts;
  const uint64_t start = env.cycle();
  const uint64_t end = start + frames * kNominalPeriod;
  std::array<uint64_t, kPorts> next{};
  for (int p = 0; p < kPorts; ++p) next[p] = start + env.rng().below(kNominalPeriod);
  uint64_t reported = 0;
  while (env.cycle() < end) {
    int port = 0;
    for (int p = 1; p < kPorts; ++p) port = next[p] < next[port] ? p : port;
    if (next[port] >= end) {
      env.run(end - env.cycle());
      break;
    }
    if (next[port] > env.cycle()) env.run(next[port] - env.cycle());
    reprovision(env, port, books[port], counts, reserved[port]);
    next[port] = env.cycle() + 2000 + env.rng().below(2 * kNominalPeriod);

    const uint64_t done = (env.cycle() - start) / kNominalPeriod;
    if (done >= reported + 10) {
      reported = done;
      std::string line;
      for (int p = 0; p < kPorts; ++p) {
        line += strf(" p%d %llu maps, version %llu,", p,
                     static_cast<unsigned long long>(env.framer(p).stats().maps),
                     static_cast<unsigned long long>(env.versions().applied(p)));
      }
      rep().info("reprovision: frame %llu of %llu,%s %llu commits requested",
                 static_cast<unsigned long long>(done), static_cast<unsigned long long>(frames), line.c_str(),
                 static_cast<unsigned long long>(counts.commits));
    }
  }

  // Commit what is pending and let it apply
  for (int p = 0; p < kPorts; ++p) env.commit(p);
  run_frames(env, 6, "settle");
  rep().info("changes: %llu SLA, %llu allocs added, %llu deleted, %llu ONU profiles, %llu ONUs added, "
             "%llu deleted, %llu rate switches, %llu N changes, %llu profiles, %llu calendar, %llu "
             "commit requests",
             static_cast<unsigned long long>(counts.sla), static_cast<unsigned long long>(counts.added),
             static_cast<unsigned long long>(counts.deleted),
             static_cast<unsigned long long>(counts.onu_profile),
             static_cast<unsigned long long>(counts.onu_added),
             static_cast<unsigned long long>(counts.onu_deleted),
             static_cast<unsigned long long>(counts.rate), static_cast<unsigned long long>(counts.cycle),
             static_cast<unsigned long long>(counts.profile),
             static_cast<unsigned long long>(counts.calendar),
             static_cast<unsigned long long>(counts.commits));
  std::vector<int> ports = {0, 1, 2, 3};
  final_checks(env, ports);
  for (int p = 0; p < kPorts; ++p) {
    check_commit_count(env, p);
    check_all_held(env, p);
    rep().info("port %d: %llu versions applied, %llu maps held to their version, %llu of %llu maps "
               "filled to within 1%% of the frame end, %.1f grants a map", p,
               static_cast<unsigned long long>(env.versions().applied(p)),
               static_cast<unsigned long long>(env.framer(p).stats().version_maps),
               static_cast<unsigned long long>(full[p]), static_cast<unsigned long long>(maps[p]),
               maps[p] ? static_cast<double>(grants[p]) / static_cast<double>(maps[p]) : 0.0);
    if (env.framer(p).stats().maps + 8 < frames) {
      rep().error("port %d: %llu maps in %llu frames", p,
                  static_cast<unsigned long long>(env.framer(p).stats().maps),
                  static_cast<unsigned long long>(frames));
    }
  }
}

namespace {

// Wait for the next snapshot of a port, so that a commit written now applies a frame later
void wait_after_snapshot(Env& env, int port) {
  const uint64_t snap = env.timer(port).next_snapshot_estimate();
  env.wait_until([&] { return env.cycle() > snap; }, 2 * kNominalPeriod, "a snapshot");
}

PlanShape small_shape(uint8_t cycle_code, uint16_t snapshot_offset) {
  PlanShape shape;
  shape.onus = 12;
  shape.allocs_per_onu = 3;
  shape.rate = 2;
  shape.cycle_code = cycle_code;
  shape.snapshot_offset = snapshot_offset;
  shape.load = 1.6;
  shape.idle_share = 0;
  shape.fec = false;
  shape.mixed_fec = false;
  return shape;
}

}  // namespace

// A rate switch written in the middle of an N = 4 cycle applies at the next boundary
TB_TEST(test_rate_switch_mid_cycle, "rate_switch_mid_cycle", 702) {
  env.set_watchdog(80 * 2 * kNominalPeriod);
  env.reset();
  std::set<int> reserved;
  PortBook book = provision(env, 0, small_shape(2, 20000), reserved);

  // Fixed words that fill a 10G cycle past its third frame, whatever the reports say
  fast_axil(env);
  int fixed_allocs = 0;
  for (auto& entry : book.allocs) {
    if (fixed_allocs == 10) break;
    AllocSpec& a = entry.second;
    a.fixed = 9000;
    a.maximum = std::max<uint32_t>(a.maximum, a.fixed + a.assured);
    env.provision_alloc(0, a);
    ++fixed_allocs;
  }
  env.commit(0);
  normal_axil(env);
  env.start_sync(0, 100, kNominalPeriod);
  run_frames(env, 6, "warm-up");

  std::vector<std::pair<uint64_t, uint16_t>> boundaries;
  std::map<uint16_t, uint32_t> ends;
  env.set_snap_hook([&](int port, const FrameEvent& event, const gd::SnapInfo& info) {
    if (port == 0 && info.boundary) boundaries.push_back({event.cycle, event.map_frame});
  });
  env.set_map_hook([&](int port, const std::vector<uint64_t>& beats) {
    if (port == 0) note_grant_end(beats, ends);
  });

  for (const uint8_t rate : {uint8_t{1}, uint8_t{2}}) {
    // Write the switch in the second frame of a cycle
    const size_t seen = boundaries.size();
    env.wait_until([&] { return boundaries.size() > seen; }, 6 * kNominalPeriod, "a boundary");
    const uint64_t first = boundaries.back().first;
    const uint16_t cycle_frame = boundaries.back().second;
    env.wait_until([&] { return env.cycle() >= first + kNominalPeriod + kNominalPeriod / 2; },
                   2 * kNominalPeriod, "the middle of the cycle");
    const uint32_t before = env.read_checked(port_reg(0, kPortCommit)) >> 16;
    book.setup.rate = rate;
    write_port_ctrl(env, 0, book.setup);
    env.commit(0);
    const uint64_t written = env.cycle();
    const uint32_t pending = env.read_checked(port_reg(0, kPortCommit));
    rep().info("port 0: rate %s requested %llu cycles after the boundary of frame %u, COMMIT 0x%08x",
               rate == 1 ? "2.5G" : "10G", static_cast<unsigned long long>(written - first), cycle_frame,
               pending);
    if ((pending & 1) == 0 || (pending >> 16) != before) {
      rep().error("port 0: COMMIT 0x%08x right after the request, expected pending with %u applied",
                  pending, before);
    }

    // The next boundary applies it, and every map of the new cycle follows the new rate
    env.wait_until([&] { return boundaries.size() > seen + 1; }, 6 * kNominalPeriod, "the next boundary");
    const uint16_t next_frame = boundaries.back().second;
    if (next_frame != static_cast<uint16_t>(cycle_frame + 4)) {
      rep().error("port 0: boundary at frame %u, four frames after %u expected", next_frame, cycle_frame);
    }
    env.run(200);
    const uint32_t after = env.read_checked(port_reg(0, kPortCommit));
    if ((after & 1) != 0 || (after >> 16) != before + 1) {
      rep().error("port 0: COMMIT 0x%08x after the boundary, expected %u applied and none pending", after,
                  before + 1);
    }
    env.wait_until([&] { return ends.count(static_cast<uint16_t>(next_frame + 3)) != 0; },
                   6 * kNominalPeriod, "the maps of the new cycle");

    uint32_t old_end = 0;
    for (int k = 2; k < 4; ++k) old_end = std::max(old_end, ends[static_cast<uint16_t>(cycle_frame + k)]);
    uint32_t new_end = 0;
    for (int k = 0; k < 4; ++k) new_end = std::max(new_end, ends[static_cast<uint16_t>(next_frame + k)]);
    rep().info("port 0: maps closed after the request reach word %u, maps of the new cycle word %u",
               old_end, new_end);
    const uint32_t small = kFrameWords2G5;
    if (rate == 1 && (old_end <= small || new_end > small)) {
      rep().error("port 0: the switch to 2.5G took effect before or after its boundary (old cycle to "
                  "word %u, new cycle to word %u)", old_end, new_end);
    }
    if (rate == 2 && (old_end > small || new_end <= small)) {
      rep().error("port 0: the switch to 10G took effect before or after its boundary (old cycle to "
                  "word %u, new cycle to word %u)", old_end, new_end);
    }
  }
  env.set_snap_hook(nullptr);
  env.set_map_hook(nullptr);
  run_frames(env, 2, "drain");
  final_checks(env, {0});
  check_commit_count(env, 0);
  check_all_held(env, 0);
}

// Records for an alloc that the last commit deleted carry an old generation and are dropped
TB_TEST(test_deleted_alloc_record, "deleted_alloc_record", 703) {
  env.set_watchdog(60 * 2 * kNominalPeriod);
  env.reset();
  std::set<int> reserved;
  PortBook book = provision(env, 0, small_shape(0, 20000), reserved);
  env.start_sync(0, 100, kNominalPeriod);
  run_frames(env, 5, "warm-up");

  // Delete an alloc that carries traffic
  int victim = -1;
  for (const auto& entry : book.allocs) {
    if (entry.second.rate > 0 && entry.second.elig != 0) victim = entry.first;
  }
  if (victim < 0) rep().fatal("port 0: no alloc with traffic to delete");
  wait_after_snapshot(env, 0);
  const uint32_t old_tag = (static_cast<uint32_t>(env.versions().current(0)->gen[victim]) << 10) |
                           static_cast<uint32_t>(victim);
  const uint32_t before = env.read_checked(port_reg(0, kPortCntBadTag));
  rep().info("port 0: deleting alloc %d, tag %u.%u, CNT_BAD_TAG %u", victim, old_tag >> 10, victim, before);

  uint64_t applied_at = 0;
  std::vector<uint64_t> accepted;
  env.set_snap_hook([&](int port, const FrameEvent& event, const gd::SnapInfo& info) {
    if (port == 0 && info.commit_applied && applied_at == 0) applied_at = event.cycle;
  });
  env.set_record_hook([&](int port, uint64_t beat, uint64_t cycle) {
    if (port == 0 && bits(beat, 63, 60) == kDescRecord && bits(beat, 57, 44) == old_tag) {
      accepted.push_back(cycle);
    }
  });

  // Offer one record of the old tag in each cycle around the boundary that applies the deletion
  fast_axil(env);
  env.delete_alloc(0, victim);
  env.commit(0);
  normal_axil(env);
  const uint64_t snap = env.timer(0).next_snapshot_estimate();
  env.rpt(0).set_gap_prob(0.0);
  env.set_step_hook([&](uint64_t cycle) {
    if (cycle + 4 < snap || cycle > snap + 4) return;
    RecordDesc r;
    r.report_valid = true;
    r.tag = old_tag;
    r.frame = env.timer(0).frame();
    r.occupancy = 4000;
    r.used = 20;
    env.rpt(0).push_front(encode_record(r));
  });
  run_frames(env, 1, "deletion applied");
  env.set_step_hook(nullptr);
  env.rpt(0).set_gap_prob(0.3);
  run_frames(env, 4, "late records");
  if (applied_at != snap) {
    rep().error("port 0: the deletion applied at cycle %llu, the boundary snapshot was %llu",
                static_cast<unsigned long long>(applied_at), static_cast<unsigned long long>(snap));
  }

  // Every old-tag record accepted from the boundary snapshot on is dropped
  uint64_t late = 0;
  std::string around;
  for (uint64_t cycle : accepted) {
    if (cycle >= applied_at) ++late;
    if (cycle + 4 >= applied_at && cycle <= applied_at + 4) {
      around += strf(" S%+lld", static_cast<long long>(cycle) - static_cast<long long>(applied_at));
    }
  }
  const uint32_t after = env.read_checked(port_reg(0, kPortCntBadTag));
  rep().info("port 0: %zu records of tag %u.%u accepted, %llu from the boundary on, near it at%s, "
             "CNT_BAD_TAG %u to %u", accepted.size(), old_tag >> 10, victim,
             static_cast<unsigned long long>(late), around.c_str(), before, after);
  if (after - before != late) {
    rep().error("port 0: CNT_BAD_TAG rose by %u, %llu records of the deleted alloc came after its "
                "deletion", after - before, static_cast<unsigned long long>(late));
  }
  if (late == 0 || late == accepted.size()) {
    rep().error("port 0: the records did not straddle the boundary snapshot");
  }
  env.set_snap_hook(nullptr);
  env.set_record_hook(nullptr);
  final_checks(env, {0});
  check_all_held(env, 0);
}

namespace {

constexpr int kMarkedAllocs = 16;

// Cycles of one table command, from the later of its address and data to its response
struct TableCommand {
  uint64_t boundary = 0;
  uint64_t taken = 0;
  uint64_t response = 0;

  uint64_t latency() const { return response - taken; }
};

void select_entry(Env& env, int port, int table, int index, const EntryWords& words) {
  for (int i = 0; i < 4; ++i) env.write(static_cast<uint16_t>(kRegTblData0 + 4 * i), words[i]);
  env.write(kRegTblSel, static_cast<uint32_t>(table) | (static_cast<uint32_t>(port) << 8) |
                            (static_cast<uint32_t>(index) << 16));
}

TableCommand finish_command(const AxilOpPtr& op, const char* what) {
  TableCommand command;
  command.taken = std::max(op->addr_cycle, op->data_cycle);
  command.response = op->resp_cycle;
  if (op->resp != kRespOkay) rep().error("%s: response %u", what, op->resp);
  return command;
}

// Reset, provision port 0 at N = 1 and run it for a few frames
PortBook warm_up_port(Env& env, uint64_t frames = 4) {
  env.set_watchdog(40 * 2 * kNominalPeriod);
  env.reset();
  std::set<int> reserved;
  PortBook book = provision(env, 0, small_shape(0, 20000), reserved);
  env.start_sync(0, 100, kNominalPeriod);
  run_frames(env, frames, "warm-up");
  fast_axil(env);
  return book;
}

// Write one entry while no copy runs
TableCommand command_outside_copy(Env& env, int port, int table, int index, const EntryWords& words) {
  select_entry(env, port, table, index, words);
  AxilOpPtr op = env.axil().post_write(kRegTblCmd, 2);
  env.wait_until([&] { return op->done; }, 10000, "a table command");
  TableCommand command = finish_command(op, "a table command outside a copy");
  rep().info("table command outside a copy: %llu cycles", static_cast<unsigned long long>(command.latency()));
  return command;
}

// Write one entry in the boundary cycle of a port 0 commit that copies the first marked allocs
TableCommand command_in_copy(Env& env, const PortBook& book, int port, int table, int index,
                             const EntryWords& words, const char* what) {
  AxilOpPtr op;
  uint64_t boundary = 0;
  env.set_snap_hook([&](int snap_port, const FrameEvent& event, const gd::SnapInfo& info) {
    if (snap_port != 0 || !info.commit_applied || op) return;
    boundary = event.cycle;
    op = env.axil().post_write(kRegTblCmd, 2);
  });
  wait_after_snapshot(env, 0);
  int marked = 0;
  for (const auto& entry : book.allocs) {
    if (marked++ == kMarkedAllocs) break;
    env.provision_alloc(0, entry.second);
  }
  env.commit(0);
  select_entry(env, port, table, index, words);
  env.wait_until([&] { return op && op->done; }, 3 * kNominalPeriod, what);
  env.set_snap_hook(nullptr);
  TableCommand command = finish_command(op, what);
  command.boundary = boundary;
  rep().info("%s: boundary %llu, command taken %llu, response %llu (%llu cycles)", what,
             static_cast<unsigned long long>(command.boundary), static_cast<unsigned long long>(command.taken),
             static_cast<unsigned long long>(command.response),
             static_cast<unsigned long long>(command.latency()));
  return command;
}

// A command of port 0 during its own copy is answered after the copy
void check_held(const TableCommand& held, uint64_t base) {
  const uint64_t copy_floor = held.boundary + kMarkedAllocs + kCalEntries;
  if (held.response <= copy_floor) {
    rep().error("port 0: the response came in cycle %llu, before the copy of %d marked entries and %d "
                "calendar entries could end (cycle %llu)", static_cast<unsigned long long>(held.response),
                kMarkedAllocs, kCalEntries, static_cast<unsigned long long>(copy_floor));
  }
  if (held.latency() <= base + kCalEntries) {
    rep().error("port 0: a command during its own copy took %llu cycles, %llu outside a copy",
                static_cast<unsigned long long>(held.latency()), static_cast<unsigned long long>(base));
  }
}

}  // namespace

// A table write during the commit copy of its port is held, one of another port is not
TB_TEST(test_table_write_held, "table_write_held", 704) {
  env.set_watchdog(60 * 2 * kNominalPeriod);
  env.reset();
  std::array<PortBook, 2> books;
  std::set<int> reserved[2];
  for (int p = 0; p < 2; ++p) books[p] = provision(env, p, small_shape(0, 20000 - 5000 * p), reserved[p]);
  for (int p = 0; p < 2; ++p) env.start_sync(p, 100 + 9001 * p, kNominalPeriod);
  run_frames(env, 4, "warm-up");
  fast_axil(env);

  // Latency of a command outside any copy
  const OnuSpec& changed = books[0].onus.begin()->second;
  EntryWords same = onu_words({true, changed.profile, false, changed.report_alloc, 0, 0, 0});
  const uint64_t base = command_outside_copy(env, 0, 1, changed.onu, same).latency();

  // Port 0: change the profile of one ONU during its copy
  const uint8_t old_profile = changed.profile;
  const uint8_t new_profile = static_cast<uint8_t>((old_profile + 1) % 3);
  std::map<uint64_t, std::set<uint32_t>> profiles;
  env.set_map_hook([&](int port, const std::vector<uint64_t>& beats) {
    if (port != 0 || beats.empty() || bits(beats[0], 63, 60) != kDescHeader) return;
    for (size_t i = 1; i < beats.size(); ++i) {
      const GrantDesc g = decode_grant(beats[i]);
      if (g.onu == static_cast<uint32_t>(changed.onu)) profiles[env.cycle()].insert(g.profile);
    }
  });
  const EntryWords moved = onu_words({true, new_profile, false, changed.report_alloc, 0, 0, 0});
  const TableCommand held =
      command_in_copy(env, books[0], 0, 1, changed.onu, moved, "port 0 ONU write during the port 0 copy");
  check_held(held, base);

  // Port 1: a command during the port 0 copy is not held
  const AllocSpec& other = books[1].allocs.begin()->second;
  const EntryWords words = sla_words({true, other.alloc_id, static_cast<uint32_t>(other.onu), other.elig,
                                      other.est_mode, 0, other.fixed, other.weight, other.assured,
                                      other.maximum});
  const TableCommand free_run =
      command_in_copy(env, books[0], 1, 0, other.index, words, "port 1 SLA write during the port 0 copy");
  if (free_run.latency() > base + 2) {
    rep().error("port 1: a command during the port 0 copy took %llu cycles, %llu outside a copy",
                static_cast<unsigned long long>(free_run.latency()), static_cast<unsigned long long>(base));
  }
  const uint64_t second_commit = free_run.boundary;

  // The held write went to the second commit, not the first
  run_frames(env, 2, "second commit in use");
  env.set_map_hook(nullptr);
  uint64_t old_maps = 0;
  uint64_t new_maps = 0;
  for (const auto& entry : profiles) {
    const bool after = entry.first > second_commit;
    const uint8_t want = after ? new_profile : old_profile;
    if (entry.second.size() != 1 || *entry.second.begin() != want) {
      rep().error("port 0: map ending in cycle %llu grants ONU %d profile %u, expected %u (held write "
                  "answered %llu, second commit %llu)", static_cast<unsigned long long>(entry.first),
                  changed.onu, *entry.second.begin(), want, static_cast<unsigned long long>(held.response),
                  static_cast<unsigned long long>(second_commit));
    }
    ++(after ? new_maps : old_maps);
  }
  rep().info("port 0: ONU %d granted in %llu maps with profile %u and %llu with profile %u", changed.onu,
             static_cast<unsigned long long>(old_maps), old_profile, static_cast<unsigned long long>(new_maps),
             new_profile);
  if (old_maps == 0 || new_maps == 0) rep().error("port 0: ONU %d was not granted on both sides", changed.onu);
  normal_axil(env);
  final_checks(env, {0, 1});
  for (int p = 0; p < 2; ++p) {
    check_commit_count(env, p);
    check_all_held(env, p);
  }
}

// An SLA write during the commit copy of its own port is held and waits for the next commit
TB_TEST(test_sla_write_held, "sla_write_held", 706) {
  PortBook book = warm_up_port(env);

  // Take the last alloc that the copy marks, and rewrite it unchanged to time a command
  auto last = book.allocs.begin();
  std::advance(last, std::min<size_t>(kMarkedAllocs, book.allocs.size()) - 1);
  AllocSpec changed = last->second;
  const auto entry_of = [](const AllocSpec& a) {
    return sla_words({true, a.alloc_id, static_cast<uint32_t>(a.onu), a.elig, a.est_mode, 0, a.fixed, a.weight,
                      a.assured, a.maximum});
  };
  const uint64_t base = command_outside_copy(env, 0, 0, changed.index, entry_of(changed)).latency();

  // Raise its fixed words during the port 0 copy
  const uint32_t old_fixed = changed.fixed;
  changed.fixed = old_fixed + 500;
  changed.maximum = std::max(changed.maximum, changed.fixed + changed.assured);
  rep().info("port 0: alloc %d fixed words %u to %u", changed.index, old_fixed, changed.fixed);
  const TableCommand held = command_in_copy(env, book, 0, 0, changed.index, entry_of(changed),
                                            "port 0 SLA write during the port 0 copy");
  check_held(held, base);
  run_frames(env, 2, "first commit in use");

  // Compare the maps of the next commit, which puts the held entry in use, with the model
  wait_after_snapshot(env, 0);
  env.commit(0);
  run_frames(env, 3, "second commit in use");
  normal_axil(env);
  final_checks(env, {0});
  check_commit_count(env, 0);
  check_all_held(env, 0);
}

// A commit is applied at its boundary while a table command of the port is still in progress
TB_TEST(test_commit_during_table_command, "commit_during_table_command", 705) {
  PortBook book = warm_up_port(env);

  uint64_t applied_at = 0;
  env.set_snap_hook([&](int port, const FrameEvent& event, const gd::SnapInfo& info) {
    if (port == 0 && info.commit_applied) applied_at = event.cycle;
  });

  // Delete an alloc and request a commit, then issue a table command the given cycles before the boundary
  for (const uint64_t lead : {uint64_t{400}, uint64_t{30}}) {
    wait_after_snapshot(env, 0);
    const int victim = book.allocs.rbegin()->first;
    const AllocSpec kept = book.allocs.begin()->second;
    env.delete_alloc(0, victim);
    book.allocs.erase(victim);
    const uint32_t before = env.read_checked(port_reg(0, kPortCommit)) >> 16;
    env.commit(0);
    const EntryWords words = sla_words({true, kept.alloc_id, static_cast<uint32_t>(kept.onu), kept.elig,
                                        kept.est_mode, 0, kept.fixed, kept.weight, kept.assured,
                                        kept.maximum});
    for (int i = 0; i < 4; ++i) env.write(static_cast<uint16_t>(kRegTblData0 + 4 * i), words[i]);
    env.write(kRegTblSel, static_cast<uint32_t>(kept.index) << 16);
    const uint64_t snap = env.timer(0).next_snapshot_estimate();
    env.wait_until([&] { return env.cycle() + lead >= snap; }, 2 * kNominalPeriod, "the command time");
    applied_at = 0;
    AxilOpPtr op = env.axil().post_write(kRegTblCmd, 2);
    env.wait_until([&] { return op->done && env.cycle() > snap + 300; }, kNominalPeriod, "the command");
    const uint32_t after = env.read_checked(port_reg(0, kPortCommit));
    rep().info("alloc %d deleted, table command taken %lld cycles before the boundary and answered %lld "
               "cycles after it, COMMIT 0x%08x", victim,
               static_cast<long long>(snap) - static_cast<long long>(std::max(op->addr_cycle, op->data_cycle)),
               static_cast<long long>(op->resp_cycle) - static_cast<long long>(snap), after);
    if (applied_at != snap || (after & 1) != 0 || (after >> 16) != before + 1) {
      rep().error("the commit requested before the command was not applied at the boundary in cycle %llu "
                  "(COMMIT 0x%08x, %u applied before)", static_cast<unsigned long long>(snap), after, before);
    }
    run_frames(env, 2, "after the commit");
  }
  env.set_snap_hook(nullptr);
  normal_axil(env);
  final_checks(env, {0});
  check_commit_count(env, 0);
  check_all_held(env, 0);
}

namespace {

constexpr int kBoundaryKinds = 5;
constexpr int kKindProfile0 = 3;
constexpr int kKindPortCtrl = 4;
const char* const kBoundaryNames[kBoundaryKinds] = {"SLA entry", "ONU entry", "calendar entry", "PROFILE0",
                                                    "PORT_CTRL"};

// Next value of each changed entry or register, written by one aimed write
class BoundaryChanges {
 public:
  BoundaryChanges(Env& env, PortBook& book)
      : env_(env), book_(book), alloc_(book.allocs.begin()->second), onu_(book.onus.at(alloc_.onu)),
        cal_(book.cal[0]), base_fixed_(alloc_.fixed), base_size_(cal_.fixed_size),
        base_guard_(book.setup.profile[0].guard) {}

  // Load the table window for a change of one kind, or for a rewrite of the value in use, and
  // return the address and data of the write to aim
  std::pair<uint16_t, uint32_t> prepare(int kind, bool change) {
    const uint32_t step = change ? ++changes_[kind] % 2 : changes_[kind] % 2;
    switch (kind) {
      case 0:
        alloc_.fixed = base_fixed_ + (changes_[kind] ? 20 + 37 * step : 0);
        alloc_.maximum = std::max(alloc_.maximum, alloc_.fixed + alloc_.assured);
        select_entry(env_, 0, 0, alloc_.index,
                     sla_words({true, alloc_.alloc_id, static_cast<uint32_t>(alloc_.onu), alloc_.elig,
                                alloc_.est_mode, alloc_.timing, alloc_.fixed, alloc_.weight, alloc_.assured,
                                alloc_.maximum}));
        return {kRegTblCmd, 2};
      case 1:
        if (change) onu_.profile = static_cast<uint8_t>((onu_.profile + 1) % 3);
        select_entry(env_, 0, 1, onu_.onu,
                     onu_words({true, onu_.profile, false, onu_.report_alloc, onu_.doze_frames,
                                onu_.sleep_frames, onu_.aware_frames}));
        return {kRegTblCmd, 2};
      case 2:
        cal_.fixed_size = static_cast<uint16_t>(base_size_ + 11 * step);
        select_entry(env_, 0, 2, 10,
                     cal_words({cal_.alloc, cal_.valid, cal_.interval, cal_.fixed_size, cal_.phase,
                                cal_.default_size, cal_.max_size}));
        return {kRegTblCmd, 2};
      case 3: {
        gd::Profile& prof = book_.setup.profile[0];
        prof.guard = static_cast<uint8_t>(base_guard_ + 3 * step);
        return {port_reg(0, kPortProfile0), prof.guard | (static_cast<uint32_t>(prof.preamble) << 8) |
                                                (static_cast<uint32_t>(prof.fec) << 16)};
      }
      default:
        if (change) book_.setup.rate = book_.setup.rate == 2 ? 1 : 2;
        return {port_reg(0, kPortCtrl),
                book_.setup.rate | (static_cast<uint32_t>(book_.setup.cycle_code) << 4)};
    }
  }

  std::string describe(int kind) const {
    switch (kind) {
      case 0: return strf("alloc %d fixed %u", alloc_.index, alloc_.fixed);
      case 1: return strf("ONU %d profile %u", onu_.onu, onu_.profile);
      case 2: return strf("entry 10 fixed size %u", cal_.fixed_size);
      case 3: return strf("guard %u", book_.setup.profile[0].guard);
      default: return strf("rate %u", book_.setup.rate);
    }
  }

 private:
  Env& env_;
  PortBook& book_;
  AllocSpec alloc_;
  OnuSpec onu_;
  gd::CalEntry cal_;
  uint32_t base_fixed_;
  uint16_t base_size_;
  uint8_t base_guard_;
  std::array<uint32_t, kBoundaryKinds> changes_{};
};

// Cycles from posting a write of one kind to its response, away from any snapshot
uint64_t write_latency(Env& env, BoundaryChanges& changes, int kind) {
  const std::pair<uint16_t, uint32_t> write = changes.prepare(kind, false);
  const uint64_t posted = env.cycle();
  AxilOpPtr op = env.axil().post_write(write.first, write.second);
  env.wait_until([&] { return op->done; }, 10000, "a calibration write");
  if (op->resp != kRespOkay) rep().error("%s: calibration write response %u", kBoundaryNames[kind], op->resp);
  return op->resp_cycle - posted;
}

}  // namespace

// Table entries and shadow port registers changed by writes answered in the boundary cycle of a
// commit and in the cycles beside it
TB_TEST(test_commit_boundary_writes, "commit_boundary_writes", 711) {
  static const int64_t kAims[] = {0, -1, 1};
  const uint64_t rounds = scaled(8, args);
  PortBook book = warm_up_port(env, 2);
  env.set_watchdog((rounds + 12) * 2 * kNominalPeriod);
  BoundaryChanges changes(env, book);

  // Request a commit early in each frame, then aim one changed write at the next boundary. The
  // first rounds aim every kind at the boundary cycle, the later ones at the cycles beside it.
  std::array<uint64_t, kBoundaryKinds> latency{};
  std::array<std::map<int64_t, uint64_t>, kBoundaryKinds> landed;
  for (uint64_t round = 0; round < rounds; ++round) {
    const int kind = static_cast<int>(round % kBoundaryKinds);
    const uint64_t side = 1 + (round % kBoundaryKinds + round / kBoundaryKinds) % 2;
    const int64_t aim = kAims[round < kBoundaryKinds ? 0 : side];
    if (env.cycle() > env.timer(0).last_snapshot() + kNominalPeriod / 2) wait_after_snapshot(env, 0);
    env.commit(0);

    // Time every kind of write in the first frame, away from the snapshot
    if (round == 0) {
      env.run(2000);
      for (int timed = 0; timed < kBoundaryKinds; ++timed) {
        latency[timed] = write_latency(env, changes, timed);
        rep().info("%s: write answered %llu cycles after it was posted", kBoundaryNames[timed],
                   static_cast<unsigned long long>(latency[timed]));
      }
    }

    const std::pair<uint16_t, uint32_t> write = changes.prepare(kind, true);
    const uint64_t boundary = env.timer(0).next_snapshot_estimate();
    const uint64_t post = static_cast<uint64_t>(static_cast<int64_t>(boundary) + aim) - latency[kind];
    env.wait_until([&] { return env.cycle() >= post; }, 2 * kNominalPeriod, "the aimed cycle");
    AxilOpPtr op = env.axil().post_write(write.first, write.second);
    env.wait_until([&] { return op->done; }, kNominalPeriod, "the aimed write");
    if (op->resp != kRespOkay) rep().error("%s: aimed write response %u", kBoundaryNames[kind], op->resp);
    const int64_t at = static_cast<int64_t>(op->resp_cycle) - static_cast<int64_t>(boundary);
    ++landed[kind][at];
    rep().info("round %llu: %s, %s, aimed at S%+lld, answered at S%+lld", static_cast<unsigned long long>(round),
               kBoundaryNames[kind], changes.describe(kind).c_str(), static_cast<long long>(aim),
               static_cast<long long>(at));

    // Follow the latency of a write that the boundary did not hold
    if (at < 0) latency[kind] = op->resp_cycle - post;
  }

  // Commit the writes of the last boundary and check the map that uses them
  if (env.cycle() > env.timer(0).last_snapshot() + kNominalPeriod / 2) wait_after_snapshot(env, 0);
  env.commit(0);
  env.run(kNominalPeriod + 10000);

  // Print where the responses landed, and fail a kind that never reached the boundary cycle
  for (int kind = 0; kind < kBoundaryKinds; ++kind) {
    std::string line;
    for (const auto& entry : landed[kind]) {
      line += strf(" S%+lld:%llu", static_cast<long long>(entry.first),
                   static_cast<unsigned long long>(entry.second));
    }
    rep().info("%s: responses at%s", kBoundaryNames[kind], line.c_str());
    if (!landed[kind].count(0)) {
      rep().error("%s: no write response landed in the boundary cycle", kBoundaryNames[kind]);
    }
  }
  normal_axil(env);
  final_checks(env, {0});
  check_commit_count(env, 0);
  check_all_held(env, 0);
}

// PROFILE0 and PORT_CTRL writes answered in the cycle before a boundary with a commit, in the
// boundary cycle and in the cycle after it
TB_TEST(test_boundary_profile_ctrl, "boundary_profile_ctrl", 712) {
  static const int kKinds[] = {kKindProfile0, kKindPortCtrl};
  static const int64_t kAims[] = {-1, 0, 1};
  constexpr int kAttempts = 3;
  (void)args;
  PortBook book = warm_up_port(env, 2);
  env.set_watchdog((std::size(kKinds) * std::size(kAims) * kAttempts + 12) * 2 * kNominalPeriod);
  BoundaryChanges changes(env, book);

  // Time both writes away from the snapshot
  env.run(2000);
  std::array<uint64_t, kBoundaryKinds> latency{};
  for (int kind : kKinds) {
    latency[kind] = write_latency(env, changes, kind);
    rep().info("%s: write answered %llu cycles after it was posted", kBoundaryNames[kind],
               static_cast<unsigned long long>(latency[kind]));
  }

  // Request a commit early in each frame, then aim one changed write at the next boundary, and
  // aim again when the response came in another cycle
  std::array<std::map<int64_t, uint64_t>, kBoundaryKinds> landed;
  uint64_t round = 0;
  for (size_t index = 0, attempt = 0; index < std::size(kKinds) * std::size(kAims); ++round) {
    const int kind = kKinds[index / std::size(kAims)];
    const int64_t aim = kAims[index % std::size(kAims)];
    if (env.cycle() > env.timer(0).last_snapshot() + kNominalPeriod / 2) wait_after_snapshot(env, 0);
    env.commit(0);
    const std::pair<uint16_t, uint32_t> write = changes.prepare(kind, true);
    const uint64_t boundary = env.timer(0).next_snapshot_estimate();
    const uint64_t post = static_cast<uint64_t>(static_cast<int64_t>(boundary) + aim) - latency[kind];
    env.wait_until([&] { return env.cycle() >= post; }, 2 * kNominalPeriod, "the aimed cycle");
    AxilOpPtr op = env.axil().post_write(write.first, write.second);
    env.wait_until([&] { return op->done; }, kNominalPeriod, "the aimed write");
    if (op->resp != kRespOkay) rep().error("%s: aimed write response %u", kBoundaryNames[kind], op->resp);
    const int64_t at = static_cast<int64_t>(op->resp_cycle) - static_cast<int64_t>(boundary);
    ++landed[kind][at];
    rep().info("round %llu: %s, %s, aimed at S%+lld, answered at S%+lld", static_cast<unsigned long long>(round),
               kBoundaryNames[kind], changes.describe(kind).c_str(), static_cast<long long>(aim),
               static_cast<long long>(at));
    if (at != aim) latency[kind] = static_cast<uint64_t>(static_cast<int64_t>(latency[kind]) + at - aim);
    if (at == aim || ++attempt == kAttempts) {
      ++index;
      attempt = 0;
    }
  }

  // Commit the writes of the last boundary and check the maps that use them
  if (env.cycle() > env.timer(0).last_snapshot() + kNominalPeriod / 2) wait_after_snapshot(env, 0);
  env.commit(0);
  env.run(kNominalPeriod + 10000);

  // Print where the responses landed, and fail an aim that no response reached
  for (int kind : kKinds) {
    std::string line;
    for (const auto& entry : landed[kind]) {
      line += strf(" S%+lld:%llu", static_cast<long long>(entry.first),
                   static_cast<unsigned long long>(entry.second));
    }
    rep().info("%s: responses at%s", kBoundaryNames[kind], line.c_str());
    for (int64_t aim : kAims) {
      if (!landed[kind].count(aim)) {
        rep().error("%s: no write response landed at S%+lld", kBoundaryNames[kind], static_cast<long long>(aim));
      }
    }
  }
  normal_axil(env);
  final_checks(env, {0});
  check_commit_count(env, 0);
  check_all_held(env, 0);
}

// A calendar write that gives port 0 its first valid calendar entry, answered in the boundary
// cycle of a commit so that the entry is stored after the copies, then a PROFILE0 write while the
// copies run. The next commit is judged with the new profile: 12 words of overhead and 9,300
// payload words fit the 9,720 words of a 2.5G frame, so the commit applies. With the profile
// before the write, 510 words of overhead, it would not fit.
TB_TEST(test_calendar_store_profile, "calendar_store_profile", 714) {
  constexpr int kAttempts = 4;
  constexpr uint32_t kSize = 9300;
  (void)args;
  env.set_watchdog(60 * 2 * kNominalPeriod);
  env.reset();
  PlanShape shape = small_shape(0, 20000);
  shape.rate = 1;
  shape.load = 0.3;
  PortPlan plan = make_plan(env.rng(), shape);
  plan.setup.profile[0] = gd::Profile{};
  plan.setup.profile[0].guard = 255;
  plan.setup.profile[0].preamble = 255;
  std::set<int> used_allocs;
  std::set<int> used_onus;
  for (size_t i = 0; i < plan.onus.size(); ++i) {
    plan.onus[i].profile = static_cast<uint8_t>(1 + i % 2);
    used_onus.insert(plan.onus[i].onu);
    used_allocs.insert(plan.onus[i].report_alloc);
  }
  for (const AllocSpec& a : plan.allocs) used_allocs.insert(a.index);
  int cal_onu = kOnus - 1;
  while (used_onus.count(cal_onu)) --cal_onu;
  std::vector<int> free;
  for (int i = kAllocs - 1; i >= 0 && free.size() < 2; --i) {
    if (!used_allocs.count(i)) free.push_back(i);
  }
  apply_plan(env, 0, plan);
  fast_axil(env);
  OnuSpec onu;
  onu.onu = cal_onu;
  onu.profile = 0;
  onu.calendar = true;
  onu.report_alloc = static_cast<uint16_t>(free[1]);
  onu.eqd = kNominalPeriod;
  env.provision_onu(0, onu);
  AllocSpec cal_alloc;
  cal_alloc.index = free[0];
  cal_alloc.onu = cal_onu;
  cal_alloc.alloc_id = 0x3000;
  cal_alloc.timing = 1;
  cal_alloc.maximum = 20000;
  env.provision_alloc(0, cal_alloc);
  env.commit(0);
  normal_axil(env);
  env.start_sync(0, 100, kNominalPeriod);
  run_frames(env, 3, "lock");

  // Time a calendar command that leaves entry 1 invalid, away from the snapshots
  wait_after_snapshot(env, 0);
  fast_axil(env);
  const EntryWords unused = cal_words({static_cast<uint32_t>(free[0]), false, 0, kSize, 0, 0, 0});
  select_entry(env, 0, 2, 1, unused);
  uint64_t posted = env.cycle();
  AxilOpPtr timed = env.axil().post_write(kRegTblCmd, 2);
  env.wait_until([&] { return timed->done; }, 10000, "the timed calendar command");
  uint64_t latency = timed->resp_cycle - posted;
  rep().info("calendar command answered %u, %llu cycles after it was posted", timed->resp,
             static_cast<unsigned long long>(latency));

  // Aim the command that makes entry 0 valid at the boundary cycle of a commit, then write PROFILE0
  bool reached = false;
  for (int attempt = 0; attempt < kAttempts && !reached; ++attempt) {
    wait_after_snapshot(env, 0);
    env.commit(0);
    select_entry(env, 0, 2, 0, cal_words({static_cast<uint32_t>(free[0]), true, 0, kSize, 0, 0, 0}));
    const uint64_t boundary = env.timer(0).next_snapshot_estimate();
    const uint64_t post = boundary - latency;
    env.wait_until([&] { return env.cycle() >= post; }, 2 * kNominalPeriod, "the aimed cycle");
    AxilOpPtr op = env.axil().post_write(kRegTblCmd, 2);
    env.wait_until([&] { return op->done; }, kNominalPeriod, "the aimed calendar command");
    const int64_t at = static_cast<int64_t>(op->resp_cycle) - static_cast<int64_t>(boundary);
    rep().info("attempt %d: calendar entry 0 of %u words made valid, answered %u at S%+lld", attempt, kSize,
               op->resp, static_cast<long long>(at));
    if (at == 0) {
      AxilOpPtr prof = env.axil().post_write(port_reg(0, kPortProfile0), 4u | (8u << 8));
      env.wait_until([&] { return prof->done; }, kNominalPeriod, "the PROFILE0 write");
      rep().info("PROFILE0 guard 4 preamble 8 answered %u at S%+lld", prof->resp,
                 static_cast<long long>(static_cast<int64_t>(prof->resp_cycle) - static_cast<int64_t>(boundary)));
      reached = true;
      break;
    }

    // Make entry 0 invalid again and follow the latency
    latency = static_cast<uint64_t>(static_cast<int64_t>(latency) + at);
    wait_after_snapshot(env, 0);
    select_entry(env, 0, 2, 0, unused);
    AxilOpPtr undo = env.axil().post_write(kRegTblCmd, 2);
    env.wait_until([&] { return undo->done; }, kNominalPeriod, "the undo command");
    env.commit(0);
    run_frames(env, 1, "undo");
  }
  if (!reached) rep().error("no calendar command was answered in the boundary cycle");

  // Commit the entry and the profile, and compare COMMIT and the maps with the model
  run_frames(env, 1, "the copies of the aimed boundary");
  wait_after_snapshot(env, 0);
  env.commit(0);
  run_frames(env, 2, "the commit of the entry and the profile");
  const uint32_t commit = env.read_checked(port_reg(0, kPortCommit));
  rep().info("COMMIT 0x%08x after the commit of the entry and the profile", commit);
  normal_axil(env);

  // Read the counters half a frame after the boundary. The model counts the overcommit and the
  // shortened bursts of a cycle at its boundary, the design once the cycle's job has run.
  env.run(kNominalPeriod / 2);
  final_checks(env, {0});
  check_commit_count(env, 0);
}

}  // namespace tb
