// Calendar check at commit

#include "tb_plan.h"
#include "tb_report.h"
#include "tb_tables.h"
#include "tb_test.h"

namespace tb {

namespace {

constexpr int kPort = 0;
constexpr uint32_t kRefusedBit = 1u << 1;

struct CommitState {
  bool pending;
  bool refused;
  uint32_t reason;
  uint32_t applied;
};

CommitState read_commit(Env& env) {
  const uint32_t value = env.read(port_reg(kPort, kPortCommit));
  return {(value & 1) != 0, (value & kRefusedBit) != 0, (value >> 4) & 0xF, value >> 16};
}

void write_table(Env& env, int table, int index, const EntryWords& words, const char* what) {
  const uint8_t resp = env.table_write(table, kPort, index, words.data());
  if (resp != kRespOkay) rep().error("%s: response %u, expected OKAY", what, resp);
}

// Commit and wait until the port has taken or refused it
CommitState commit_and_wait(Env& env, const char* what) {
  env.commit(kPort);
  const uint64_t limit = 6 * kNominalPeriod;
  const uint64_t end = env.cycle() + limit;
  CommitState state = read_commit(env);
  while (state.pending) {
    if (env.cycle() >= end) {
      rep().error("%s: commit still pending after %llu cycles", what,
                  static_cast<unsigned long long>(limit));
      break;
    }
    env.run(500);
    state = read_commit(env);
  }
  rep().info("%s: COMMIT refused %d reason %u, %u applied", what, state.refused, state.reason,
             state.applied);
  return state;
}

SlaFields fixed_interval_alloc(uint32_t alloc_id, uint32_t onu) {
  SlaFields sla;
  sla.alloc_id = alloc_id;
  sla.onu = onu;
  sla.timing = 1;
  sla.maximum = 2000;
  return sla;
}

CalFields calendar_entry(uint32_t alloc, uint32_t interval, uint32_t phase, uint32_t size) {
  CalFields cal;
  cal.alloc = alloc;
  cal.interval = interval;
  cal.phase = phase;
  cal.fixed_size = size;
  return cal;
}

}  // namespace

// Reason 2 counts only the allocs of the same ONU, and a commit right after a calendar write
// waits for the check of that write and then applies
TB_TEST(test_calendar_check, "calendar_check", 601) {
  (void)args;
  env.set_watchdog(40 * kNominalPeriod);
  env.reset();

  // Start the port with no allocs
  PortSetup setup;
  env.setup_port(kPort, setup);
  env.write(port_reg(kPort, kPortSync), kNominalPeriod | (4u << 24));
  env.start_sync(kPort, 500, kNominalPeriod);
  env.wait_frames(kPort, 3);
  CommitState start = commit_and_wait(env, "port settings");
  if (start.refused) rep().error("port settings: commit refused with reason %u", start.reason);

  // Two calendar ONUs with fixed-interval allocs
  OnuFields onu;
  onu.calendar = true;
  onu.report_alloc = 40;
  write_table(env, 1, 6, onu_words(onu), "calendar ONU 6");
  onu.report_alloc = 41;
  write_table(env, 1, 7, onu_words(onu), "calendar ONU 7");
  write_table(env, 0, 20, sla_words(fixed_interval_alloc(0x120, 6)), "SLA 20 on ONU 6");
  write_table(env, 0, 21, sla_words(fixed_interval_alloc(0x121, 6)), "SLA 21 on ONU 6");
  write_table(env, 0, 22, sla_words(fixed_interval_alloc(0x122, 7)), "SLA 22 on ONU 7");

  // A 1,000-word alloc of interval 1 ahead of an interval-2 alloc of the same ONU
  rep().info("same ONU: 1,000 words of variation ahead of a fixed-interval alloc");
  write_table(env, 2, 0, cal_words(calendar_entry(20, 1, 0, 1000)), "CAL 0 for SLA 20");
  write_table(env, 2, 1, cal_words(calendar_entry(21, 2, 1, 64)), "CAL 1 for SLA 21");
  CommitState same = commit_and_wait(env, "same ONU");
  if (same.pending || !same.refused || same.reason != 2) {
    rep().error("same ONU: expected a refusal with reason 2, COMMIT pending %d refused %d reason %u",
                same.pending, same.refused, same.reason);
  }
  if (same.applied != start.applied) {
    rep().error("same ONU: %u commits applied, expected %u", same.applied, start.applied);
  }

  // The same sizes with the interval-2 alloc on another ONU
  rep().info("other ONU: the interval-2 alloc moves to ONU 7");
  write_table(env, 2, 1, cal_words(calendar_entry(22, 2, 1, 64)), "CAL 1 for SLA 22");
  CommitState other = commit_and_wait(env, "other ONU");
  if (other.pending || other.refused) {
    rep().error("other ONU: expected the commit to apply, COMMIT pending %d refused %d reason %u",
                other.pending, other.refused, other.reason);
  }
  if (other.applied != start.applied + 1) {
    rep().error("other ONU: %u commits applied, expected %u", other.applied, start.applied + 1);
  }
}

}  // namespace tb
