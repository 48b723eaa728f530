// Top-level test environment
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vgd_top.h"
#include "gd_model.h"
#include "tb_axil.h"
#include "tb_common.h"
#include "tb_framer.h"
#include "tb_onu.h"
#include "tb_probes.h"
#include "tb_spec_alloc.h"
#include "tb_stream.h"
#include "tb_sync.h"
#include "tb_versions.h"

namespace tb {

// Debug option: count RTL assertion failures as errors and keep simulating
bool& keep_going_on_assert();

// Harness self-check before the calendar and hint units exist: the harness takes hints itself,
// holding ready as the hint stream must, and the calendar checkers see the model's maps and
// counters in place of the design's
bool& model_loopback();

// Provisioning of one alloc entry and its traffic
struct AllocSpec {
  int index = 0;
  int onu = 0;
  uint16_t alloc_id = 0;
  uint32_t fixed = 0;
  uint32_t assured = 0;
  uint32_t maximum = 0;
  uint8_t elig = 0;
  uint8_t weight = 0;
  uint8_t est_mode = 0;
  uint8_t timing = 0;
  double rate = 0;
};

// Provisioning of one ONU
struct OnuSpec {
  int onu = 0;
  uint8_t profile = 0;
  uint16_t report_alloc = 0;
  uint64_t eqd = 0;
  bool calendar = false;
  uint16_t doze_frames = 0;
  uint16_t sleep_frames = 0;
  uint16_t aware_frames = 0;
};

// Port registers written before a commit
struct PortSetup {
  uint8_t rate = 2;
  uint8_t cycle_code = 0;
  uint16_t snapshot_offset = 0;
  gd::Profile profile[3];
  uint8_t poll_log2 = 7;
  uint8_t poll_words = 4;
  uint8_t stale = 6;
};

class Env {
 public:
  explicit Env(uint64_t seed);
  ~Env();

  Env(const Env&) = delete;
  Env& operator=(const Env&) = delete;

  // Port index of a harness agent, a fatal error for a port that the build does not have
  static int in_build(int port);

  // Simulation
  void step();
  void run(uint64_t cycles);
  void wait_until(const std::function<bool()>& done, uint64_t limit, const char* what);
  uint64_t cycle() const { return cycle_; }
  void set_watchdog(uint64_t cycles) { watchdog_ = cycle_ + cycles; }

  // Reset
  void assert_reset();
  void release_reset();
  void reset(uint64_t low_cycles = 5);
  void wait_init();
  bool in_reset() const { return in_reset_; }
  bool irq_level() const { return dut_->irq_o != 0; }
  uint64_t release_cycle() const { return release_cycle_; }

  // Register access, checked against the model's expected response
  uint8_t write(uint16_t addr, uint32_t data, uint8_t strb = 0xF);
  uint32_t read(uint16_t addr, uint8_t* resp = nullptr);
  uint32_t read_checked(uint16_t addr, uint8_t* resp = nullptr);
  uint8_t table_write(int table, int port, int index, const uint32_t words[4]);
  uint8_t table_read(int table, int port, int index, uint32_t words[4]);
  void commit(int port) { write(port_reg(port, kPortCommit), 1); }
  void wait_commit(int port, uint64_t limit);

  // Provisioning
  void setup_port(int port, const PortSetup& setup);
  void provision_onu(int port, const OnuSpec& spec);
  void provision_alloc(int port, const AllocSpec& spec);
  void delete_alloc(int port, int index);
  uint8_t calendar_write(int port, int entry, const gd::CalEntry& cal);

  // Frame sync
  void start_sync(int port, uint64_t delay, double period);
  void wait_frames(int port, uint64_t frames);
  void wait_maps(int port, uint64_t maps);

  // Checks and summary
  void check_counters(int port);
  void check_status(int port);
  void check_irq();
  void check_hint_registers();
  uint32_t drain_eqd(int port);
  uint32_t check_eqd_read(int port, const AxilOpPtr& op);
  uint32_t expected_status(int port) const;
  bool frame_pending(int port, uint64_t addr_cycle);
  uint32_t expected_irq() const;
  void summary();
  uint64_t min_margin() const;

