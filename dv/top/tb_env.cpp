// Top-level test environment

#include "tb_env.h"

#include <algorithm>

#include "../cover/tb_coverage.h"
#include "tb_report.h"

namespace tb {

bool& keep_going_on_assert() {
  static bool keep_going = false;
  return keep_going;
}

bool& model_loopback() {
  static bool loopback = false;
  return loopback;
}

namespace {

constexpr uint64_t kAccessLimit = 200000;
constexpr uint64_t kAdvanceInterval = 4096;

// Calendar copy time that the loopback gives the hint stream after an applied commit
constexpr uint64_t kLoopbackCopyCycles = 80;

// Silent cycles after which the harness prints a progress line of its own. Eleven frames leave
// no line to a test that prints every ten frames, as run_frames does.
constexpr uint64_t kProgressCycles = 11ULL * kNominalPeriod;

// Registers that the loopback reads from the model
bool loopback_register(uint16_t addr) {
  if (addr == kRegIrqGlb || addr == kRegIrqGlbEn) return true;
  if (addr >= kRegHintLate && addr <= kRegHintType) return true;
  if (addr < 0x100) return false;
  const uint16_t offset = addr & 0xFF;
  return offset == kPortCommit || offset == kPortCntRefused;
}

// Print the frames, maps and errors so far, for a test that has printed nothing for a while
void progress_line(Env& env) {
  std::string maps;
  for (int p = 0; p < kPorts; ++p) {
    maps += strf(" p%d %llu", p, static_cast<unsigned long long>(env.framer(p).stats().maps));
  }
  rep().info("progress: %llu frame periods simulated, port 0 frame %llu, maps%s, %llu errors so far",
             static_cast<unsigned long long>(env.cycle() / kNominalPeriod),
             static_cast<unsigned long long>(env.timer(0).frames()), maps.c_str(),
             static_cast<unsigned long long>(rep().errors()));
}

}  // namespace

Env::Env(uint64_t seed) : rng_(seed) {
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(static_cast<int>(seed & 0x7FFFFFFF));
  context_->fatalOnError(false);
  dut_ = std::make_unique<Vgd_top>(context_.get(), "TOP");
  model_ = std::make_unique<gd::Model>(kPorts, kOnus, kAllocs);
  axil_ = std::make_unique<AxilMaster>(rng_);
  hint_ = std::make_unique<SideDriver>("hint", rng_);
  wake_ = std::make_unique<SideDriver>("wake", rng_);
  for (int p = 0; p < kPorts; ++p) {
    rpt_.push_back(std::make_unique<RptDriver>(p, rng_));
    gnt_.push_back(std::make_unique<GntSink>(p, rng_));
    sync_.push_back(std::make_unique<SyncDriver>(p));
    timer_.push_back(std::make_unique<FrameTimer>(p));
    onus_.push_back(std::make_unique<OnuPort>(p, rng_));
    framer_.push_back(std::make_unique<Framer>(p, *model_));
  }
  hint_->set_listener([this](uint64_t beat, uint64_t cycle) {
    model_->hint_accepted(beat, cycle);
    if (hint_hook_) hint_hook_(beat, cycle);
  });
  wake_->set_listener([this](uint64_t beat, uint64_t cycle) {
    model_->wake_accepted(beat, cycle);
    if (wake_hook_) wake_hook_(beat, cycle);
  });

  // Connect agents, references and the model
  axil_->set_response_listener([this](const AxilOp& op) {
    if (op.write) on_write_response(op);
  });
  for (int p = 0; p < kPorts; ++p) {
    rpt_[p]->set_listener(
        [this](int port, uint64_t beat, uint64_t cycle) { on_record(port, beat, cycle); });
    gnt_[p]->set_listener([this](int port, uint64_t beat, bool last, uint64_t cycle) {
      framer_[port]->beat(beat, last, cycle);
    });
    sync_[p]->set_listener([this](int port, uint64_t edge) { timer_[port]->edge(edge); });
    timer_[p]->set_listener([this](const FrameEvent& event) { on_frame_event(event); });
    timer_[p]->set_load_query([this](int port, uint64_t cycle, uint64_t lock_cycle, uint16_t& value) {
      return model_->take_frame_load(port, cycle, lock_cycle, value);
    });
    timer_[p]->set_cfg_query([this](int port, uint32_t& offset, int& frames) {
      const gd::PortCfg& cfg = model_->active_cfg(port);
      offset = cfg.snapshot_offset;
      frames = cfg.frames();
    });
    framer_[p]->set_map_listener([this](int port, const std::vector<uint64_t>& beats) {
      onus_[port]->map_received(beats);
      if (map_hook_ && !model_loopback()) map_hook_(port, beats);
    });
    framer_[p]->set_compare(!model_loopback());
    framer_[p]->set_skip_listener([this](int port, uint64_t cycle_id) { on_skip(port, cycle_id); });
  }

  // Start in reset, with a falling edge on the reset pin
  in_reset_ = true;
  dut_->clk_i = 0;
  dut_->rst_ni = 1;
  dut_->frame_sync_i = 0;
  dut_->eval();
  dut_->rst_ni = 0;
  dut_->eval();
}

Env::~Env() {
  if (dut_) {
    dut_->final();
    gd_cover::write(context_.get());
  }
}

int Env::in_build(int port) {
  if (port < 0 || port >= kPorts) {
    rep().fatal("port %d is not in this build of the harness, which has %d ports", port, kPorts);
  }
  return port;
}

void Env::step() {
  rep().set_cycle(cycle_);
  if (cycle_ >= watchdog_) rep().fatal("watchdog expired, the test hung");

  // Print progress after eleven silent frames
  if (cycle_ >= rep().line_cycle() + kProgressCycles) progress_line(*this);

  Vgd_top& dut = *dut_;
  if (step_hook_) step_hook_(cycle_);

  // Drive the inputs of this cycle
  dut.clk_i = 0;
  dut.rst_ni = in_reset_ ? 0 : 1;
  for (int p = 0; p < kPorts; ++p) {
    sync_[p]->drive(dut, cycle_);
    onus_[p]->tick(cycle_, *rpt_[p]);
    rpt_[p]->drive(dut, cycle_, in_reset_);
    gnt_[p]->drive(dut, cycle_, in_reset_);
  }
  axil_->drive(dut, cycle_, in_reset_);
  hint_->drive(dut.hint_tdata_i, dut.hint_tvalid_i, cycle_, in_reset_);
  wake_->drive(dut.wake_tdata_i, dut.wake_tvalid_i, cycle_, in_reset_);
  context_->timeInc(1);
  dut.eval();
  check_rtl_error();

  // Sample the handshakes of this cycle
  // Async reset reaches the outputs only at a clock edge in simulation when it starts asserted
  if (!in_reset_ || reset_cycles_ >= 2) axil_->sample(dut, cycle_, in_reset_);
  for (int p = 0; p < kPorts; ++p) {
    rpt_[p]->sample(dut, cycle_, in_reset_);
    gnt_[p]->sample(dut, cycle_, in_reset_);
  }
  bool hint_ready = dut.hint_tready_o;
  if (model_loopback()) {
    const bool swept = !in_reset_ && cycle_ >= release_cycle_ + kResetSyncCycles + kInitSweep - 1;
    const bool copying = hint_closed_cycle_ != ~0ULL && cycle_ >= hint_closed_cycle_ &&
                         cycle_ < hint_closed_cycle_ + kLoopbackCopyCycles;
    hint_ready = swept && !copying;
  }
  hint_->sample(hint_ready, cycle_, in_reset_);
  wake_->sample(dut.wake_tready_o, cycle_, in_reset_);
  check_init_quiet();
  if (cycle_ == hint_closed_cycle_ && dut.hint_tready_o) {
    rep().error("hint_tready_o high in the cycle after a boundary that applied a commit");
  }
  if (probes_on_) probes_.sample();

  // Reference frame timing
  for (int p = 0; p < kPorts; ++p) {
    if (!in_reset_) timer_[p]->tick(cycle_);
  }

  // Clock edge
  dut.clk_i = 1;
  context_->timeInc(1);
  dut.eval();
  check_rtl_error();
  ++cycle_;
  if (in_reset_) ++reset_cycles_;
  if ((cycle_ % kAdvanceInterval) == 0) model_->advance(cycle_);
}

void Env::check_rtl_error() {
  if (!context_->gotError()) return;
  context_->gotError(false);
  if (keep_going_on_assert()) {
    rep().error("the RTL reported a failed assertion or error at simulation time %llu",
                static_cast<unsigned long long>(context_->time()));
    return;
  }
  rep().fatal("the RTL stopped on a failed assertion or error at simulation time %llu",
              static_cast<unsigned long long>(context_->time()));
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) step();
}

