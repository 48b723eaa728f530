// Acceptance runs and directed design-rule tests

#include <algorithm>
#include <cmath>
#include <map>
#include <set>

#include "tb_demand.h"
#include "tb_onu.h"
#include "tb_plan.h"
#include "tb_power.h"
#include "tb_report.h"
#include "tb_test.h"

namespace tb {

namespace {

struct Shape {
  uint8_t rate;
  uint8_t cycle_code;
  uint16_t snapshot_offset;
  bool fec;
  uint64_t sync_delay;
};

void provision_shapes(Env& env, const Shape (&shapes)[kMaxPorts], int onus, int allocs_per_onu,
                      double load) {
  for (int p = 0; p < kPorts; ++p) {
    PlanShape shape;
    shape.onus = onus;
    shape.allocs_per_onu = allocs_per_onu;
    shape.rate = shapes[p].rate;
    shape.cycle_code = shapes[p].cycle_code;
    shape.snapshot_offset = shapes[p].snapshot_offset;
    shape.fec = shapes[p].fec;
    shape.load = load;
    const PortPlan plan = make_plan(env.rng(), shape);
    apply_plan(env, p, plan);
  }
  rep().info("provisioned %d ONUs and %d allocs per port in %llu cycles", onus,
             onus * allocs_per_onu, static_cast<unsigned long long>(env.cycle()));
}

std::vector<int> all_ports() { return {0, 1, 2, 3}; }

// Profiles with small overheads, FEC as asked
void set_profiles(PortSetup& setup, bool fec) {
  for (int i = 0; i < 3; ++i) {
    setup.profile[i].guard = static_cast<uint8_t>(6 + 2 * i);
    setup.profile[i].preamble = static_cast<uint8_t>(10 + 3 * i);
    setup.profile[i].fec = fec;
  }
}

// Stale limit that keeps counting the report of an alloc granted in every cycle, whose records
// all arrive within three frames of the start of their frame (see Report age)
uint8_t stale_limit_for(int cycle_frames) {
  const int late = 3;
  return static_cast<uint8_t>(cycle_frames * ((late + cycle_frames - 1) / cycle_frames + 1));
}

// ONUs of a fill test, profiles in turn, equalization delays of one to one and a half frames
void add_fill_onus(Env& env, PortPlan& plan, int onus, int spacing, int port, int allocs_apart) {
  for (int i = 0; i < onus; ++i) {
    OnuSpec onu;
    onu.onu = spacing * i + port;
    onu.profile = static_cast<uint8_t>(i % 3);
    onu.report_alloc = static_cast<uint16_t>(allocs_apart * i);
    onu.eqd = kNominalPeriod + env.rng().below(kNominalPeriod / 2);
    plan.onus.push_back(onu);
  }
}

// Overload on all four ports at 10G with full tables
void overload(Env& env, const TestArgs& args, uint64_t frames) {
  static const Shape kShapes[kMaxPorts] = {
      {2, 0, 22000, false, 100},
      {2, 1, 16000, false, 100 + 11003},
      {2, 2, 9000, false, 100 + 24007},
      {2, 2, 4000, true, 100 + 37019},
  };
  env.set_watchdog((frames + 30) * 2 * kNominalPeriod);
  env.reset();
  provision_shapes(env, kShapes, 256, 4, 2.5);
  for (int p = 0; p < kPorts; ++p) env.start_sync(p, kShapes[p].sync_delay, kNominalPeriod);
  run_frames(env, frames, "overload");
  final_checks(env, all_ports());
  rep().info("smallest release margin %llu cycles", static_cast<unsigned long long>(env.min_margin()));
  (void)args;
}

// Weighted max-min fairness of the fills against double-precision water-filling
struct FairPort {
  uint8_t cycle_code;
  bool best_effort;
  uint32_t residue;
};

struct FairTally {
  std::map<uint32_t, double> measured;
  std::map<uint32_t, double> ideal;
  std::map<uint32_t, uint8_t> elig;
  std::map<uint32_t, int> credit_first;
  std::map<uint32_t, int> credit_after;
  std::map<uint32_t, std::vector<uint64_t>> spare_cycles;
  uint64_t cycles = 0;
  bool closed = false;
};

// Weighted max-min shares: raise one level over the members in order of want per weight
std::vector<double> fair_shares(const std::vector<double>& wants, const std::vector<double>& weights,
                                double capacity) {
  std::vector<size_t> order;
  double weight_left = 0;
  for (size_t i = 0; i < wants.size(); ++i) {
    if (wants[i] > 0 && weights[i] > 0) {
      order.push_back(i);
      weight_left += weights[i];
    }
  }
  std::sort(order.begin(), order.end(),
            [&](size_t a, size_t b) { return wants[a] * weights[b] < wants[b] * weights[a]; });
  std::vector<double> shares(wants.size(), 0.0);
  double left = capacity;
  for (size_t i : order) {
    const double level = left / weight_left;
    shares[i] = std::min(wants[i], level * weights[i]);
    left -= shares[i];
    weight_left -= weights[i];
  }
  return shares;
}

// Capacity of a fairness port's cycle in wire words, every ONU in the set
int64_t fair_capacity(const PortPlan& plan, int frames) {
  int64_t overhead = 0;
  int64_t spare = 0;
  for (int i = 0; i < 3; ++i) {
    const gd::Profile& prof = plan.setup.profile[i];
    spare = std::max<int64_t>(spare, prof.guard + prof.preamble + 16 * prof.fec);
  }
  for (const OnuSpec& onu : plan.onus) {
    overhead += plan.setup.profile[onu.profile].guard + plan.setup.profile[onu.profile].preamble;
  }
  return static_cast<int64_t>(frames) * kFrameWords10G - overhead - (frames - 1) * spare;
}

struct FairError {
  double words;
  double ideal;
  double measured;
  uint32_t tag;
};

void fairness(Env& env, const TestArgs& args, const FairPort (&ports)[kMaxPorts], uint64_t cycles) {
  uint64_t longest = 0;
  for (const FairPort& fp : ports) longest = std::max<uint64_t>(longest, cycle_frames_of(fp.cycle_code));
  const uint64_t warm = 3;
  const uint64_t frames = (cycles + warm + 3) * longest + 4;
  env.set_watchdog((frames + 30) * 2 * kNominalPeriod);
  env.reset();
  std::array<FairTally, kPorts> tally;

  // Constrained fill members with steady saturated demand, a few of weight 1 to 6 among heavy ones
  for (int p = 0; p < kPorts; ++p) {
    const int n = cycle_frames_of(ports[p].cycle_code);
    PortPlan plan;
    plan.setup.rate = 2;
    plan.setup.cycle_code = ports[p].cycle_code;
    plan.setup.snapshot_offset = static_cast<uint16_t>(12000 + 5000 * p);
    plan.setup.stale = std::max(plan.setup.stale, stale_limit_for(n));
    set_profiles(plan.setup, false);
    const int onus = 80;
    add_fill_onus(env, plan, onus, 3, p, 12);
    for (int i = 0; i < onus * 4; ++i) {
      AllocSpec a;
      a.index = 12 * (i / 4) + 3 * (i % 4);
      a.onu = plan.onus[i / 4].onu;
      a.alloc_id = static_cast<uint16_t>(1000 * p + i + 1);
      const bool constrained_fill = (i % 4) != 0;
      a.elig = static_cast<uint8_t>((constrained_fill == ports[p].best_effort) ? 2 : 1);
      a.weight = static_cast<uint8_t>(i % 12 == 1 ? 1 + (i / 12) % 6 : env.rng().range(200, 255));
      a.fixed = 8;
      const uint32_t big = static_cast<uint32_t>(n * (2000 + env.rng().below(4000)));
      const uint32_t small = static_cast<uint32_t>(n * (50 + env.rng().below(150)));
      a.maximum = a.fixed + (constrained_fill ? big : small);
      a.rate = 30000;
      plan.allocs.push_back(a);
    }

    // Leave the best-effort fill a residue: the non-assured wants take all the rest
    if (ports[p].residue) {
      const int64_t guaranteed = 8 * static_cast<int64_t>(plan.allocs.size());
      const int64_t target = fair_capacity(plan, n) - guaranteed - ports[p].residue;
      const int64_t members = onus;
      int64_t k = 0;
      for (AllocSpec& a : plan.allocs) {
        if (a.elig != 1) continue;
        a.maximum = static_cast<uint32_t>(a.fixed + target / members + (k < target % members ? 1 : 0));
        ++k;
      }
      rep().info("port %d: non-assured wants %lld words, best-effort residue %u words a cycle", p,
                 static_cast<long long>(target), ports[p].residue);
    }
    apply_plan(env, p, plan);
  }

  // Tally each checked cycle after the warm-up
  std::array<uint32_t, kPorts> residue{};
  for (int p = 0; p < kPorts; ++p) residue[p] = ports[p].residue;
  uint64_t reported = 0;
  for (int p = 0; p < kPorts; ++p) {
    env.framer(p).set_cycle_listener([&tally, &env, &residue, &reported, warm, cycles](int port, const CycleCheck& check) {
      // Keep the credits that the last checked job wrote back, as the next job reads them
      if (tally[port].cycles >= cycles && !tally[port].closed) {
        for (const gd::GatherItem& item : check.items) {
          const uint32_t tag = (static_cast<uint32_t>(item.gen) << 10) | item.index;
          tally[port].credit_after[tag] = gd::credit_value(item.credit);
        }
        tally[port].closed = true;
      }
      if (check.cycle_id <= warm || check.overcommit || check.truncated || tally[port].cycles >= cycles) return;
      const gd::PortCfg& cfg = check.cfg;
      const int n = cfg.frames();
      int64_t spare = 0;
      for (int i = 0; i < 3; ++i) {
        spare = std::max<int64_t>(spare, cfg.profile[i].guard + cfg.profile[i].preamble +
                                             16 * cfg.profile[i].fec);
      }
      std::set<int> onus;
      int64_t guaranteed = 0;
      std::vector<std::pair<uint32_t, gd::ItemParts>> parts;
      for (const gd::GatherItem& item : check.items) {
        gd::SlaEntry sla;
        sla.valid = true;
        sla.onu = item.onu;
        sla.fixed = item.fixed;
        sla.assured = item.assured;
        sla.maximum = item.maximum;
        sla.elig = item.elig;
        sla.weight = item.weight;
        const gd::ItemParts pt = gd::item_parts(item.demand, sla, item.poll_pending, check.poll_size);
        onus.insert(item.onu);
        guaranteed += pt.fixed + pt.assured + pt.poll;
        parts.push_back({(static_cast<uint32_t>(item.gen) << 10) | item.index, pt});
        tally[port].credit_first.insert({parts.back().first, gd::credit_value(item.credit)});
      }
      int64_t overhead = 0;
      for (int onu : onus) {
        const gd::Profile& prof = cfg.profile[env.model().active_onu(port, onu).profile];
        overhead += prof.guard + prof.preamble;
      }
      const int64_t capacity = std::max<int64_t>(
          0, static_cast<int64_t>(n) * cfg.frame_words() - overhead - static_cast<int64_t>(n - 1) * spare);
      double fill_capacity = guaranteed > capacity ? 0.0 : static_cast<double>(capacity - guaranteed);

      FairTally& t = tally[port];
      ++t.cycles;

      // Print the count once every port has checked another cycle
      uint64_t checked = cycles;
      for (const FairTally& other : tally) checked = std::min(checked, other.cycles);
      if (checked > reported) {
        reported = checked;
        rep().info("fairness: %llu of %llu DBA cycles checked on every port",
                   static_cast<unsigned long long>(checked), static_cast<unsigned long long>(cycles));
      }

      // Non-assured fill, then best effort with the capacity that the non-assured grants left
      for (uint8_t elig = 1; elig <= 2; ++elig) {
        std::vector<double> wants;
        std::vector<double> weights;
        std::vector<uint32_t> tags;
        std::vector<double> base;
        for (size_t i = 0; i < check.items.size(); ++i) {
          if (check.items[i].elig != elig || parts[i].second.fill_want == 0) continue;
          wants.push_back(parts[i].second.fill_want);
          weights.push_back(check.items[i].weight);
          tags.push_back(parts[i].first);
          base.push_back(parts[i].second.fixed + parts[i].second.assured + parts[i].second.poll);
        }
        const std::vector<double> shares = fair_shares(wants, weights, fill_capacity);
        double used_measured = 0;
        for (size_t i = 0; i < tags.size(); ++i) {
          const auto seen = check.seen.find(tags[i]);
          const double granted = seen == check.seen.end() ? 0.0 : static_cast<double>(seen->second);
          t.measured[tags[i]] += granted - base[i];
          t.ideal[tags[i]] += shares[i];
          t.elig[tags[i]] = elig;
          if (granted > base[i]) t.spare_cycles[tags[i]].push_back(check.cycle_id);
          used_measured += granted - base[i];
        }
        fill_capacity = std::max(0.0, fill_capacity - used_measured);
        if (elig == 1 && residue[port] && fill_capacity != residue[port]) {
          double want_sum = 0;
          for (double w : wants) want_sum += w;
          rep().error("port %d cycle %llu: the best-effort fill is left %.0f words, not %u (non-assured "
                      "wants %.0f)", port, static_cast<unsigned long long>(check.cycle_id), fill_capacity,
                      residue[port], want_sum);
        }
      }
    });
  }

  // Hold every status-reported alloc's demand to its reports after the warm-up
  DemandWatch watch(env, all_ports(), warm, false);
  watch.attach();
  for (int p = 0; p < kPorts; ++p) env.start_sync(p, 100 + 12007 * p, kNominalPeriod);
  env.wait_until(
      [&] {
        for (int p = 0; p < kPorts; ++p) {
          if (tally[p].cycles < cycles || !tally[p].closed) return false;
        }
        return true;
      },
      frames * kNominalPeriod + 10 * kNominalPeriod, "the fairness cycles");

  // Every alloc and each class total within max(2% of its water-filling words, 1 word)
  auto allowed = [](double ideal) { return std::max(0.02 * ideal, 1.0); };
  for (int p = 0; p < kPorts; ++p) {
    for (int elig = 1; elig <= 2; ++elig) {
      const char* fill = elig == 1 ? "non-assured" : "best-effort";
      double total_measured = 0;
      double total_ideal = 0;
      int members = 0;
      int outside = 0;
      int small = 0;
      std::vector<FairError> errors;
      for (const auto& entry : tally[p].ideal) {
        if (tally[p].elig[entry.first] != elig) continue;
        const double measured = tally[p].measured[entry.first];
        const double ideal = entry.second;
        total_measured += measured;
        total_ideal += ideal;
        ++members;
        const double per_cycle = ideal / static_cast<double>(tally[p].cycles);
        if (per_cycle >= 1.0 && per_cycle <= 4.0) ++small;
        errors.push_back({std::fabs(measured - ideal) / allowed(ideal), ideal, measured, entry.first});
        if (std::fabs(measured - ideal) > allowed(ideal)) {
          ++outside;
          rep().error("port %d %s alloc %u: %.0f fill words over %llu cycles, water-filling gives %.2f, "
                      "off by %.2f words where %.2f are allowed", p, fill, entry.first & 0x3FF, measured,
                      static_cast<unsigned long long>(tally[p].cycles), ideal, measured - ideal,
                      allowed(ideal));
        }
      }
      if (members == 0) continue;
      const bool class_bad = std::fabs(total_measured - total_ideal) > allowed(total_ideal);
      if (class_bad) {
        rep().error("port %d %s class: %.0f fill words, water-filling gives %.2f", p, fill,
                    total_measured, total_ideal);
      }
      std::sort(errors.begin(), errors.end(),
                [](const FairError& a, const FairError& b) { return a.words > b.words; });
      rep().info("port %d N=%d %s: %d members (%d with 1 to 4 words a cycle), %d outside the rule, class "
                 "%.0f words against %.2f (%.3f%%)", p, cycle_frames_of(ports[p].cycle_code), fill, members,
                 small, outside, total_measured, total_ideal,
                 total_ideal > 0 ? 100.0 * std::fabs(total_measured - total_ideal) / total_ideal : 0.0);
      for (size_t i = 0; i < errors.size() && i < 3; ++i) {
        const FairError& e = errors[i];
        rep().info("  worst alloc %u: %.0f words against %.2f, error %.2f words (%.3f%%), %.2f of the "
                   "allowance", e.tag & 0x3FF, e.measured, e.ideal, e.measured - e.ideal,
                   e.ideal > 0 ? 100.0 * std::fabs(e.measured - e.ideal) / e.ideal : 0.0, e.words);

        // Split the error into the credit carried across the run and the shares the allocator counted
        const auto first = tally[p].credit_first.find(e.tag);
        const auto after = tally[p].credit_after.find(e.tag);
        if (first == tally[p].credit_first.end() || after == tally[p].credit_after.end()) {
          rep().info("    credit of alloc %u not seen at both ends of the run", e.tag & 0x3FF);
          continue;
        }
        const double credit_first = first->second / 256.0;
        const double credit_after = after->second / 256.0;
        const double counted = e.measured + credit_after - credit_first;
        std::string jobs;
        for (uint64_t cycle : tally[p].spare_cycles[e.tag]) jobs += " " + std::to_string(cycle);
        rep().info("    credit %.3f words before the first job and %.3f after the last, shares counted "
                   "%.3f words (%.3f below water-filling), fill words in cycles%s", credit_first,
                   credit_after, counted, e.ideal - counted, jobs.empty() ? " none" : jobs.c_str());
      }
    }
  }
  watch.summary();
  final_checks(env, all_ports());
  (void)args;
}

// Status-reported non-assured and best-effort allocs at N = 4 under overload on ports 0 and 1
void status_demand_gaps(Env& env, const TestArgs& args) {
  const uint64_t warm = 3;
  const uint64_t checked = scaled(8, args);
  const uint64_t frames = 4 * (warm + checked + 1) + 2;
  env.set_watchdog((frames + 30) * 2 * kNominalPeriod);
  env.reset();
  for (int p = 0; p < 2; ++p) {
    PortPlan plan;
    plan.setup.rate = 2;
    plan.setup.cycle_code = 2;
    plan.setup.snapshot_offset = static_cast<uint16_t>(p == 0 ? 12000 : 27000);
    plan.setup.stale = stale_limit_for(4);
    set_profiles(plan.setup, p == 1);
    const int onus = 16;
    add_fill_onus(env, plan, onus, 5, p, 8);

    // Fixed words give every alloc a grant, and so a report, in every cycle
    for (int i = 0; i < 2 * onus; ++i) {
      AllocSpec a;
      a.index = 8 * (i / 2) + 3 * (i % 2);
      a.onu = plan.onus[i / 2].onu;
      a.alloc_id = static_cast<uint16_t>(500 * p + i + 1);
      a.elig = static_cast<uint8_t>(1 + i % 2);
      a.weight = static_cast<uint8_t>(env.rng().range(1, 255));
      a.fixed = 8;
      a.maximum = a.fixed + (a.elig == 1 ? 4 * 1500 : 4 * 4000);
      a.rate = a.elig == 1 ? 2000 : 3000;
      plan.allocs.push_back(a);
    }
    apply_plan(env, p, plan);
  }
  DemandWatch watch(env, {0, 1}, warm, true);
  watch.attach();
  for (int p = 0; p < 2; ++p) env.start_sync(p, 100 + 17011 * p, kNominalPeriod);
  run_frames(env, frames, "status demand");
  watch.summary();
  if (watch.largest_age() < stale_limit_for(4)) {
    rep().error("demand check: no counted report reached the age of %u frames", stale_limit_for(4));
  }
  if (watch.checked() < 2 * 32 * checked) {
    rep().error("demand check: %llu alloc boundaries checked, %llu expected",
                static_cast<unsigned long long>(watch.checked()),
                static_cast<unsigned long long>(2 * 32 * checked));
  }
  final_checks(env, {0, 1});
}

// Allocs of one ONU that together exceed a frame
void big_onu(Env& env, const TestArgs& args) {
  struct BigPort {
    uint8_t cycle_code;
    bool by_fixed;
    double frames_wanted;
  };
  static const BigPort kBig[kMaxPorts] = {
      {0, false, 1.6},
      {2, false, 2.6},
      {0, true, 1.2},
      {2, true, 1.5},
  };
  const uint64_t frames = scaled(12, args);
  env.set_watchdog((frames + 30) * 2 * kNominalPeriod);
  env.reset();
  for (int p = 0; p < kPorts; ++p) {
    const int n = cycle_frames_of(kBig[p].cycle_code);
    PortPlan plan;
    plan.setup.rate = 2;
    plan.setup.cycle_code = kBig[p].cycle_code;
    plan.setup.snapshot_offset = static_cast<uint16_t>(15000 + 3000 * p);
    set_profiles(plan.setup, true);
    for (int i = 0; i < 5; ++i) {
      OnuSpec onu;
      onu.onu = 30 * i + 2 * p;
      onu.profile = static_cast<uint8_t>(i % 3);
      onu.report_alloc = static_cast<uint16_t>(100 * i);
      onu.eqd = kNominalPeriod;
      plan.onus.push_back(onu);
    }

    // The big ONU has four allocs, the others two each
    const double big_words = kBig[p].frames_wanted * kFrameWords10G;
    for (int i = 0; i < 4; ++i) {
      AllocSpec a;
      a.index = i;
      a.onu = plan.onus[0].onu;
      a.alloc_id = static_cast<uint16_t>(1000 + 10 * p + i);
      a.elig = static_cast<uint8_t>(kBig[p].by_fixed ? 0 : 1 + (i & 1));
      a.weight = a.elig ? 100 : 0;
      a.fixed = kBig[p].by_fixed ? static_cast<uint32_t>(big_words / 4) : 16;
      a.maximum = kBig[p].by_fixed ? a.fixed : static_cast<uint32_t>(big_words / 4) + a.fixed;
      a.rate = big_words / n;
      plan.allocs.push_back(a);
    }
    for (int i = 1; i < 5; ++i) {
      for (int j = 0; j < 2; ++j) {
        AllocSpec a;
        a.index = 100 * i + j;
        a.onu = plan.onus[i].onu;
        a.alloc_id = static_cast<uint16_t>(2000 + 10 * p + 2 * i + j);
        a.elig = 1;
        a.weight = static_cast<uint8_t>(20 * i + j);
        a.assured = 500 * n;
        a.maximum = 4000 * n;
        a.rate = 3000;
        plan.allocs.push_back(a);
      }
    }
    apply_plan(env, p, plan);
  }
  // Frames in which the big ONU has a burst, per cycle of the N=4 ports
  std::array<std::map<uint64_t, int>, kPorts> spans;
  std::array<uint64_t, kPorts> split_pieces{};
  env.set_map_hook([&](int port, const std::vector<uint64_t>& beats) {
    bool present = false;
    for (size_t i = 1; i < beats.size(); ++i) {
      if (bits(beats[i], 63, 60) != kDescGrant) continue;
      const GrantDesc g = decode_grant(beats[i]);
      if (g.onu == static_cast<uint32_t>(2 * port)) {
        present = true;
        if (g.start + wire_words(g.size, true) == kFrameWords10G) ++split_pieces[port];
      }
    }
    if (present) ++spans[port][env.cycle_id(port)];
  });
  for (int p = 0; p < kPorts; ++p) env.start_sync(p, 100 + 9001 * p, kNominalPeriod);
  run_frames(env, frames, "big ONU");
  for (int p : {1, 3}) {
    int widest = 0;
    for (const auto& entry : spans[p]) widest = std::max(widest, entry.second);
    rep().info("port %d: the big ONU spans up to %d frames of a cycle, %llu pieces end at the "
               "frame end", p, widest, static_cast<unsigned long long>(split_pieces[p]));
    if (widest < 2) rep().error("port %d: the big ONU never spanned two frames of a cycle", p);
  }
  final_checks(env, all_ports());
  for (int p = 0; p < kPorts; ++p) {
    env.read_checked(port_reg(p, kPortCntOvercommit));
    env.read_checked(port_reg(p, kPortCntShortened));
    rep().info("port %d: overcommits %llu, shortened %llu (model)", p,
               static_cast<unsigned long long>(env.model().counters(p).overcommit),
               static_cast<unsigned long long>(env.model().counters(p).shortened));
  }
  if (env.model().counters(2).overcommit == 0) {
    rep().error("port 2 fixed words above a frame did not overcommit in the model");
  }
}

// Port with many allocs that each report and all have assured words
PortPlan dense_plan(Env& env, int port, int onus, int allocs_per_onu, uint8_t cycle_code,
                    uint16_t offset, uint32_t assured, bool fec, uint32_t fixed = 4) {
  PortPlan plan;
  plan.setup.rate = 2;
  plan.setup.cycle_code = cycle_code;
  plan.setup.snapshot_offset = offset;
  plan.setup.poll_log2 = 3;
  set_profiles(plan.setup, fec);
  for (int i = 0; i < onus; ++i) {
    OnuSpec onu;
    onu.onu = i;
    onu.profile = static_cast<uint8_t>((i + port) % 3);
    onu.report_alloc = static_cast<uint16_t>(i * allocs_per_onu);
    onu.eqd = kNominalPeriod + env.rng().below(kNominalPeriod);
    plan.onus.push_back(onu);
  }
  for (int i = 0; i < onus * allocs_per_onu; ++i) {
    AllocSpec a;
    a.index = i;
    a.onu = i / allocs_per_onu;
    a.alloc_id = static_cast<uint16_t>(4096 * (port & 3) + i);
    a.elig = static_cast<uint8_t>(1 + (i & 1));
    a.weight = static_cast<uint8_t>(env.rng().range(1, 255));
    a.fixed = fixed;
    a.assured = assured;
    a.maximum = fixed + assured * 3 + 64;
    a.rate = env.rng().chance(0.5) ? 2.0 * assured : 0.5 * assured;
    plan.allocs.push_back(a);
  }
  return plan;
}

RecordDesc report_for(Env& env, int port, int index, uint32_t occupancy, uint32_t frame) {
  RecordDesc r;
  r.report_valid = true;
  r.tag = (static_cast<uint32_t>(env.model().est(port, index).gen) << 10) | static_cast<uint32_t>(index);
  r.frame = frame & 0xFF;
  r.occupancy = occupancy;
  r.used = 0;
  return r;
}

}  // namespace

TB_TEST(test_overload_short, "overload_short", 501) { overload(env, args, scaled(4, args)); }

TB_TEST(test_overload_long, "overload_long", 502) { overload(env, args, scaled(200, args)); }

TB_TEST(test_fairness_a, "fairness_a", 503) {
  static const FairPort kPortsA[kMaxPorts] = {{0, false, 0}, {1, false, 0}, {2, false, 0}, {1, true, 2}};
  fairness(env, args, kPortsA, scaled(64, args));
}

TB_TEST(test_fairness_b, "fairness_b", 504) {
  static const FairPort kPortsB[kMaxPorts] = {{0, true, 0}, {1, true, 0}, {2, true, 13}, {2, false, 0}};
  fairness(env, args, kPortsB, scaled(64, args));
}

TB_TEST(test_big_onu, "big_onu", 505) { big_onu(env, args); }

TB_TEST(test_status_demand_gaps, "status_demand_gaps", 506) { status_demand_gaps(env, args); }

// Records accepted around the snapshot while the ingest FIFO is full
TB_TEST(test_dr1_snapshot_rule, "dr1_snapshot_rule", 511) {
  const uint64_t rounds = scaled(6, args);
  env.set_watchdog((rounds * 2 + 20) * 2 * kNominalPeriod);
  env.reset();
  const PortPlan plan = dense_plan(env, 0, 64, 16, 0, 24000, 24, false, 2);
  fast_axil(env);
  apply_plan(env, 0, plan);
  normal_axil(env);
  env.start_sync(0, 100, kNominalPeriod);
  run_frames(env, 3, "warm-up");

  std::vector<uint64_t> accepted;
  env.set_record_hook([&](int port, uint64_t beat, uint64_t cycle) {
    (void)beat;
    if (port == 0) accepted.push_back(cycle);
  });
  env.rpt(0).set_gap_prob(0.0);
  for (uint64_t round = 0; round < rounds; ++round) {
    const uint64_t snap = env.timer(0).next_snapshot_estimate();
    const bool full = (round & 1) == 0;
    const uint64_t lead = full ? 64 + 128 * round : 3 + round / 2;
    env.wait_until([&] { return env.cycle() + lead >= snap; }, 2 * kNominalPeriod, "the flood start");

    // Flood distinct reports through the snapshot
    const uint64_t count = full ? 2 * lead + 64 : lead + 4;
    for (uint64_t i = 0; i < count; ++i) {
      const int index = static_cast<int>(env.rng().below(1024));
      env.rpt(0).push(encode_record(report_for(env, 0, index, env.rng().below(64), env.timer(0).frame())));
    }
    accepted.clear();
    std::vector<int> ready;
    const int64_t first_offset = std::max<int64_t>(-8, static_cast<int64_t>(env.cycle()) -
                                                           static_cast<int64_t>(snap));
    uint64_t stalled_before = 0;
    while (env.cycle() <= snap + 8) {
      env.step();
      if (env.cycle() - 1 + 8 >= snap) ready.push_back(env.rpt(0).last_ready());
      if (env.cycle() - 1 < snap && !env.rpt(0).last_ready()) ++stalled_before;
    }
    std::string around;
    for (int offset = -2; offset <= 1; ++offset) {
      const bool hit = std::find(accepted.begin(), accepted.end(), snap + offset) != accepted.end();
      around += strf(" S%+d:%s", offset, hit ? "accepted" : "-");
    }
    std::string readiness;
    for (int r : ready) readiness += r ? '1' : '0';
    rep().info("round %llu: snapshot %llu, tready S%+lld..S+8 %s,%s, stalled %llu cycles before S",
               static_cast<unsigned long long>(round), static_cast<unsigned long long>(snap),
               static_cast<long long>(first_offset), readiness.c_str(), around.c_str(), static_cast<unsigned long long>(stalled_before));
    if (full && stalled_before == 0) {
      rep().info("round %llu: the ingest FIFO never filled before the snapshot",
                 static_cast<unsigned long long>(round));
    }
    run_frames(env, 1, "after the flood");
  }
  env.rpt(0).set_gap_prob(0.3);
  run_frames(env, 2, "drain");
  final_checks(env, {0});
}

// Idle allocs get a poll grant within the poll interval plus two frames
TB_TEST(test_dr3_idle_poll, "dr3_idle_poll", 513) {
  env.set_watchdog(80 * 2 * kNominalPeriod);
  env.reset();
  const bool short_run = args.scale < 1.0;
  const uint8_t kPoll[2] = {3, static_cast<uint8_t>(short_run ? 3 : 4)};
  for (int p = 0; p < 2; ++p) {
    PortPlan plan = dense_plan(env, p, 64, 4, 0, 20000, 100, false);
    plan.setup.poll_log2 = kPoll[p];
    for (OnuSpec& onu : plan.onus) onu.eqd = kNominalPeriod;
    for (AllocSpec& a : plan.allocs) {
      a.rate = 0;
      a.fixed = 0;
      a.maximum = a.assured * 3 + 64;
    }
    apply_plan(env, p, plan);
  }

  // Frame of every grant per alloc
  std::array<std::map<int, std::vector<uint64_t>>, 2> grants;
  std::array<std::map<int, uint32_t>, 2> sizes;
  env.set_map_hook([&](int port, const std::vector<uint64_t>& beats) {
    if (port > 1) return;
    const uint64_t frame = env.timer(port).frames();
    for (size_t i = 1; i < beats.size(); ++i) {
      if (bits(beats[i], 63, 60) != kDescGrant) continue;
      const GrantDesc g = decode_grant(beats[i]);
      grants[port][static_cast<int>(g.tag & 0x3FF)].push_back(frame);
      sizes[port][static_cast<int>(g.tag & 0x3FF)] = g.size;
    }
  });
  for (int p = 0; p < 2; ++p) env.start_sync(p, 100 + 20011 * p, kNominalPeriod);
  const uint64_t idle_frames = scaled(40, args);
  run_frames(env, idle_frames, "idle");

  // Start traffic on some allocs
  std::array<uint64_t, 2> start{};
  for (int p = 0; p < 2; ++p) {
    start[p] = env.timer(p).frames();
    for (int i = 0; i < 256; i += 16) env.onus(p).source(i).rate = 400;
  }
  run_frames(env, scaled(24, args), "traffic");

  for (int p = 0; p < 2; ++p) {
    const uint64_t interval = 1ull << kPoll[p];
    uint64_t worst_gap = 0;
    uint64_t worst_first = 0;
    uint64_t worst_poll = 0;
    for (int i = 0; i < 256; ++i) {
      const std::vector<uint64_t>& frames = grants[p][i];
      if (frames.empty()) {
        rep().error("port %d: idle alloc %d never got a grant", p, i);
        continue;
      }

      // The first map after lock is frame 1 of the timer
      worst_poll = std::max(worst_poll, frames[0] - 1);
      for (size_t k = 1; k < frames.size(); ++k) {
        if (frames[k] >= start[p]) break;
        worst_gap = std::max(worst_gap, frames[k] - frames[k - 1]);
      }
      if (i % 16 == 0) {
        const auto it = std::lower_bound(frames.begin(), frames.end(), start[p]);
        if (it == frames.end()) {
          rep().error("port %d: alloc %d got no grant after its traffic started", p, i);
        } else {
          worst_first = std::max(worst_first, *it - start[p]);
        }
      }
    }
    rep().info("port %d: poll interval %llu frames, first poll within %llu frames of the commit, "
               "largest gap between idle grants %llu frames, first grant after traffic within %llu "
               "frames", p, static_cast<unsigned long long>(interval),
               static_cast<unsigned long long>(worst_poll), static_cast<unsigned long long>(worst_gap),
               static_cast<unsigned long long>(worst_first));
    // The sweep visits an entry once per interval, so the first poll after provisioning may
    // take up to twice the interval and is only reported
    if (worst_gap > interval + 2 || worst_first > interval + 2) {
      rep().error("port %d: an idle alloc waited more than the poll interval plus two frames", p);
    }
  }
  final_checks(env, {0, 1});
}

// Aligned syncs, an alloc of the last port drains right after the snapshot
TB_TEST(test_dr7_aligned_drain, "dr7_aligned_drain", 517) {
  const uint64_t rounds = scaled(6, args);
  env.set_watchdog((rounds + 20) * 2 * kNominalPeriod);
  env.reset();
  for (int p = 0; p < kPorts; ++p) {
    PortPlan plan = dense_plan(env, p, 32, 8, 0, 18000, 60, false);
    apply_plan(env, p, plan);
  }
  for (int p = 0; p < kPorts; ++p) env.start_sync(p, 500, kNominalPeriod);
  run_frames(env, 3, "warm-up");

  const int target = 5;
  for (uint64_t round = 0; round < rounds; ++round) {
    const uint64_t snap = env.timer(3).next_snapshot_estimate();
    env.wait_until([&] { return env.cycle() + 2000 >= snap; }, 2 * kNominalPeriod, "the snapshot");

    // Full demand before the snapshot, drained right after it
    const uint32_t frame = env.timer(3).frame();
    env.onus(3).schedule(snap - 40, encode_record(report_for(env, 3, target, 180000, frame)));
    const uint64_t after = 1 + round % 3;
    env.onus(3).schedule(snap + after, encode_record(report_for(env, 3, target, 0, frame)));
    rep().info("round %llu: port 3 alloc %d reports 180000 words at S-40 and 0 at S+%llu",
               static_cast<unsigned long long>(round), target, static_cast<unsigned long long>(after));
    run_frames(env, 1, "aligned");
  }
  run_frames(env, 2, "drain");
  final_checks(env, all_ports());
}

// Demand that appears after a snapshot is served in the next cycle at its assured rate
TB_TEST(test_late_demand, "late_demand", 519) {
  static const uint64_t kDelays[] = {1, 40, 4, 600, 2, 150, 12, 2000};
  const size_t rounds = std::min<size_t>(scaled(8, args), 8);
  env.set_watchdog((4 * rounds + 20) * 2 * kNominalPeriod);
  env.reset();
  PortPlan plan = dense_plan(env, 0, 32, 8, 0, 21000, 40, false);
  const int target = 13;
  const uint32_t assured = 400;
  for (AllocSpec& a : plan.allocs) {
    if (a.index == target) {
      a.fixed = 0;
      a.assured = assured;
      a.maximum = 2000;
      a.rate = 0;
    }
  }
  apply_plan(env, 0, plan);
  env.start_sync(0, 100, kNominalPeriod);
  run_frames(env, 4, "warm-up");

  // Grants of the target per map
  std::map<uint32_t, uint32_t> granted;
  env.set_map_hook([&](int port, const std::vector<uint64_t>& beats) {
    if (port != 0) return;
    const uint32_t frame = static_cast<uint32_t>(bits(beats[0], 55, 40));
    granted[frame] = 0;
    for (size_t i = 1; i < beats.size(); ++i) {
      const GrantDesc g = decode_grant(beats[i]);
      if (bits(beats[i], 63, 60) == kDescGrant && (g.tag & 0x3FF) == target) granted[frame] += g.size;
    }
  });
  for (size_t round = 0; round < rounds; ++round) {
    const uint64_t snap = env.timer(0).next_snapshot_estimate();
    env.wait_until([&] { return env.cycle() + 100 >= snap; }, 2 * kNominalPeriod, "the snapshot");
    const uint32_t frame = env.timer(0).frame();
    env.onus(0).schedule(snap + kDelays[round], encode_record(report_for(env, 0, target, 1000, frame)));
    const uint16_t next_map = static_cast<uint16_t>(frame + 2);
    env.wait_until([&] { return granted.count(next_map) != 0; }, 3 * kNominalPeriod, "the next map");
    rep().info("round %zu: report of 1000 words at S+%llu, map of frame %u grants %u words", round,
               static_cast<unsigned long long>(kDelays[round]), next_map, granted[next_map]);
    if (granted[next_map] < assured) {
      rep().error("alloc %d got %u words in the next cycle's map, below its assured %u", target,
                  granted[next_map], assured);
    }
    run_frames(env, 2, "idle again");
  }
  final_checks(env, {0});
}

// FEC on, N=4, fully packed: no assured shortfall
void dr12(Env& env, const TestArgs& args, uint64_t frames) {
  env.set_watchdog((frames + 30) * 2 * kNominalPeriod);
  env.reset();
  for (int p = 0; p < kPorts; ++p) {
    PortPlan plan = dense_plan(env, p, 64, 4, 2, static_cast<uint16_t>(6000 + 7000 * p), 120, true);
    for (AllocSpec& a : plan.allocs) {
      a.maximum = a.fixed + a.assured + 1500;
      a.rate = 600;
    }
    apply_plan(env, p, plan);
  }

  // End of the last burst in each frame
  std::array<uint64_t, kPorts> least_end;
  least_end.fill(~0ULL);
  std::array<uint64_t, kPorts> full_maps{};
  env.set_map_hook([&](int port, const std::vector<uint64_t>& beats) {
    if (env.cycle_id(port) < 2 || beats.size() < 2) return;
    const GrantDesc last = decode_grant(beats.back());
    const uint64_t end = last.start + wire_words(last.size, true);
    least_end[port] = std::min(least_end[port], end);
    if (end + 64 >= kFrameWords10G) ++full_maps[port];
  });
  for (int p = 0; p < kPorts; ++p) env.start_sync(p, 100 + 13001 * p, kNominalPeriod);
  run_frames(env, frames, "FEC packed");
  for (int p = 0; p < kPorts; ++p) {
    rep().info("port %d: %llu maps end within 64 words of the frame end, the emptiest ends at %lld",
               p, static_cast<unsigned long long>(full_maps[p]),
               least_end[p] == ~0ULL ? -1LL : static_cast<long long>(least_end[p]));
  }
  final_checks(env, all_ports());
  for (int p = 0; p < kPorts; ++p) {
    const uint32_t shortened = env.read_checked(port_reg(p, kPortCntShortened));
    const uint32_t overcommit = env.read_checked(port_reg(p, kPortCntOvercommit));
    if (shortened || overcommit) {
      rep().error("port %d: %u allocs shortened and %u overcommits in a job that fits", p, shortened,
                  overcommit);
    }
  }
  (void)args;
}

TB_TEST(test_dr12_short, "dr12_fec_packed", 521) { dr12(env, args, scaled(10, args)); }

TB_TEST(test_dr12_long, "dr12_fec_packed_long", 522) { dr12(env, args, scaled(64, args)); }

// Enable activity and table reads with 32 of 1,024 allocs active per port, and with the ONUs
// that carry no active alloc asleep
static void activity(Env& env, const TestArgs& args, bool sleepers) {
  const uint64_t frames = scaled(16, args);
  env.set_watchdog((frames + 40) * 2 * kNominalPeriod);
  env.reset();
  for (int p = 0; p < kPorts; ++p) {
    PortPlan plan = dense_plan(env, p, 256, 4, 0, static_cast<uint16_t>(10000 + 5000 * p), 20, false);
    plan.setup.poll_log2 = 7;
    plan.setup.poll_words = 4;
    // Keep fixed words off the idle allocs, which would otherwise be granted every frame
    for (AllocSpec& a : plan.allocs) {
      const bool active = (a.index % 32 == 0);
      a.rate = active ? 300 : 0;
      if (!active) a.fixed = 0;
    }
    for (OnuSpec& onu : plan.onus) {
      if (!sleepers) break;
      onu.sleep_frames = 100;
      onu.aware_frames = 1;
    }
    apply_plan(env, p, plan);

    // Put every ONU without an active alloc in cyclic sleep
    if (sleepers) {
      fast_axil(env);
      for (const OnuSpec& onu : plan.onus) {
        if (onu.onu % 8 != 0) env.write(port_reg(p, kPortPwrCmd), static_cast<uint32_t>(onu.onu) | (2u << 8));
      }
      normal_axil(env);
    }
  }
  for (int p = 0; p < kPorts; ++p) env.start_sync(p, 100 + 13001 * p, kNominalPeriod);
  run_frames(env, 8, "warm-up");
  if (sleepers) {
    for (int p = 0; p < kPorts; ++p) {
      rep().info("port %d: %llu of 256 ONUs asleep", p,
                 static_cast<unsigned long long>(env.model().sleeping_count(p)));
    }
  }
  measure_activity(env, frames, 32.0 * kPorts);
  final_checks(env, all_ports());
}

TB_TEST(test_activity, "activity", 531) { activity(env, args, false); }

TB_TEST(test_activity_asleep, "activity_asleep", 532) { activity(env, args, true); }

// Enable activity and table reads with 224 ONUs of each port asleep on busy allocs, which the
// gather parks, and one wake a frame on every port, each woken ONU sent back to sleep a few frames
// later. The allocs of a woken ONU count as active while it is awake.
static void activity_wakes(Env& env, uint64_t warm_frames, uint64_t frames) {
  constexpr int kAllocsPerOnu = 4;
  constexpr uint64_t kAwakeFrames = 3;
  env.set_watchdog((warm_frames + frames + 40) * 2 * kNominalPeriod);
  env.reset();
  for (int p = 0; p < kPorts; ++p) {
    PortPlan plan = dense_plan(env, p, 256, kAllocsPerOnu, 0, static_cast<uint16_t>(10000 + 5000 * p), 20, false);
    plan.setup.poll_log2 = 7;
    plan.setup.poll_words = 4;

    // Keep fixed words on every alloc of a sleeping ONU, so that the gather parks it
    for (AllocSpec& a : plan.allocs) {
      const bool active = (a.index % 32 == 0);
      const bool sleeper = (a.onu % 8 != 0);
      a.rate = active ? 300 : 0;
      if (!active && !sleeper) a.fixed = 0;
    }
    for (OnuSpec& onu : plan.onus) {
      onu.sleep_frames = 100;
      onu.aware_frames = 1;
    }
    apply_plan(env, p, plan);
    fast_axil(env);
    for (const OnuSpec& onu : plan.onus) {
      if (onu.onu % 8 != 0) power_command(env, p, onu.onu, 2);
    }
    normal_axil(env);
  }
  for (int p = 0; p < kPorts; ++p) env.start_sync(p, 100 + 13001 * p, kNominalPeriod);
  run_frames(env, warm_frames, "warm-up");
  for (int p = 0; p < kPorts; ++p) {
    rep().info("port %d: %llu of 256 ONUs asleep", p,
               static_cast<unsigned long long>(env.model().sleeping_count(p)));
  }

  // After each frame: count the active allocs, send ONUs awake for a few frames back to sleep and
  // offer one wake for the next frame on every port
  WakeTracker tracker(env);
  std::map<int, uint64_t> awake_frames[kPorts];
  uint64_t wakes = 0;
  uint64_t resleeps = 0;
  auto frame_allocs = [&]() {
    double allocs = 0.0;
    fast_axil(env);
    for (int p = 0; p < kPorts; ++p) {
      std::vector<int> sleeping;
      allocs += 32.0;
      for (int onu = 0; onu < 256; ++onu) {
        if (onu % 8 == 0) continue;
        const gd::PwrOnu& pwr = env.model().power(p, onu);
        if (pwr.sleeping()) {
          awake_frames[p].erase(onu);
          if (!tracker.outstanding(p, onu)) sleeping.push_back(onu);
          continue;
        }
        allocs += kAllocsPerOnu;
        if (++awake_frames[p][onu] == kAwakeFrames && pwr.cmd < 0) {
          power_command(env, p, onu, 2);
          ++resleeps;
        }
      }
      if (!sleeping.empty()) {
        const int onu = sleeping[env.rng().below(static_cast<uint32_t>(sleeping.size()))];
        tracker.offer(p, onu, env.cycle() + env.rng().below(kNominalPeriod));
        ++wakes;
      }
    }
    normal_axil(env);
    return allocs;
  };
  measure_activity(env, frames, frame_allocs);
  rep().info("%llu wakes offered, %llu ONUs sent back to sleep", static_cast<unsigned long long>(wakes),
             static_cast<unsigned long long>(resleeps));
  if (env.probes().total("park_push") == 0 || env.probes().total("park_return") == 0) {
    rep().error("no entry was parked or returned while measuring, so the run does not test parking");
  }
  run_frames(env, 3, "drain");
  tracker.check_overdue(2);
  tracker.report("wakes");
  final_checks(env, all_ports());
}

TB_TEST(test_activity_wakes, "activity_wakes", 533) { activity_wakes(env, scaled(8, args), scaled(24, args)); }

TB_TEST(test_activity_wakes_short, "activity_wakes_short", 534) {
  activity_wakes(env, scaled(4, args), scaled(6, args));
}

// Probe entry of one label on one port, the table listing each label's entries in port order
static const ProbeValue& port_probe(Env& env, const char* label, int port) {
  int seen = 0;
  for (const ProbeValue& value : env.probes().values()) {
    if (value.label == label && seen++ == port) return value;
  }
  rep().fatal("no probe %s for port %d", label, port);
}

// Every ONU of port 0 asleep with every alloc parked, then all of them woken before one snapshot
// while the other ports are overloaded, so that one gather returns every entry of the port
static void wake_all_parked(Env& env, uint64_t rounds) {
  constexpr int kWakePort = 0;
  constexpr int kAllocsPerOnu = kAllocs / kOnus;
  constexpr uint16_t kWakeOffset = 22000;
  constexpr uint32_t kAfterDeadline = kNominalPeriod - 8000;
  constexpr uint64_t kParkedAll = static_cast<uint64_t>(kOnus) * kAllocsPerOnu;
  env.set_watchdog((2 * rounds + 12) * 2 * kNominalPeriod);
  env.reset();

  // Give ONU 2k the even allocs and ONU 2k + 1 the odd allocs of block k, so that each list lies in
  // one half and the return walk has its longest form
  PortPlan plan = dense_plan(env, kWakePort, kOnus, kAllocsPerOnu, 0, kWakeOffset, 20, false);
  for (AllocSpec& a : plan.allocs) a.onu = 2 * (a.index / (2 * kAllocsPerOnu)) + (a.index & 1);
  for (OnuSpec& onu : plan.onus) {
    onu.report_alloc = static_cast<uint16_t>(2 * kAllocsPerOnu * (onu.onu / 2) + (onu.onu & 1));
    onu.sleep_frames = 1000;
    onu.aware_frames = 1;
  }
  apply_plan(env, kWakePort, plan);
  fast_axil(env);
  for (const OnuSpec& onu : plan.onus) power_command(env, kWakePort, onu.onu, 2);
  normal_axil(env);

  // Bound of the walk: a cycle per woken ONU and per entry of its longer list, and 6 more
  std::map<int, uint64_t> half_entries[2];
  for (const AllocSpec& a : plan.allocs) ++half_entries[a.index & 1][a.onu];
  uint64_t walk_bound = plan.onus.size() + 6;
  for (const OnuSpec& onu : plan.onus) walk_bound += std::max(half_entries[0][onu.onu], half_entries[1][onu.onu]);
  rep().info("port %d: return walk bound %llu cycles, worst case NUM_ONUS + NUM_ALLOCS + 6 = %d", kWakePort,
             static_cast<unsigned long long>(walk_bound), kOnus + kAllocs + 6);
  if (walk_bound != static_cast<uint64_t>(kOnus + kAllocs + 6)) rep().error("the plan does not reach the worst case");

  // Overload the other ports, their snapshots a little ahead of the wake port's
  for (int p = 1; p < kPorts; ++p) {
    PlanShape shape;
    shape.onus = kOnus;
    shape.allocs_per_onu = kAllocsPerOnu;
    shape.snapshot_offset = static_cast<uint16_t>(kWakeOffset - 5403 * p);
    shape.load = 2.5;
    apply_plan(env, p, make_plan(env.rng(), shape));
  }
  for (int p = 0; p < kPorts; ++p) env.start_sync(p, 100 + 5003 * static_cast<uint64_t>(p), kNominalPeriod);

  std::string reason;
  if (!env.probes().resolve(env.context(), reason)) rep().fatal("probes cannot be read: %s", reason.c_str());
  env.probes().clear();
  env.enable_probes(true);
  run_frames(env, 2, "park every entry");

  // Count the entries parked on the wake port, pushes less returns, and restart the probe counts
  FrameTimer& timer = env.timer(kWakePort);
  const FramerStats& stats = env.framer(kWakePort).stats();
  uint64_t parked = 0;
  uint64_t returned_all = 0;
  auto take_parked = [&]() {
    const uint64_t returned = port_probe(env, "park_return", kWakePort).total;
    parked += port_probe(env, "park_push", kWakePort).total - returned;
    returned_all += returned;
    env.probes().clear();
    return returned;
  };

  // Run past the next snapshot and the deadline of its map
  auto past_next_map = [&](const char* what) {
    const uint64_t previous = timer.last_snapshot();
    env.wait_until([&] { return timer.last_snapshot() != previous; }, 2 * kNominalPeriod, what);
    env.wait_until([&] { return timer.count() >= kAfterDeadline; }, kNominalPeriod, what);
  };

  WakeTracker tracker(env);
  for (uint64_t round = 1; round <= rounds; ++round) {
    // Check the case after the map whose gather parked the entries
    past_next_map("the parking map");
    take_parked();
    const uint64_t asleep = env.model().sleeping_count(kWakePort);
    const uint64_t end_before = stats.last_map_end;
    rep().info("round %llu: %llu of %d ONUs asleep, %llu entries parked", static_cast<unsigned long long>(round),
               static_cast<unsigned long long>(asleep), kOnus, static_cast<unsigned long long>(parked));
    if (asleep != static_cast<uint64_t>(kOnus) || parked != kParkedAll) {
      rep().error("round %llu: the case is not reached, %llu of %d ONUs asleep and %llu of %llu entries parked",
                  static_cast<unsigned long long>(round), static_cast<unsigned long long>(asleep), kOnus,
                  static_cast<unsigned long long>(parked), static_cast<unsigned long long>(kParkedAll));
    }

    // Offer a wake for every ONU of the port and run past the map of the snapshot after them
    const uint64_t previous = timer.last_snapshot();
    const uint64_t cleared = env.cycle();
    const size_t first_wake = tracker.accepted().size();
    for (const OnuSpec& onu : plan.onus) tracker.offer(kWakePort, onu.onu, env.cycle());
    past_next_map("the wake map");
    const uint64_t snapshot = timer.last_snapshot();
    uint64_t in_snapshot = 0;
    for (size_t i = first_wake; i < tracker.accepted().size(); ++i) {
      const WakeTracker::Accepted& wake = tracker.accepted()[i];
      in_snapshot += wake.port == kWakePort && wake.cycle > previous && wake.cycle < snapshot;
    }
    uint64_t woken = 0;
    for (const OnuSpec& onu : plan.onus) woken += env.model().power(kWakePort, onu.onu).woken_settled;
    const ProbeValue& returns = port_probe(env, "park_return", kWakePort);
    const uint64_t first = returns.first_active ? cleared + returns.first_active - 1 - snapshot : 0;
    const uint64_t last = returns.last_active ? cleared + returns.last_active - 1 - snapshot : 0;
    const uint64_t span = returns.last_active ? last - first + 1 : 0;
    const uint64_t returned = take_parked();
    const uint64_t margin = timer.frame_start_cycle() + timer.period() - snapshot - stats.last_map_end;
    rep().info("round %llu: %llu wakes accepted before the snapshot, %llu ONUs woken in it, %llu entries "
               "returned from %llu to %llu cycles after it, %llu cycles against the walk bound of %llu",
               static_cast<unsigned long long>(round), static_cast<unsigned long long>(in_snapshot),
               static_cast<unsigned long long>(woken), static_cast<unsigned long long>(returned),
               static_cast<unsigned long long>(first), static_cast<unsigned long long>(last),
               static_cast<unsigned long long>(span), static_cast<unsigned long long>(walk_bound));
    rep().info("round %llu: map released %llu cycles after its snapshot (%llu for the map before), margin %llu "
               "cycles before its frame (at least %u)", static_cast<unsigned long long>(round),
               static_cast<unsigned long long>(stats.last_map_end), static_cast<unsigned long long>(end_before),
               static_cast<unsigned long long>(margin), kReleaseMargin);
    if (in_snapshot != static_cast<uint64_t>(kOnus) || woken != static_cast<uint64_t>(kOnus) ||
        returned != kParkedAll) {
      rep().error("round %llu: the case is not reached, %llu wakes in one snapshot, %llu ONUs woken, %llu of %llu "
                  "entries returned", static_cast<unsigned long long>(round),
                  static_cast<unsigned long long>(in_snapshot), static_cast<unsigned long long>(woken),
                  static_cast<unsigned long long>(returned), static_cast<unsigned long long>(kParkedAll));
    }
    if (span > walk_bound) {
      rep().error("round %llu: the returns took %llu cycles, above the walk bound of %llu",
                  static_cast<unsigned long long>(round), static_cast<unsigned long long>(span),
                  static_cast<unsigned long long>(walk_bound));
    }

    // Send every ONU back to sleep at the next boundary, whose gather parks the entries again
    tracker.check_overdue(2);
    fast_axil(env);
    for (const OnuSpec& onu : plan.onus) power_command(env, kWakePort, onu.onu, 2);
    normal_axil(env);
  }
  run_frames(env, 2, "drain");
  take_parked();
  env.enable_probes(false);
  tracker.check_overdue(2);
  tracker.report("wake all parked");
  rep().info("%llu entries returned by wakes, %llu parked at the end, smallest release margin %llu cycles",
             static_cast<unsigned long long>(returned_all), static_cast<unsigned long long>(parked),
             static_cast<unsigned long long>(env.min_margin()));
  if (tracker.measured() != rounds * kOnus) {
    rep().error("%llu of %llu woken ONUs were granted", static_cast<unsigned long long>(tracker.measured()),
                static_cast<unsigned long long>(rounds * kOnus));
  }
  final_checks(env, all_ports());
}

TB_TEST(test_wake_all_parked, "wake_all_parked", 535) {
  wake_all_parked(env, std::max<uint64_t>(2, scaled(3, args)));
}

}  // namespace tb