  Vgd_top& dut() { return *dut_; }
  Rng& rng() { return rng_; }
  gd::Model& model() { return *model_; }
  AxilMaster& axil() { return *axil_; }
  RptDriver& rpt(int port) { return *rpt_[in_build(port)]; }
  GntSink& gnt(int port) { return *gnt_[in_build(port)]; }
  SideDriver& hint() { return *hint_; }
  SideDriver& wake() { return *wake_; }
  SyncDriver& sync(int port) { return *sync_[in_build(port)]; }
  FrameTimer& timer(int port) { return *timer_[in_build(port)]; }
  OnuPort& onus(int port) { return *onus_[in_build(port)]; }
  Framer& framer(int port) { return *framer_[in_build(port)]; }
  Probes& probes() { return probes_; }
  VersionTracker& versions() { return versions_; }
  VerilatedContext* context() { return context_.get(); }
  void enable_probes(bool on) { probes_on_ = on; }

  // Expected-response checking can be switched off for directed error cases
  void set_check_responses(bool on) { check_responses_ = on; }
  uint64_t response_mismatches() const { return response_mismatches_; }

  uint64_t sync_missing(int port) const { return timer_[in_build(port)]->missing(); }
  uint64_t sync_relocks(int port) const { return timer_[in_build(port)]->relocks(); }

  using FrameHook = std::function<void(const FrameEvent&)>;
  void set_frame_hook(FrameHook hook) { frame_hook_ = std::move(hook); }
  using MapHook = std::function<void(int port, const std::vector<uint64_t>& beats)>;
  void set_map_hook(MapHook hook) { map_hook_ = std::move(hook); }
  using RecordHook = std::function<void(int port, uint64_t beat, uint64_t cycle)>;
  void set_record_hook(RecordHook hook) { record_hook_ = std::move(hook); }
  using HintHook = std::function<void(uint64_t beat, uint64_t cycle)>;
  void set_hint_hook(HintHook hook) { hint_hook_ = std::move(hook); }
  using WakeHook = std::function<void(uint64_t beat, uint64_t cycle)>;
  void set_wake_hook(WakeHook hook) { wake_hook_ = std::move(hook); }
  using StepHook = std::function<void(uint64_t cycle)>;
  void set_step_hook(StepHook hook) { step_hook_ = std::move(hook); }
  using SnapHook = std::function<void(int port, const FrameEvent& event, const gd::SnapInfo& info)>;
  void set_snap_hook(SnapHook hook) { snap_hook_ = std::move(hook); }

  uint64_t cycle_id(int port) const { return cycle_ids_[in_build(port)]; }
  uint64_t held_commits(int port) const { return held_commits_[in_build(port)]; }
  const std::vector<uint64_t>& snapshot_cycles(int port) const { return snapshots_[in_build(port)]; }

 private:
  void on_write_response(const AxilOp& op);
  void on_frame_event(const FrameEvent& event);
  void on_record(int port, uint64_t beat, uint64_t cycle);
  void on_skip(int port, uint64_t cycle_id);
  void check_init_quiet();
  void check_model_job(int port, uint16_t frame, const gd::JobTrace& trace, const SpecJob& spec);
  void check_rtl_error();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vgd_top> dut_;
  Rng rng_;
  std::unique_ptr<gd::Model> model_;
  std::unique_ptr<AxilMaster> axil_;
  std::vector<std::unique_ptr<RptDriver>> rpt_;
  std::vector<std::unique_ptr<GntSink>> gnt_;
  std::unique_ptr<SideDriver> hint_;
  std::unique_ptr<SideDriver> wake_;
  std::vector<std::unique_ptr<SyncDriver>> sync_;
  std::vector<std::unique_ptr<FrameTimer>> timer_;
  std::vector<std::unique_ptr<OnuPort>> onus_;
  std::vector<std::unique_ptr<Framer>> framer_;
  std::array<uint64_t, kPorts> cycle_ids_{};
  std::array<uint64_t, kPorts> last_ranging_{};
  std::array<uint64_t, kPorts> held_commits_{};
  std::array<std::vector<uint64_t>, kPorts> snapshots_;
  Probes probes_;
  bool probes_on_ = false;
  VersionTracker versions_;

  uint64_t cycle_ = 0;
  uint64_t watchdog_ = ~0ULL;
  bool in_reset_ = false;
  uint64_t reset_cycles_ = 0;
  uint64_t release_cycle_ = 0;
  bool init_error_ = false;
  bool check_responses_ = true;
  uint64_t response_mismatches_ = 0;
  FrameHook frame_hook_;
  RecordHook record_hook_;
  MapHook map_hook_;
  HintHook hint_hook_;
  WakeHook wake_hook_;
  SnapHook snap_hook_;
  StepHook step_hook_;
  uint64_t hint_closed_cycle_ = ~0ULL;
  std::array<bool, 5> tbl_cached_{};
  std::array<uint32_t, 5> tbl_cache_{};
};

}  // namespace tb
