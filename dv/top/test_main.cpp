// Main path tests: records to maps on all four ports

#include <algorithm>
#include <set>

#include "tb_plan.h"
#include "tb_report.h"
#include "tb_test.h"

namespace tb {

namespace {

struct PortShape {
  uint8_t rate;
  uint8_t cycle_code;
  uint16_t snapshot_offset;
  bool fec;
  uint64_t sync_delay;
};

void run_main(Env& env, const TestArgs& args, int onus, int allocs_per_onu, uint64_t frames,
              double load, const char* what) {
  static const PortShape kShapes[kMaxPorts] = {
      {2, 0, 20000, false, 100},
      {2, 1, 15000, false, 100 + 7919},
      {1, 2, 25000, false, 100 + 20011},
      {2, 2, 5000, true, 100 + 33331},
  };
  env.set_watchdog((frames + 20) * 2 * kNominalPeriod);
  env.reset();

  // Provision every port and request its first commit
  std::vector<int> ports;
  for (int p = 0; p < kPorts; ++p) {
    PlanShape shape;
    shape.onus = onus;
    shape.allocs_per_onu = allocs_per_onu;
    shape.rate = kShapes[p].rate;
    shape.cycle_code = kShapes[p].cycle_code;
    shape.snapshot_offset = kShapes[p].snapshot_offset;
    shape.fec = kShapes[p].fec;
    shape.load = load;
    const PortPlan plan = make_plan(env.rng(), shape);
    rep().info("port %d: %d ONUs, %zu allocs, rate %u, N %d, snapshot offset %u", p, onus,
               plan.allocs.size(), shape.rate, cycle_frames_of(shape.cycle_code),
               shape.snapshot_offset);
    apply_plan(env, p, plan);
    ports.push_back(p);
  }
  rep().info("provisioned in %llu cycles", static_cast<unsigned long long>(env.cycle()));

  // Start the frame syncs, unaligned
  for (int p = 0; p < kPorts; ++p) env.start_sync(p, kShapes[p].sync_delay, kNominalPeriod);
  run_frames(env, frames, what);
  final_checks(env, ports);
  for (int p = 0; p < kPorts; ++p) {
    if (env.framer(p).stats().maps + 2 < frames) {
      rep().error("port %d: %llu maps in %llu frames", p,
                  static_cast<unsigned long long>(env.framer(p).stats().maps),
                  static_cast<unsigned long long>(frames));
    }
  }
  rep().info("smallest release margin over all ports: %llu cycles",
             static_cast<unsigned long long>(env.min_margin()));
  (void)args;
}

// Give the allocs of a plan every weight from 1 to 255 in turn, and the last alloc elig 0 and weight 0
void sweep_weights(Env& env, PortPlan& plan, bool reverse) {
  const int count = static_cast<int>(plan.allocs.size());
  for (int i = 0; i < count; ++i) {
    AllocSpec& a = plan.allocs[i];
    if (i == count - 1) {
      a.elig = 0;
      a.weight = 0;
      continue;
    }
    const int weight = i % 255 + 1;
    a.weight = static_cast<uint8_t>(reverse ? 256 - weight : weight);

    // Room above the guaranteed words, so that every alloc takes part in its fill
    if (a.elig == 0) {
      a.elig = static_cast<uint8_t>(1 + i % 2);
      a.maximum = std::min<uint32_t>(a.fixed + a.assured + 1 + env.rng().below(1500), (1u << 18) - 1);
    }
  }
}

}  // namespace

TB_TEST(test_main_small, "main_small", 301) {
  run_main(env, args, 4, 2, scaled(24, args), 1.5, "main small");
}

// Every ONU and alloc entry of the build, 256 ONUs with 4 allocs each in the full build
TB_TEST(test_main_full, "main_full", 302) {
  run_main(env, args, kOnus, kAllocs / kOnus, scaled(6, args), 1.5, "main full");
}

TB_TEST(test_main_full_long, "main_full_long", 303) {
  run_main(env, args, kOnus, kAllocs / kOnus, scaled(40, args), 1.5, "main full long");
}

}  // namespace tb

namespace tb {

// Every alloc weight from 1 to 255 on two ports, and weight 0 on an alloc outside the fills, so that
// the commit copy looks up every reciprocal. A second commit gives every alloc the weight 256 - w.
TB_TEST(test_weight_sweep, "weight_sweep", 304) {
  static const uint8_t kRates[2] = {2, 1};
  static const uint8_t kCycles[2] = {1, 2};
  static const uint16_t kOffsets[2] = {20000, 12000};
  const uint64_t frames = scaled(8, args);
  env.set_watchdog((2 * frames + 20) * 2 * kNominalPeriod);
  env.reset();

  // Port 0 at 10G with N = 2, port 1 at 2.5G with N = 4, 256 allocs each
  std::vector<PortPlan> plans;
  for (int p = 0; p < 2; ++p) {
    PlanShape shape;
    shape.onus = 64;
    shape.allocs_per_onu = 4;
    shape.rate = kRates[p];
    shape.cycle_code = kCycles[p];
    shape.snapshot_offset = kOffsets[p];
    shape.load = 1.6;
    shape.idle_share = 0;
    PortPlan plan = make_plan(env.rng(), shape);
    sweep_weights(env, plan, p == 1);
    apply_plan(env, p, plan);
    rep().info("port %d: %zu allocs with weights 1 to 255 and one with weight 0, rate %u, N %d", p,
               plan.allocs.size(), shape.rate, cycle_frames_of(shape.cycle_code));
    plans.push_back(plan);
  }

  // Collect the weights whose allocs got fill words, from the model's jobs
  std::array<std::set<int>, 2> filled;
  env.set_snap_hook([&](int port, const FrameEvent& event, const gd::SnapInfo& info) {
    (void)event;
    if (port > 1 || !info.job) return;
    for (const gd::GrantRec& rec : env.model().last_job(port).alloc.records) {
      if (rec.fill == 0) continue;
      for (const AllocSpec& a : plans[port].allocs) {
        if (a.index == rec.index) filled[port].insert(a.weight);
      }
    }
  });
  env.start_sync(0, 100, kNominalPeriod);
  env.start_sync(1, 100 + 17011, kNominalPeriod);
  run_frames(env, frames, "first weights");

  // Commit the mirrored weights while the traffic runs
  rep().info("writing weight 256 - w into every alloc of both ports");
  for (int p = 0; p < 2; ++p) {
    for (AllocSpec& a : plans[p].allocs) {
      if (a.elig != 0) a.weight = static_cast<uint8_t>(256 - a.weight);
    }
    fast_axil(env);
    for (const AllocSpec& a : plans[p].allocs) env.provision_alloc(p, a);
    env.commit(p);
    normal_axil(env);
  }
  run_frames(env, frames, "mirrored weights");
  env.set_snap_hook(nullptr);

  for (int p = 0; p < 2; ++p) {
    rep().info("port %d: %llu maps compared, %zu of 255 weights got fill words, %llu commits applied", p,
               static_cast<unsigned long long>(env.framer(p).stats().maps), filled[p].size(),
               static_cast<unsigned long long>(env.model().counters(p).commits));
    if (env.model().counters(p).commits < 2) rep().error("port %d: the second commit was not applied", p);
    if (filled[p].empty()) rep().error("port %d: no fill words were granted", p);
  }
  final_checks(env, {0, 1});
}

}  // namespace tb
