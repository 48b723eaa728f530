// Harness self test: every checker flags a broken map

#include "tb_framer.h"
#include "tb_report.h"
#include "tb_tables.h"
#include "tb_test.h"

namespace tb {

namespace {

constexpr int kPort = 1;
constexpr uint32_t kOnuA = 3;
constexpr uint32_t kOnuB = 9;
constexpr uint32_t kAllocA = 10;
constexpr uint32_t kAllocB = 20;
constexpr uint32_t kOnuC = 1;
constexpr uint32_t kAllocC = 30;

// Committed versions that the same writes give, for the mixed-settings checker
VersionTracker& self_versions() {
  static VersionTracker versions;
  return versions;
}

void model_write(gd::Model& model, uint64_t& cycle, uint16_t addr, uint32_t data) {
  self_versions().write(addr, data, 0xF, kRespOkay, cycle);
  model.reg_write(addr, data, cycle++);
}

void model_table(gd::Model& model, uint64_t& cycle, int table, int index, const EntryWords& words) {
  for (int i = 0; i < 4; ++i) model_write(model, cycle, static_cast<uint16_t>(kRegTblData0 + 4 * i), words[i]);
  model_write(model, cycle, kRegTblSel, static_cast<uint32_t>(table) | (kPort << 8) |
                                            (static_cast<uint32_t>(index) << 16));
  model_write(model, cycle, kRegTblCmd, 2);
}

GrantDesc grant(uint32_t onu, uint32_t alloc, uint32_t start, uint32_t size, bool first) {
  GrantDesc g;
  g.profile = onu == kOnuA ? 0 : 1;
  g.burst_first = first;
  g.report_request = true;
  g.tag = alloc;
  g.onu = onu;
  g.start = start;
  g.size = size;
  return g;
}

// Feed one map and count the errors it raises
uint64_t feed(Framer& framer, const gd::PortCfg& cfg, uint16_t frame, uint64_t& cycle,
              const std::vector<uint64_t>& seen, const std::vector<uint64_t>& expected,
              const std::vector<uint8_t>& power, VersionPtr version = nullptr) {
  ExpectedMap map;
  map.version = std::move(version);
  map.frame = frame;
  map.snapshot_cycle = cycle;
  map.cycle_id = 0;
  map.beats = expected;
  map.cfg = cfg;
  map.info.power = power;
  framer.expect(map);
  rep().mute(true);
  for (size_t i = 0; i < seen.size(); ++i) framer.beat(seen[i], i + 1 == seen.size(), ++cycle);
  framer.deadline(frame, cycle + 20000);
  framer.real_edge(cycle + 30000);
  cycle += 60000;
  const uint64_t errors = rep().muted_errors();
  rep().mute(false);
  return errors;
}

GrantDesc report_grant(uint32_t start, uint32_t size) {
  GrantDesc g = grant(kOnuB, kAllocB, start, size, true);
  g.kind = 2;
  return g;
}

GrantDesc calendar_grant(uint32_t start, uint32_t size) {
  GrantDesc g = grant(kOnuC, kAllocC, start, size, true);
  g.kind = 1;
  g.profile = 0;
  g.report_request = false;
  return g;
}

std::vector<uint64_t> with_header(uint16_t frame, const std::vector<GrantDesc>& grants) {
  std::vector<uint64_t> beats = {encode_header(kPort, frame, static_cast<uint32_t>(grants.size()))};
  for (const GrantDesc& g : grants) beats.push_back(encode_grant(g));
  return beats;
}

}  // namespace

TB_TEST(test_harness_selftest, "harness_selftest", 1) {
  (void)env;
  (void)args;

  // Active ONUs and allocs in the model, committed at a snapshot
  gd::Model model(kPorts, kOnus, kAllocs);
  self_versions().reset();
  uint64_t cycle = 10;
  model_write(model, cycle, port_reg(kPort, kPortCtrl), 2);
  model_write(model, cycle, port_reg(kPort, kPortProfile0), 8 | (12 << 8));
  model_write(model, cycle, port_reg(kPort, kPortProfile0 + 4), 4 | (20 << 8) | (1 << 16));
  OnuFields onu;
  onu.report_alloc = kAllocA;
  model_table(model, cycle, 1, kOnuA, onu_words(onu));
  onu.profile = 1;
  onu.report_alloc = kAllocB;
  model_table(model, cycle, 1, kOnuB, onu_words(onu));
  SlaFields sla;
  sla.onu = kOnuA;
  sla.alloc_id = 1;
  sla.maximum = 5000;
  sla.assured = 100;
  model_table(model, cycle, 0, kAllocA, sla_words(sla));
  sla.onu = kOnuB;
  sla.alloc_id = 2;
  model_table(model, cycle, 0, kAllocB, sla_words(sla));
  OnuFields calendar_onu;
  calendar_onu.calendar = true;
  calendar_onu.report_alloc = kAllocC;
  model_table(model, cycle, 1, kOnuC, onu_words(calendar_onu));
  SlaFields calendar_sla;
  calendar_sla.onu = kOnuC;
  calendar_sla.alloc_id = 3;
  calendar_sla.maximum = 1;
  calendar_sla.timing = 1;
  model_table(model, cycle, 0, kAllocC, sla_words(calendar_sla));
  model_write(model, cycle, port_reg(kPort, kPortCommit), 1);
  const gd::SnapInfo info = model.snapshot(kPort, cycle + 10, 1);
  const VersionPtr first = self_versions().snapshot(kPort, cycle + 10, 1, true, info.commit_applied,
                                                    info.commit_refused);
  cycle += 100;
  const gd::PortCfg cfg = model.active_cfg(kPort);
  if (!model.active_onu(kPort, kOnuA).valid || cfg.frame_words() != kFrameWords10G) {
    rep().fatal("the model did not take the self-test provisioning");
  }

  // A second version moves ONU B to profile 0 and deletes alloc A, without the model
  gd::Model other(kPorts, kOnus, kAllocs);
  uint64_t other_cycle = cycle;
  OnuFields moved;
  moved.report_alloc = kAllocB;
  model_table(other, other_cycle, 1, kOnuB, onu_words(moved));
  SlaFields deleted;
  deleted.valid = false;
  model_table(other, other_cycle, 0, kAllocA, sla_words(deleted));
  model_write(other, other_cycle, port_reg(kPort, kPortCommit), 1);
  const VersionPtr second = self_versions().snapshot(kPort, other_cycle + 10, 2, true, true, false);
  cycle = other_cycle + 100;

  Framer framer(kPort, model);
  struct Case {
    const char* what;
    std::vector<uint64_t> seen;
    std::vector<uint64_t> expected;
    bool flagged;
    VersionPtr version;
    std::vector<uint8_t> power;
  };
  std::vector<Case> cases;
  uint16_t frame = 2;

  // Give each case its own frame number, as consecutive maps have
  auto add = [&](const char* what, const std::vector<uint64_t>& seen,
                 const std::vector<uint64_t>& expected, bool flagged, VersionPtr version = nullptr,
                 const std::vector<uint8_t>& power = std::vector<uint8_t>(kOnus, gd::kClassAwake)) {
    const uint16_t number = static_cast<uint16_t>(2 + cases.size());
    auto renumber = [number](std::vector<uint64_t> beats) {
      for (uint64_t& beat : beats) {
        if (bits(beat, 63, 60) != kDescGrant) beat = (beat & ~field(0xFFFF, 55, 40)) | field(number, 55, 40);
      }
      return beats;
    };
    cases.push_back({what, renumber(seen), renumber(expected), flagged, std::move(version), power});
  };

  // A clean map: ONU A at 20, ONU B after A's burst with FEC words and its overhead
  const std::vector<GrantDesc> clean = {grant(kOnuA, kAllocA, 20, 100, true),
                                        grant(kOnuA, kAllocA + 1024, 120, 50, false),
                                        grant(kOnuB, kAllocB, 170 + 24, 108, true)};
  add("clean map", with_header(frame, clean), with_header(frame, clean), false);
  std::vector<GrantDesc> g = clean;
  g[2].start = 170 + 23;
  add("bursts overlap by one word", with_header(frame, g), with_header(frame, g), true);
  g = clean;
  g[1].start = 121;
  add("gap inside a burst", with_header(frame, g), with_header(frame, g), true);
  g = clean;
  g[2].start = kFrameWords10G - 123;
  add("burst past the frame end", with_header(frame, g), with_header(frame, g), true);
  g = clean;
  g[2].start = kFrameWords10G - 124;
  add("burst ending at the frame end", with_header(frame, g), with_header(frame, g), false);
  g = clean;
  g[2] = grant(kOnuA, kAllocA, 400, 10, true);
  add("second burst of one ONU", with_header(frame, g), with_header(frame, g), true);
  g = clean;
  g[2].profile = 0;
  add("grant with the wrong profile", with_header(frame, g), with_header(frame, g), true);
  std::vector<uint64_t> bad_count = with_header(frame, clean);
  bad_count[0] = encode_header(kPort, frame, 2);
  add("header count", bad_count, bad_count, true);
  g = clean;
  g[0].size = 101;
  g[1].start = 121;
  add("one beat differs from the model", with_header(frame, g), with_header(frame, clean), true);

  // Calendar grant of ONU C ahead of ONU A's dynamic burst
  const std::vector<GrantDesc> calendar = {calendar_grant(20, 30), grant(kOnuA, kAllocA, 70, 100, true)};
  add("calendar grant, then dynamic", with_header(frame, calendar), with_header(frame, calendar), false);
  g = calendar;
  g[1].start = 69;
  add("calendar burst overlaps dynamic", with_header(frame, g), with_header(frame, g), true);
  g = {grant(kOnuA, kAllocA, 20, 100, true), calendar_grant(140, 30)};
  add("calendar grant after dynamic", with_header(frame, g), with_header(frame, g), true);
  g = calendar;
  g[0].report_request = true;
  add("calendar grant with report request", with_header(frame, g), with_header(frame, g), true);
  g = calendar;
  g[1].kind = 1;
  g[1].report_request = false;
  add("calendar grant of a dynamic ONU", with_header(frame, g), with_header(frame, g), true);
  std::vector<uint64_t> trunc = with_header(frame, clean);
  trunc.resize(2);
  trunc.push_back(encode_trunc(kPort, frame, 2));
  add("truncation marker count", trunc, trunc, true);

  // A map held to the version that it comes from, whose commit took every alloc to generation 1
  std::vector<GrantDesc> versioned = clean;
  for (GrantDesc& grant : versioned) grant.tag = (1u << 10) | (grant.tag & 0x3FF);
  add("map of its committed version", with_header(frame, versioned), with_header(frame, versioned), false,
      first);
  add("map of the version before", with_header(frame, versioned), with_header(frame, versioned), true,
      second);
  g = versioned;
  g[2].profile = 0;
  add("profile of the next version", with_header(frame, g), with_header(frame, g), true, first);
  g = versioned;
  g[0].tag = kAllocA;
  add("generation of the version before", with_header(frame, g), with_header(frame, g), true, first);


  // Report grant of ONU B with FEC, then ONU A's dynamic burst, with power states
  std::vector<GrantDesc> report = {report_grant(24, 4), grant(kOnuA, kAllocA, 56, 100, true)};
  report[0].tag = (static_cast<uint32_t>(model.est(kPort, kAllocB).gen) << 10) | kAllocB;
  add("report grant, then dynamic", with_header(frame, report), with_header(frame, report), false);
  g = report;
  g[0].size = 5;
  g[1].start = 57;
  add("report grant of the wrong size", with_header(frame, g), with_header(frame, g), true);
  g = report;
  g[1] = grant(kOnuB, kAllocB, 36, 50, false);
  add("report grant sharing a burst", with_header(frame, g), with_header(frame, g), true);
  std::vector<uint8_t> power(kOnus, gd::kClassAwake);
  power[kOnuB] = gd::kClassAware;
  add("report grant in the aware phase", with_header(frame, report), with_header(frame, report), false, nullptr, power);
  power[kOnuA] = gd::kClassAware;
  add("dynamic grant in the aware phase", with_header(frame, report), with_header(frame, report), true, nullptr, power);
  power[kOnuA] = gd::kClassAwake;
  power[kOnuB] = gd::kClassAsleep;
  add("report grant in the sleep phase", with_header(frame, report), with_header(frame, report), true, nullptr, power);


  for (Case& c : cases) {
    const uint64_t errors = feed(framer, cfg, frame, cycle, c.seen, c.expected, c.power, c.version);
    frame = static_cast<uint16_t>(frame + 1);
    const bool flagged = errors != 0;
    rep().info("%-34s %llu errors, %s", c.what, static_cast<unsigned long long>(errors),
               flagged == c.flagged ? "as expected" : "WRONG");
    if (flagged != c.flagged) rep().error("checker case '%s' was %sflagged", c.what, flagged ? "" : "not ");
  }

  // Window checker: grants inside a window, in this frame and in the frame it runs into
  {
    gd::PortCfg window_cfg = cfg;
    window_cfg.discovery_words = 1000;
    GrantDesc window;
    window.kind = 3;
    window.burst_first = true;
    window.tag = 0;
    window.onu = gd::kDiscoveryOnu;
    window.size = window_cfg.window_grant_words;
    struct WindowCase {
      const char* what;
      uint32_t window_start;
      uint32_t dynamic_start;
      bool flagged;
    };
    // A window at word 500 spans 500 to 1500, one at 38,380 runs 500 words into the next frame
    static const WindowCase kWindowCases[] = {
        {"window, then a burst after it", 500, 1520, false},
        {"burst inside a window", 500, 1400, true},
        {"window into the next frame", 38380, 0, false},
        {"burst inside the window's spill", 0, 300, true},
        {"burst after the window's spill", 0, 520, false},
    };
    std::vector<uint8_t> asleep(gd::kMaxOnus, gd::kClassAwake);
    asleep[gd::kDiscoveryOnu] = gd::kClassAsleep;
    for (const WindowCase& c : kWindowCases) {
      std::vector<GrantDesc> grants;
      if (c.window_start) {
        window.start = static_cast<uint16_t>(c.window_start + window_cfg.overhead(0));
        grants.push_back(window);
      }
      if (c.dynamic_start) grants.push_back(grant(kOnuA, kAllocA, c.dynamic_start, 100, true));
      const uint64_t errors = feed(framer, window_cfg, frame, cycle, with_header(frame, grants),
                                   with_header(frame, grants), asleep);
      frame = static_cast<uint16_t>(frame + 1);
      rep().info("%-34s %llu errors, %s", c.what, static_cast<unsigned long long>(errors),
                 (errors != 0) == c.flagged ? "as expected" : "WRONG");
      if ((errors != 0) != c.flagged) rep().error("window case '%s' was %sflagged", c.what, errors ? "" : "not ");
    }

    // Window field, kind, size, sleep and one-burst cases, with 6 window grant words and REPORT 4
    window_cfg.window_grant_words = 6;
    window.start = static_cast<uint16_t>(500 + window_cfg.overhead(0));
    window.size = 6;
    GrantDesc ranging = window;
    ranging.tag = kWindowRangingBit;
    ranging.onu = 255;
    struct FieldCase {
      const char* what;
      GrantDesc window;
      bool onu_a_burst;
      bool onu_asleep;
      bool flagged;
    };
    GrantDesc reserved = window;
    reserved.tag = 0x1000;
    GrantDesc named = window;
    named.onu = 0;
    GrantDesc report_sized = ranging;
    report_sized.size = window_cfg.report_words;
    GrantDesc ranging_a = ranging;
    ranging_a.onu = kOnuA;
    const FieldCase kFieldCases[] = {
        {"discovery grant of 6 words", window, false, false, false},
        {"ranging grant to ONU 255", ranging, false, false, false},
        {"ranging grant to ONU 255 asleep", ranging, false, true, true},
        {"window field bit 52 set", reserved, false, false, true},
        {"discovery grant naming ONU 0", named, false, false, true},
        {"window grant of REPORT words", report_sized, false, false, true},
        {"ranging grant and a burst of its ONU", ranging_a, true, false, true},
        {"discovery grant and a burst of ONU A", window, true, false, false},
    };
    for (const FieldCase& c : kFieldCases) {
      std::vector<GrantDesc> grants = {c.window};
      if (c.onu_a_burst) grants.push_back(grant(kOnuA, kAllocA, 1520, 100, true));
      std::vector<uint8_t> states(kOnus, gd::kClassAwake);
      if (c.onu_asleep) states[c.window.onu] = gd::kClassAsleep;
      const uint64_t errors = feed(framer, window_cfg, frame, cycle, with_header(frame, grants),
                                   with_header(frame, grants), states);
      frame = static_cast<uint16_t>(frame + 1);
      rep().info("%-34s %llu errors, %s", c.what, static_cast<unsigned long long>(errors),
                 (errors != 0) == c.flagged ? "as expected" : "WRONG");
      if ((errors != 0) != c.flagged) rep().error("window case '%s' was %sflagged", c.what, errors ? "" : "not ");
    }
  }

  // Release margin below 8,500 cycles
  {
    ExpectedMap map;
    map.frame = frame;
    map.snapshot_cycle = cycle;
    map.beats = with_header(frame, clean);
    map.cfg = cfg;
    framer.expect(map);
    rep().mute(true);
    for (size_t i = 0; i < map.beats.size(); ++i) framer.beat(map.beats[i], i + 1 == map.beats.size(), ++cycle);
    framer.real_edge(cycle + kReleaseMargin - 1);
    const uint64_t errors = rep().muted_errors();
    rep().mute(false);
    rep().info("%-34s %llu errors", "release margin 8,499 cycles", static_cast<unsigned long long>(errors));
    if (errors == 0) rep().error("a release margin of 8,499 cycles was not flagged");
    cycle += 60000;
    frame = static_cast<uint16_t>(frame + 1);
  }

  // Alloc below its assured words while it has demand
  {
    CycleCheck check;
    check.cycle_id = 7;
    check.frames = 1;
    check.cfg = cfg;
    gd::GatherItem item;
    item.index = kAllocA;
    item.onu = kOnuA;
    item.assured = 100;
    item.maximum = 5000;
    item.demand = 300;
    check.items.push_back(item);
    framer.start_cycle(check);
    ExpectedMap map;
    map.frame = frame;
    map.snapshot_cycle = cycle;
    map.cycle_id = 7;
    map.beats = with_header(frame, {grant(kOnuA, kAllocA, 20, 60, true)});
    map.cfg = cfg;
    framer.expect(map);
    rep().mute(true);
    for (size_t i = 0; i < map.beats.size(); ++i) framer.beat(map.beats[i], i + 1 == map.beats.size(), ++cycle);
    const uint64_t errors = rep().muted_errors();
    rep().mute(false);
    rep().info("%-34s %llu errors", "alloc below its assured words", static_cast<unsigned long long>(errors));
    if (errors == 0) rep().error("an alloc below its assured words was not flagged");
  }
}

}  // namespace tb
