// Error record tests

#include "tb_plan.h"
#include "tb_report.h"
#include "tb_test.h"

namespace tb {

namespace {

void check_drop_counters(Env& env, int port) {
  const uint32_t bad_tag = env.read_checked(port_reg(port, kPortCntBadTag));
  const uint32_t bad_type = env.read_checked(port_reg(port, kPortCntBadType));
  const uint32_t ranging = env.read_checked(port_reg(port, kPortCntRanging));
  rep().info("port %d: CNT_BAD_TAG %u (model %llu), CNT_BAD_TYPE %u (model %llu), CNT_RANGING %u "
             "(model %llu)", port, bad_tag,
             static_cast<unsigned long long>(env.model().counters(port).bad_tag), bad_type,
             static_cast<unsigned long long>(env.model().counters(port).bad_type), ranging,
             static_cast<unsigned long long>(env.model().counters(port).ranging));
}

std::vector<PortPlan> provision(Env& env, const std::vector<uint8_t>& rates) {
  std::vector<PortPlan> plans;
  for (int p = 0; p < kPorts; ++p) {
    PlanShape shape;
    shape.onus = 4;
    shape.allocs_per_onu = 3;
    shape.rate = rates[p];
    shape.cycle_code = static_cast<uint8_t>(p & 1);
    shape.snapshot_offset = static_cast<uint16_t>(10000 + 6000 * p);
    shape.load = 1.2;
    shape.idle_share = 0;
    PortPlan plan = make_plan(env.rng(), shape);
    apply_plan(env, p, plan);
    plans.push_back(plan);
  }
  return plans;
}

uint64_t bad_type_beat(Rng& rng, uint32_t type) {
  return (rng.next() & 0x0FFFFFFFFFFFFFFFULL) | (static_cast<uint64_t>(type) << 60);
}

}  // namespace

TB_TEST(test_error_records, "error_records", 401) {
  const uint64_t frames = scaled(5, args);
  env.set_watchdog((3 * frames + 30) * 2 * kNominalPeriod);
  env.reset();
  env.write(kRegIrqEnable, 0x40404040);

  // Ports 0, 1, 3 at 10G, port 2 off
  std::vector<PortPlan> plans = provision(env, {2, 2, 0, 2});
  for (int p = 0; p < kPorts; ++p) env.start_sync(p, 100 + 9973 * p, kNominalPeriod);
  run_frames(env, frames, "traffic");

  // Unknown tags, future generations, undefined types and ranging results
  rep().info("injecting unknown tags, future generations, undefined types and ranging results");
  std::vector<bool> used(kAllocs, false);
  for (const AllocSpec& a : plans[0].allocs) used[a.index] = true;
  int injected = 0;
  for (int i = 0; i < 40; ++i) {
    RecordDesc r;
    r.report_valid = env.rng().chance(0.5);
    r.frame = env.rng().below(256);
    r.occupancy = env.rng().below(1u << 20);
    r.used = env.rng().below(2000);
    if (i % 2 == 0) {
      int index = static_cast<int>(env.rng().below(kAllocs));
      while (used[index]) index = static_cast<int>(env.rng().below(kAllocs));
      r.tag = (env.rng().below(16) << 10) | static_cast<uint32_t>(index);
    } else {
      const AllocSpec& a = plans[0].allocs[env.rng().below(plans[0].allocs.size())];
      const uint32_t gen = env.model().est(0, a.index).gen;
      r.tag = (((gen + 1 + env.rng().below(15)) & 0xF) << 10) | static_cast<uint32_t>(a.index);
    }
    env.rpt(0).push(encode_record(r));
    ++injected;
  }
  static const uint32_t kBadTypes[] = {0x0, 0x3, 0x4, 0x5, 0x6, 0x7, 0x8, 0x9, 0xA, 0xE, 0xF};
  for (uint32_t type : kBadTypes) {
    env.rpt(0).push(bad_type_beat(env.rng(), type));
    env.rpt(1).push(bad_type_beat(env.rng(), type));
  }
  for (int i = 0; i < 7; ++i) {
    env.rpt(0).push(encode_ranging(env.rng().below(256), env.rng().below(256),
                                   static_cast<int32_t>(env.rng().below(1u << 20)) - (1 << 19)));
    env.rpt(3).push(encode_ranging(env.rng().below(256), 3, -5));
  }

  // Records on the port whose rate is off
  for (int i = 0; i < 12; ++i) {
    RecordDesc r;
    r.tag = static_cast<uint32_t>(plans[2].allocs[i % plans[2].allocs.size()].index);
    r.used = 10;
    env.rpt(2).push(encode_record(r));
  }

  // Old generations: delete allocs with records in flight, then reuse one index
  const AllocSpec deleted_a = plans[0].allocs[0];
  const AllocSpec deleted_b = plans[0].allocs[1];
  rep().info("port 0: deleting allocs %d and %d with records in flight", deleted_a.index,
             deleted_b.index);
  fast_axil(env);
  env.delete_alloc(0, deleted_a.index);
  env.delete_alloc(0, deleted_b.index);
  env.commit(0);
  normal_axil(env);
  env.wait_commit(0, 4 * kNominalPeriod);
  env.onus(0).source(deleted_a.index).rate = 1000;
  run_frames(env, 2, "after delete");
  AllocSpec reused = deleted_a;
  reused.alloc_id = static_cast<uint16_t>((deleted_a.alloc_id + 77) & 0x3FFF);
  rep().info("port 0: alloc %d provisioned again as alloc-ID %u", reused.index, reused.alloc_id);
  fast_axil(env);
  env.provision_alloc(0, reused);
  env.commit(0);
  normal_axil(env);
  for (int i = 0; i < 10; ++i) {
    RecordDesc r;
    r.report_valid = true;
    r.tag = (static_cast<uint32_t>(env.model().est(0, deleted_b.index).gen) << 10) |
            static_cast<uint32_t>(deleted_b.index);
    r.occupancy = 5000;
    r.used = 1;
    env.rpt(0).push(encode_record(r));
  }
  run_frames(env, 2, "reuse committed");

  // Records of the reused entry that carry its previous generation
  const uint32_t gen_now = env.model().est(0, reused.index).gen;
  rep().info("port 0: alloc %d is at generation %u, sending records of generation %u", reused.index,
             gen_now, (gen_now + 15) & 0xF);
  for (int i = 0; i < 8; ++i) {
    RecordDesc r;
    r.report_valid = true;
    r.tag = (((gen_now + 15) & 0xF) << 10) | static_cast<uint32_t>(reused.index);
    r.frame = env.timer(0).frame();
    r.occupancy = 30000;
    r.used = 100;
    env.rpt(0).push(encode_record(r));
  }
  run_frames(env, frames, "after reuse");

  // Drop counters, status and interrupts
  for (int p = 0; p < kPorts; ++p) check_drop_counters(env, p);
  std::vector<int> ports = {0, 1, 2, 3};
  final_checks(env, ports);
  if (env.model().counters(0).bad_tag < static_cast<uint64_t>(injected) ||
      env.model().counters(0).bad_type == 0 || env.model().counters(0).ranging == 0 ||
      env.model().counters(2).bad_tag == 0) {
    rep().error("the stimulus did not reach every drop counter in the model");
  }

  // Clear the drop status bits and counters
  rep().info("clearing status bits and counters");
  for (int p = 0; p < kPorts; ++p) {
    env.write(port_reg(p, kPortStatus), (1u << kStBadTag) | (1u << kStBadType) | (1u << kStRangingDrop));
    env.write(port_reg(p, kPortCntBadType), 0);
    env.write(port_reg(p, kPortCntRanging), 0);
  }
  for (int p = 0; p < kPorts; ++p) {
    env.check_status(p);
    env.read_checked(port_reg(p, kPortCntBadType));
    env.read_checked(port_reg(p, kPortCntRanging));
  }

  // Reset under traffic, then provision again
  env.wait_until([&] { return env.framer(1).in_map() || env.rpt(0).valid(); }, 2 * kNominalPeriod,
                 "traffic to cut");
  rep().info("reset under traffic (map in flight on port 1: %d, %zu records queued on port 0)",
             env.framer(1).in_map(), static_cast<size_t>(env.rpt(0).pending()));
  env.assert_reset();
  env.run(4);
  env.release_reset();
  env.wait_init();
  for (int p = 0; p < kPorts; ++p) env.onus(p).clear();
  plans = provision(env, {2, 1, 2, 2});
  for (int p = 0; p < kPorts; ++p) env.start_sync(p, 500 + 7001 * p, kNominalPeriod);
  run_frames(env, frames, "after reset");
  final_checks(env, ports);
}

}  // namespace tb