void Env::wait_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  const uint64_t end = cycle_ + limit;
  while (!done()) {
    if (cycle_ >= end) rep().fatal("timed out after %llu cycles waiting for %s",
                                   static_cast<unsigned long long>(limit), what);
    step();
  }
}

void Env::check_init_quiet() {
  if (in_reset_ || init_error_) return;
  const uint64_t quiet_end = release_cycle_ + kResetSyncCycles + kInitSweep - 1;
  if (cycle_ >= quiet_end) return;
  const Vgd_top& dut = *dut_;
  if (dut.s_axil_awready_o || dut.s_axil_wready_o || dut.s_axil_arready_o || dut.rpt_tready_o ||
      dut.hint_tready_o || dut.wake_tready_o || dut.gnt_tvalid_o || dut.irq_o) {
    init_error_ = true;
    rep().error("ready, gnt_tvalid or irq high %llu cycles after reset release, inside the "
                "initialization sweep (aw %d w %d ar %d rpt 0x%x hint %d wake %d gnt 0x%x irq %d)",
                static_cast<unsigned long long>(cycle_ - release_cycle_), dut.s_axil_awready_o,
                dut.s_axil_wready_o, dut.s_axil_arready_o, dut.rpt_tready_o, dut.hint_tready_o,
                dut.wake_tready_o, dut.gnt_tvalid_o, dut.irq_o);
  }
}

