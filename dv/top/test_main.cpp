// Main path tests: records to maps on all four ports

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