void Env::assert_reset() {
  in_reset_ = true;
  reset_cycles_ = 0;
  axil_->abort_all();
  hint_->clear();
  wake_->clear();
  for (int p = 0; p < kPorts; ++p) {
    rpt_[p]->clear();
    gnt_[p]->reset_state();
    sync_[p]->stop();
    sync_[p]->reset_level();
    timer_[p]->reset();
    onus_[p]->clear();
    framer_[p]->clear();
  }
  model_->reset();
  versions_.reset();
  hint_closed_cycle_ = ~0ULL;
  init_error_ = false;
  tbl_cached_.fill(false);
}

void Env::release_reset() {
  in_reset_ = false;
  release_cycle_ = cycle_;
}

void Env::reset(uint64_t low_cycles) {
  assert_reset();
  run(low_cycles);
  release_reset();
  wait_init();
}

void Env::wait_init() {
  const uint32_t status = read(kRegStatus);
  if ((status & 1) == 0) {
    rep().error("first STATUS read after reset returned 0x%x: a register access was accepted "
                "before the initialization sweep ended", status);
    wait_until([&] { return (read(kRegStatus) & 1) != 0; }, 20000, "STATUS[0]");
  }
}

uint8_t Env::write(uint16_t addr, uint32_t data, uint8_t strb) {
  AxilOpPtr op = axil_->post_write(addr, data, strb);
  wait_until([&] { return op->done || op->aborted; }, kAccessLimit, "a register write response");
  return op->resp;
}

uint32_t Env::read(uint16_t addr, uint8_t* resp) {
  AxilOpPtr op = axil_->post_read(addr);
  wait_until([&] { return op->done || op->aborted; }, kAccessLimit, "a register read response");
  if (resp) *resp = op->resp;
  uint32_t data = 0;
  int model_resp = 0;
  if (model_loopback() && loopback_register(addr) && model_->reg_read(addr, op->addr_cycle, data, model_resp)) {
    if (resp) *resp = static_cast<uint8_t>(model_resp);
    return data;
  }
  return op->rdata;
}

uint32_t Env::read_checked(uint16_t addr, uint8_t* resp_seen) {
  AxilOpPtr op = axil_->post_read(addr);
  wait_until([&] { return op->done || op->aborted; }, kAccessLimit, "a register read response");
  if (resp_seen) *resp_seen = op->resp;
  uint32_t data = 0;
  int resp = 0;
  if (model_->reg_read(addr, op->addr_cycle, data, resp)) {
    if (model_loopback() && loopback_register(addr)) return data;
    if (data != op->rdata || resp != op->resp) {
      rep().error("read 0x%04x: seen 0x%08x resp %u, model 0x%08x resp %d", addr, op->rdata,
                  op->resp, data, resp);
    }
  }
  return op->rdata;
}

void Env::on_write_response(const AxilOp& op) {
  const int expected = model_->reg_write(op.addr, op.data, op.resp_cycle, op.strb);
  versions_.write(op.addr, op.data, op.strb, op.resp, op.resp_cycle);
  if (expected != op.resp && !(model_loopback() && loopback_register(op.addr))) {
    ++response_mismatches_;
    if (check_responses_) {
      rep().error("write 0x%04x data 0x%08x strb 0x%x: bresp %u, model expects %d", op.addr,
                  op.data, op.strb, op.resp, expected);
    }
  }
  if (op.resp != kRespOkay || op.strb != 0xF) return;

  // Track the table window so unchanged words need no rewrite
  if (op.addr >= kRegTblData0 && op.addr < kRegTblData0 + 16) {
    const size_t i = (op.addr - kRegTblData0) >> 2;
    tbl_cached_[i] = true;
    tbl_cache_[i] = op.data;
  } else if (op.addr == kRegTblSel) {
    tbl_cached_[4] = true;
    tbl_cache_[4] = op.data;
  } else if (op.addr == kRegTblCmd) {
    for (size_t i = 0; i < 4; ++i) tbl_cached_[i] = false;
  }
  if (op.addr < 0x100 || op.addr >= 0x500) return;

  // Keep the live frame timing registers in the reference timer
  const int port = (op.addr - 0x100) >> 8;
  const uint16_t offset = op.addr & 0xFF;
  if (offset == kPortSync) {
    timer_[port]->set_sync(op.data & 0x1FFFF, (op.data >> 24) & 0xF);
  } else if (offset == kPortFrameNum) {
    // Load at once while unlocked. A write to a locked port waits in the model for a boundary,
    // and one answered before a boundary that the harness has already passed cannot be followed.
    FrameTimer& timer = *timer_[port];
    if (!timer.locked_by(op.resp_cycle)) {
      if (timer.locked()) {
        rep().error("port %d: FRAME_NUM write answered in cycle %llu before the lock in cycle %llu but seen after it",
                    port, static_cast<unsigned long long>(op.resp_cycle),
                    static_cast<unsigned long long>(timer.lock_cycle()));
      }
      timer.load_frame(static_cast<uint16_t>(op.data));
    } else if (timer.last_boundary() > op.resp_cycle) {
      rep().error("port %d: FRAME_NUM write answered in cycle %llu before the boundary in cycle %llu but seen after it",
                  port, static_cast<unsigned long long>(op.resp_cycle),
                  static_cast<unsigned long long>(timer.last_boundary()));
    }
  } else if (offset == kPortMinMargin) {
    framer_[port]->reset_slack_window();
  }
}

void Env::on_record(int port, uint64_t beat, uint64_t cycle) {
  model_->rpt_accepted(port, beat, cycle);
  if ((beat >> 60) == kDescRanging) last_ranging_[port] = cycle;
  if (record_hook_) record_hook_(port, beat, cycle);
}

void Env::on_frame_event(const FrameEvent& event) {
  const int p = event.port;

  // Measure the release margins to the frame start, or to the edge that realigns an own-timed start.
  // A map done before a re-lock edge belongs to the frame that the edge starts, which has no margin.
  if (event.frame_start || event.restart || event.relock) framer_[p]->real_edge(event.cycle, !event.relock);
  if (event.frame_start) {
    const gd::PortCfg& cfg = model_->active_cfg(p);
    const uint32_t words = cfg.frame_words() ? cfg.frame_words() : kFrameWords10G;
    onus_[p]->frame_start(event.cycle, event.period, words);
  }
  if (event.snapshot) {
    snapshots_[p].push_back(event.cycle);
    if (snapshots_[p].size() > 4096) snapshots_[p].erase(snapshots_[p].begin(), snapshots_[p].begin() + 2048);
    const gd::SnapInfo info = model_->snapshot(p, event.cycle, event.map_frame);
    const VersionPtr version = versions_.snapshot(p, event.cycle, event.map_frame, event.boundary,
                                                  info.commit_applied, info.commit_refused, info.commit_held);
    if (info.boundary != event.boundary) {
      rep().error("port %d: snapshot of frame %u is %sa boundary in the model but %sin the timer",
                  p, event.map_frame, info.boundary ? "" : "not ", event.boundary ? "" : "not ");
    }
    const gd::PortCfg& cfg = model_->active_cfg(p);
    if (info.commit_applied) hint_closed_cycle_ = event.cycle + 1;
    held_commits_[p] += info.commit_held;
    if (snap_hook_) snap_hook_(p, event, info);
    if (info.boundary) {
      ++cycle_ids_[p];
      if (info.job) {
        const gd::JobTrace& trace = model_->last_job(p);
        CycleCheck check;
        check.cycle_id = cycle_ids_[p];
        check.frames = cfg.frames();
        check.overcommit = trace.alloc.summary.overcommit;
        check.shortened = !trace.pack.shortened.empty();
        check.poll_size = cfg.poll_size;
        check.first_frame = event.map_frame;
        check.cfg = cfg;
        check.items = trace.lane0;
        check.items.insert(check.items.end(), trace.lane1.begin(), trace.lane1.end());

        // Recompute the job from the document and hold the model to it
        int64_t calendar_words = 0;
        for (int k = 0; k < cfg.frames(); ++k) calendar_words += trace.dyn_start[k];
        const SpecJob spec = spec_job(trace.lane0, trace.lane1, cfg, cfg.poll_size, calendar_words);
        check.spec_payload = spec.payload;
        check_model_job(p, event.map_frame, trace, spec);
        if (!model_loopback()) framer_[p]->start_cycle(check);
      }
    }
    if (info.map) {
      ExpectedMap map;
      map.frame = event.map_frame;
      map.snapshot_cycle = event.cycle;
      map.cycle_id = cycle_ids_[p];
      map.frame_index = info.frame_index;
      map.cycle_frames = cfg.frames();
      map.beats = model_->expected_map(p, event.map_frame);
      map.info = model_->map_info(p, event.map_frame);
      map.calendar = model_->calendar(p);
      map.cfg = cfg;
      map.version = version;
      if (map.beats.empty()) {
        rep().error("port %d: model has no map for frame %u after its snapshot", p,
                    event.map_frame);
      }
      framer_[p]->expect(map);
      if (model_loopback()) {
        framer_[p]->check_layout(map.beats, map);
        if (map_hook_) map_hook_(p, map.beats);
      }
    }
  }
  if (event.deadline) framer_[p]->deadline(event.deadline_frame, event.cycle);
  if (frame_hook_) frame_hook_(event);
}

// Follow a job that the ports show skipped, before the model runs the next job of the port
void Env::on_skip(int port, uint64_t cycle_id) {
  if (cycle_id != cycle_ids_[port]) {
    rep().error("port %d: the skip of DBA cycle %llu was seen after the boundary of cycle %llu, so the model "
                "cannot follow it", port, static_cast<unsigned long long>(cycle_id),
                static_cast<unsigned long long>(cycle_ids_[port]));
    return;
  }
  if (!model_->skip_job(port)) {
    rep().error("port %d: DBA cycle %llu shows a skipped job, but the model has no job of it to undo", port,
                static_cast<unsigned long long>(cycle_id));
    return;
  }
  rep().info("port %d: DBA cycle %llu skipped, the model keeps its demand", port,
             static_cast<unsigned long long>(cycle_id));
}

void Env::check_model_job(int port, uint16_t frame, const gd::JobTrace& trace, const SpecJob& spec) {
  if (static_cast<int64_t>(trace.alloc.capacity) != spec.capacity ||
      trace.alloc.summary.overcommit != spec.overcommit) {
    rep().error("port %d job of frame %u: model capacity %llu overcommit %d, the allocation document "
                "gives %lld and %d", port, frame, static_cast<unsigned long long>(trace.alloc.capacity),
                trace.alloc.summary.overcommit, static_cast<long long>(spec.capacity), spec.overcommit);
  }
  size_t records = 0;
  for (const gd::GrantRec& rec : trace.alloc.records) {
    const uint32_t tag = (static_cast<uint32_t>(rec.gen) << 10) | rec.index;
    const auto it = spec.payload.find(tag);
    const uint64_t expected = it == spec.payload.end() ? 0 : it->second;
    if (rec.payload != expected) {
      rep().error("port %d job of frame %u: model grants alloc %u %u words, the allocation document "
                  "gives %llu", port, frame, rec.index, rec.payload,
                  static_cast<unsigned long long>(expected));
    }
    const auto credit = spec.credit.find(tag);
    if (rec.credit_write != (credit != spec.credit.end()) ||
        (rec.credit_write && rec.credit != credit->second)) {
      rep().error("port %d job of frame %u: model gives alloc %u the credit %u (write %d), the allocation "
                  "document %d", port, frame, rec.index, rec.credit, rec.credit_write,
                  credit == spec.credit.end() ? -1 : static_cast<int>(credit->second));
    }
    ++records;
  }
  if (records != spec.payload.size()) {
    rep().error("port %d job of frame %u: model has %zu grant records, the allocation document %zu",
                port, frame, records, spec.payload.size());
  }
}

uint8_t Env::table_write(int table, int port, int index, const uint32_t words[4]) {
  for (size_t i = 0; i < 4; ++i) {
    if (tbl_cached_[i] && tbl_cache_[i] == words[i]) continue;
    write(static_cast<uint16_t>(kRegTblData0 + 4 * i), words[i]);
  }
  const uint32_t select = static_cast<uint32_t>(table) | (static_cast<uint32_t>(port) << 8) |
                          (static_cast<uint32_t>(index) << 16);
  if (!tbl_cached_[4] || tbl_cache_[4] != select) write(kRegTblSel, select);
  const uint8_t resp = write(kRegTblCmd, 2);
  for (size_t i = 0; i < 4; ++i) {
    tbl_cached_[i] = true;
    tbl_cache_[i] = words[i];
  }
  return resp;
}

uint8_t Env::table_read(int table, int port, int index, uint32_t words[4]) {
  write(kRegTblSel, static_cast<uint32_t>(table) | (static_cast<uint32_t>(port) << 8) |
                        (static_cast<uint32_t>(index) << 16));
  const uint8_t resp = write(kRegTblCmd, 1);
  for (int i = 0; i < 4; ++i) words[i] = read_checked(static_cast<uint16_t>(kRegTblData0 + 4 * i));
  return resp;
}

void Env::wait_commit(int port, uint64_t limit) {
  const uint64_t end = cycle_ + limit;
  while (read(port_reg(port, kPortCommit)) & 1) {
    if (cycle_ >= end) rep().fatal("commit of port %d still pending after %llu cycles", port,
                                   static_cast<unsigned long long>(limit));
    run(500);
  }
}

void Env::setup_port(int port, const PortSetup& setup) {
  write(port_reg(port, kPortCtrl), setup.rate | (static_cast<uint32_t>(setup.cycle_code) << 4));
  write(port_reg(port, kPortSnapshot), setup.snapshot_offset);
  for (int i = 0; i < 3; ++i) {
    const gd::Profile& prof = setup.profile[i];
    write(port_reg(port, static_cast<uint16_t>(kPortProfile0 + 4 * i)),
          prof.guard | (static_cast<uint32_t>(prof.preamble) << 8) |
              (static_cast<uint32_t>(prof.fec) << 16));
  }
  write(port_reg(port, kPortPoll), setup.poll_log2 | (static_cast<uint32_t>(setup.poll_words) << 8));
  write(port_reg(port, kPortStale), setup.stale);
}

void Env::provision_onu(int port, const OnuSpec& spec) {
  const uint32_t words[4] = {1u | (static_cast<uint32_t>(spec.profile) << 1) |
                                 (static_cast<uint32_t>(spec.calendar) << 3) |
                                 (static_cast<uint32_t>(spec.report_alloc) << 8),
                             spec.doze_frames | (static_cast<uint32_t>(spec.sleep_frames) << 16),
                             spec.aware_frames, 0};
  const uint8_t resp = table_write(1, port, spec.onu, words);
  if (resp != kRespOkay) rep().error("ONU %d of port %d refused with %u", spec.onu, port, resp);
  onus_[in_build(port)]->set_eqd(spec.onu, spec.eqd);
}

void Env::provision_alloc(int port, const AllocSpec& spec) {
  const uint32_t words[4] = {
      static_cast<uint32_t>(spec.alloc_id & 0x3FFF) | (static_cast<uint32_t>(spec.onu) << 16) |
          (1u << 24) | (static_cast<uint32_t>(spec.elig) << 25) |
          (static_cast<uint32_t>(spec.est_mode) << 27) | (static_cast<uint32_t>(spec.timing) << 28),
      (spec.fixed & 0x3FFFF) | (static_cast<uint32_t>(spec.weight) << 24),
      spec.assured & 0x3FFFF,
      spec.maximum & 0x3FFFF,
  };
  const uint8_t resp = table_write(0, port, spec.index, words);
  if (resp != kRespOkay) rep().error("alloc %d of port %d refused with %u", spec.index, port, resp);
  onus_[in_build(port)]->source(spec.index).rate = spec.rate;
}

void Env::delete_alloc(int port, int index) {
  const uint32_t words[4] = {0, 0, 0, 0};
  table_write(0, port, index, words);
  onus_[in_build(port)]->source(index).rate = 0;
}

uint8_t Env::calendar_write(int port, int entry, const gd::CalEntry& cal) {
  uint32_t words[4];
  cal.encode(words);
  const uint8_t resp = table_write(2, port, entry, words);
  if (resp != kRespOkay) rep().error("calendar entry %d of port %d refused with %u", entry, port, resp);
  return resp;
}

void Env::start_sync(int port, uint64_t delay, double period) {
  sync_[in_build(port)]->start(cycle_ + delay, period);
}

void Env::wait_frames(int port, uint64_t frames) {
  const uint64_t target = timer_[in_build(port)]->frames() + frames;
  const uint64_t limit = (frames + 2) * 2 * kNominalPeriod;
  wait_until([&] { return timer_[port]->frames() >= target; }, limit, "frames");
}

void Env::wait_maps(int port, uint64_t maps) {
  const uint64_t target = framer_[in_build(port)]->stats().maps + maps;
  const uint64_t limit = (maps + 2) * 2 * kNominalPeriod;
  wait_until([&] { return framer_[port]->stats().maps >= target; }, limit, "maps");
}

void Env::check_counters(int port) {
  in_build(port);
  static const uint16_t kModelCounters[] = {kPortCntBadTag, kPortCntBadType, kPortCntRanging,
                                            kPortCntOvercommit, kPortCntShortened, kPortCntRefused,
                                            kPortCntWinOpen, kPortCntWinMoved, kPortCntWinSkip,
                                            kPortCntEqdLost, kPortCntRangeRefused, kPortCommit};
  for (uint16_t offset : kModelCounters) read_checked(port_reg(port, offset));
  const uint32_t missing = read(port_reg(port, kPortCntSyncMiss));
  const uint32_t relocks = read(port_reg(port, kPortCntRelock));
  if (missing != timer_[port]->missing() || relocks != timer_[port]->relocks()) {
    rep().error("port %d: CNT_SYNC_MISS %u CNT_RELOCK %u, reference %llu and %llu", port, missing,
                relocks, static_cast<unsigned long long>(timer_[port]->missing()),
                static_cast<unsigned long long>(timer_[port]->relocks()));
  }
  const uint32_t period = read(port_reg(port, kPortPeriod)) & 0x1FFFF;
  if (period != timer_[port]->period()) {
    rep().error("port %d: PERIOD %u, reference %u", port, period, timer_[port]->period());
  }
}

uint32_t Env::expected_status(int port) const {
  in_build(port);
  uint32_t status = model_->counters(port).status & 0xFFF;
  if (timer_[port]->missing()) status |= 1u << kStSyncMissing;
  if (timer_[port]->relocks()) status |= 1u << kStSyncRelock;
  if (framer_[port]->stats().truncated_maps) status |= 1u << kStDeadlineMiss;
  if (timer_[port]->locked()) status |= 1u << kStLocked;
  return status;
}

uint32_t Env::expected_irq() const {
  uint32_t irq = 0;
  for (int p = 0; p < kPorts; ++p) {
    const uint32_t status = expected_status(p);
    uint32_t events = 0;
    if (status & (1u << kStDeadlineMiss)) events |= 1u << 0;
    if (status & ((1u << kStSyncMissing) | (1u << kStSyncRelock))) events |= 1u << 1;
    if (status & (1u << kStOvercommit)) events |= 1u << 2;
    if (status & (1u << kStShortened)) events |= 1u << 3;
    if (model_->counters(p).commits) events |= 1u << 4;
    if (status & (1u << kStRefused)) events |= 1u << 5;
    if (status & ((1u << kStBadTag) | (1u << kStBadType) | (1u << kStRangingDrop))) events |= 1u << 6;
    if ((status & ((1u << kStWindowSkip) | (1u << kStRangeRefused))) || model_->counters(p).eqd_posted ||
        model_->counters(p).range_refusals) {
      events |= 1u << 7;
    }
    irq |= events << (8 * p);
  }
  return irq;
}

// STATUS [17] in the read cycle of a read whose address was accepted in addr_cycle
bool Env::frame_pending(int port, uint64_t addr_cycle) {
  const FrameTimer& timer = *timer_[in_build(port)];
  const uint64_t read_cycle = addr_cycle + 1;
  if (!timer.locked_by(read_cycle)) return false;
  return model_->frame_pending_at(port, read_cycle, timer.lock_cycle());
}

void Env::check_status(int port) {
  AxilOpPtr op = axil_->post_read(port_reg(port, kPortStatus));
  wait_until([&] { return op->done || op->aborted; }, kAccessLimit, "a STATUS read");
  const uint32_t seen = op->rdata & 0x30FFF;
  model_->advance(cycle_);
  uint32_t expected = expected_status(port);
  if (frame_pending(port, op->addr_cycle)) expected |= 1u << kStFramePending;
  if (seen != expected) {
    rep().error("port %d: STATUS 0x%05x, expected 0x%05x", port, seen, expected);
  }
}

void Env::check_irq() {
  const uint32_t seen = read(kRegIrqStatus);
  model_->advance(cycle_);
  const uint32_t expected = expected_irq();
  if (seen != expected) rep().error("IRQ_STATUS 0x%08x, expected 0x%08x", seen, expected);
  const uint32_t enable = read(kRegIrqEnable);
  const uint32_t global = read(kRegIrqGlb) & read(kRegIrqGlbEn);
  run(2);
  if (irq_level() != ((seen & enable) != 0 || global != 0)) {
    rep().error("irq_o %d with IRQ_STATUS 0x%08x, IRQ_ENABLE 0x%08x and enabled IRQ_GLB bits 0x%02x",
                irq_level(), seen, enable, global);
  }
}

void Env::check_hint_registers() {
  for (uint16_t addr = kRegHintLate; addr <= kRegHintType; addr += 4) read_checked(addr);
  read_checked(kRegIrqGlb);
  const uint32_t status = read(kRegIrqStatus) & read(kRegIrqEnable);
  const uint32_t global = read(kRegIrqGlb) & read(kRegIrqGlbEn);
  run(2);
  if (!model_loopback() && irq_level() != (status != 0 || global != 0)) {
    rep().error("irq_o %d with enabled IRQ_STATUS bits 0x%08x and IRQ_GLB bits 0x%02x", irq_level(),
                status, global);
  }
}

// Read EQD_FIFO until it is empty, once no ranging result is on its way, each read checked against
// the model, and return the entries read
uint32_t Env::drain_eqd(int port) {
  in_build(port);
  wait_until(
      [&] {
        const uint64_t next = onus_[port]->next_ranging();
        return !rpt_[port]->carries(kDescRanging) && cycle_ > last_ranging_[port] + kRangingSettle &&
               (next == ~0ULL || next > cycle_ + kRangingSettle);
      },
      8 * kNominalPeriod, "a pause in the ranging results");
  uint32_t entries = 0;
  for (size_t i = 0; i <= gd::kEqdFifoDepth; ++i) {
    const uint32_t data = check_eqd_read(port, axil_->post_read(port_reg(port, kPortEqdFifo)));
    if ((data >> 31) == 0) break;
    ++entries;
  }
  return entries;
}

// Compare every bit of an EQD_FIFO read with the model. A read that finds the FIFO empty must also
// read 0 in every bit below 31, whatever the model gives.
uint32_t Env::check_eqd_read(int port, const AxilOpPtr& op) {
  wait_until([&] { return op->done || op->aborted; }, kAccessLimit, "an EQD_FIFO read");
  if (op->aborted) {
    rep().error("port %d: an EQD_FIFO read was aborted", port);
    return 0;
  }
  uint32_t expected = 0;
  int resp = 0;
  model_->reg_read(op->addr, op->addr_cycle, expected, resp);
  if (op->resp != resp || op->rdata != expected) {
    rep().error("port %d: EQD_FIFO read 0x%08x resp %u, model 0x%08x resp %d", port, op->rdata, op->resp,
                expected, resp);
  }
  if ((op->rdata >> 31) == 0 && op->rdata != 0) {
    rep().error("port %d: EQD_FIFO read empty with bits 0x%08x set below bit 31, which must read 0", port,
                op->rdata);
  }
  return op->rdata;
}

uint64_t Env::min_margin() const {
  uint64_t margin = ~0ULL;
  for (int p = 0; p < kPorts; ++p) margin = std::min(margin, framer_[p]->stats().min_margin);
  return margin;
}

void Env::summary() {
  // Report the register addresses taken that are not word aligned
  rep().info("axil: %llu unaligned of %llu write addresses, %llu unaligned of %llu read addresses",
             static_cast<unsigned long long>(axil_->unaligned_writes()),
             static_cast<unsigned long long>(axil_->writes_taken()),
             static_cast<unsigned long long>(axil_->unaligned_reads()),
             static_cast<unsigned long long>(axil_->reads_taken()));
  for (int p = 0; p < kPorts; ++p) {
    const FramerStats& s = framer_[p]->stats();
    if (s.maps == 0) continue;
    rep().info("port %d: %llu maps, %llu grants, %llu mismatched, %llu truncated, %llu late, "
               "%llu cycles checked, %llu held to their version, min margin %lld, min slack %lld, "
               "max map end %llu, %llu records sent", p,
               static_cast<unsigned long long>(s.maps), static_cast<unsigned long long>(s.grants),
               static_cast<unsigned long long>(s.mismatched_maps),
               static_cast<unsigned long long>(s.truncated_maps),
               static_cast<unsigned long long>(s.late_maps),
               static_cast<unsigned long long>(s.checked_cycles),
               static_cast<unsigned long long>(s.version_maps),
               s.min_margin == ~0ULL ? -1LL : static_cast<long long>(s.min_margin),
               s.min_slack == ~0ULL ? -1LL : static_cast<long long>(s.min_slack),
               static_cast<unsigned long long>(s.max_map_end),
               static_cast<unsigned long long>(onus_[p]->records_sent()));
  }
}

}  // namespace tb
