// Registers and commit of one port

`include "gd_assert.svh"

module gd_cfg_port
  import gd_pkg::*;
  import gd_reg_pkg::*;
  import gd_cfg_pkg::*;
#(
  parameter int unsigned NUM_ONUS = 256
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic        wr_en_i,
  input  logic        wr_full_i,
  input  logic  [7:0] wr_offset_i,
  input  data_t       wr_data_i,
  output logic        wr_error_o,
  output logic        check_dirty_o,
  input  logic        rd_en_i,
  input  logic  [7:0] rd_offset_i,
  output data_t       rd_data_o,
  output logic        rd_error_o,

  input  logic                      boundary_i,
  output port_cfg_t                 port_cfg_o,
  output logic                      frame_load_o,
  input  frame_t                    frame_num_i,
  input  logic                      frame_pending_i,
  input  port_evt_t                 port_evt_i,
  input  logic                      sync_locked_i,
  input  period_t                   sync_period_i,
  input  period_t                   map_end_i,
  input  period_t                   min_margin_i,
  output logic                      min_margin_clear_o,
  output logic      [IrqEvents-1:0] irq_event_o,

  output pwr_cmd_t    pwr_cmd_o,
  output logic        pwr_cmd_valid_o,
  output onu_t        pwr_sel_o,
  input  pwr_status_t pwr_status_i,

  output onu_t      range_cmd_o,
  output logic      range_cmd_valid_o,
  input  logic      range_full_i,
  input  eqd_post_t eqd_head_i,
  input  logic      eqd_valid_i,
  output logic      eqd_pop_o,
  input  logic      win_spill_i,
  output logic      commit_pending_o,

  output profile_t [NumProfiles-1:0] shadow_profile_o,
  input  logic                       cal_any_valid_i,
  input  logic     [   NUM_ONUS-1:0] cal_onus_i,
  input  logic                       check_stale_i,
  input  region_t                    region_words_i,
  input  logic                       jitter_ok_i,
  input  logic                       copy_busy_i,
  output logic                       copy_start_o,
  output logic                       copy_apply_o
);

  localparam int unsigned Counters = 14;
  localparam int unsigned StickyBits = 12;
  localparam int unsigned OnuAddrW = $clog2(NUM_ONUS);
  localparam int unsigned PollMin = 3;
  localparam int unsigned PollMax = 7;
  localparam int unsigned StaleMin = 1;
  localparam int unsigned StaleMax = 8;
  localparam int unsigned FirstCounter = 32'(OffCntBadTag) / 4;

  // Decode the offset
  logic mapped;
  logic rule_error;
  logic do_write;
  logic counter_offset;
  logic [3:0] counter_index;

  assign counter_offset = (wr_offset_i >= OffCntBadTag) && (wr_offset_i <= OffCntRangeRefused);
  assign counter_index  = 4'((32'(wr_offset_i) >> 2) - FirstCounter);

  function automatic logic offset_mapped(logic [7:0] offset);
    logic hit;
    hit = 1'b0;
    if (offset[1:0] == 2'b00) begin
      if (offset <= OffCntRangeRefused) begin
        hit = 1'b1;
      end
      if (offset >= OffPwrCmd && offset <= OffEqdFifo) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  assign mapped = offset_mapped(wr_offset_i);

  // Refuse reserved codes and out-of-range limits
  logic [    PortCtrlRateW-1:0] ctrl_rate;
  logic [PortCtrlCycleLenW-1:0] ctrl_cycle;
  logic [    PollIntervalW-1:0] poll_interval;
  logic [      StaleLimitW-1:0] stale_limit;
  logic [    ReportWindowW-1:0] window_words;

  assign ctrl_rate     = PortCtrlRateW'(wr_data_i >> PortCtrlRateLsb);
  assign ctrl_cycle    = PortCtrlCycleLenW'(wr_data_i >> PortCtrlCycleLenLsb);
  assign poll_interval = PollIntervalW'(wr_data_i >> PollIntervalLsb);
  assign stale_limit   = StaleLimitW'(wr_data_i >> StaleLimitLsb);
  assign window_words  = ReportWindowW'(wr_data_i >> ReportWindowLsb);

  logic [  PwrCmdOnuW-1:0] cmd_onu;
  logic [RangeCmdOnuW-1:0] range_onu;

  assign cmd_onu   = PwrCmdOnuW'(wr_data_i >> PwrCmdOnuLsb);
  assign range_onu = RangeCmdOnuW'(wr_data_i >> RangeCmdOnuLsb);

  // Refuse a ranging request for an ONU of the calendar ahead of the queue check
  logic range_onu_valid;
  logic range_calendar;

  assign range_onu_valid = (32'(range_onu) < NUM_ONUS);
  assign range_calendar  = range_onu_valid & cal_onus_i[OnuAddrW'(range_onu)];

  always_comb begin
    rule_error = 1'b0;
    unique case (wr_offset_i)
      OffPwrCmd:   rule_error = (32'(cmd_onu) >= NUM_ONUS);
      OffRangeCmd: rule_error = !range_onu_valid || range_calendar || range_full_i;
      OffPortCtrl: rule_error = (ctrl_rate == 2'd3) || (ctrl_cycle == 2'd3);
      OffPoll:     rule_error = (32'(poll_interval) < PollMin) || (32'(poll_interval) > PollMax);
      OffStale:    rule_error = (32'(stale_limit) < StaleMin) || (32'(stale_limit) > StaleMax);
      OffReport:   rule_error = (window_words == '0);
      default:     rule_error = 1'b0;
    endcase
  end

  assign wr_error_o = ~mapped | (wr_full_i & rule_error);
  assign do_write   = wr_en_i & wr_full_i & ~wr_error_o;

  logic write_shadow;
  logic write_commit;
  logic write_frame;
  logic write_sync;
  logic write_status;
  logic write_margin;
  logic write_pwr_state;
  logic write_pwr_cmd;
  logic write_range_cmd;
  logic [NumProfiles-1:0] write_profile;

  assign write_commit = do_write & (wr_offset_i == OffCommit);
  assign write_frame = do_write & (wr_offset_i == OffFrameNum);
  assign write_sync = do_write & (wr_offset_i == OffSync);
  assign write_status = do_write & (wr_offset_i == OffPortStatus);
  assign write_margin = do_write & (wr_offset_i == OffMinMargin);
  assign write_pwr_state = do_write & (wr_offset_i == OffPwrState);
  assign write_pwr_cmd = do_write & (wr_offset_i == OffPwrCmd);
  assign write_range_cmd = do_write & (wr_offset_i == OffRangeCmd);

  // Count a ranging request refused at the write, in the cycle before its response
  logic range_refused;

  assign range_refused = wr_en_i & wr_full_i & (wr_offset_i == OffRangeCmd) & range_calendar;

  assign write_shadow = do_write & ((wr_offset_i == OffPortCtrl) ||
                                    (wr_offset_i >= OffSnapshot && wr_offset_i <= OffReport &&
                                     wr_offset_i != OffSync));

  for (genvar k = 0; k < NumProfiles; k++) begin : g_profile_write
    assign write_profile[k] = do_write & (wr_offset_i == OffProfile0 + 8'(4 * k));
  end

  // Wait for the region check when a profile of a port with a calendar changes
  assign check_dirty_o = (write_profile != '0) & cal_any_valid_i;

  // Shadow and active registers
  localparam port_cfg_t CfgReset = '{
    window_words: 8'(ResetReport >> ReportWindowLsb),
    rate: RateOff,
    cycle_len: Cycle1,
    profile: '0,
    snapshot_offset: '0,
    poll_interval_log2: 4'(ResetPoll >> PollIntervalLsb),
    poll_size: 8'(ResetPoll >> PollSizeLsb),
    stale_limit: 4'(ResetStale >> StaleLimitLsb),
    report_words: 8'(ResetReport >> ReportWordsLsb),
    discovery_period: '0,
    window_len: '0,
    sync_tolerance: 4'(ResetSync >> SyncToleranceLsb),
    nominal_period: period_t'(ResetSync >> SyncPeriodLsb)
  };

  port_cfg_t       shadow_q;
  port_cfg_t       active_q;
  port_cfg_t       shadow_written;
  onu_t            pwr_select_q;

  // Pending shadow write
  logic            pend_q;
  logic            pend_wait_q;
  logic      [7:0] pend_offset_q;
  data_t           pend_data_q;
  logic            store;

  // Commit state
  logic            request_q;
  logic            pending_q;
  logic            refused_q;
  reason_t         reason_q;
  count_t          applied_q;
  logic            done_evt_q;
  logic            refused_evt_q;
  logic            copy_start_q;
  logic            copy_apply_q;

  logic            take;
  logic            spill;
  logic            hold;
  logic            fit_fail;
  logic            jitter_fail;
  logic            apply;
  logic            refuse;
  region_t         frame_region;
  region_t         judged_region_q;
  logic            judged_jitter_ok_q;
  region_t         judged_region;
  logic            judged_jitter_ok;
  logic            judge_kept;

  // Keep the check result of the shadow state that answered writes have made. While a table
  // command or a shadow register write waits for its check or its store, the check's
  // outputs are not that state's, and the commit is judged by the kept result.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      judged_region_q    <= '0;
      judged_jitter_ok_q <= 1'b1;
    end else if (!judge_kept) begin
      judged_region_q    <= region_words_i;
      judged_jitter_ok_q <= jitter_ok_i;
    end
  end

  assign judge_kept       = check_stale_i | pend_q;
  assign judged_region    = judge_kept ? judged_region_q : region_words_i;
  assign judged_jitter_ok = judge_kept ? judged_jitter_ok_q : jitter_ok_i;

  // Decide the commit at the boundary. A commit stays pending under a window that runs into
  // the new cycle, and while the previous copy still runs.
  assign frame_region     = region_t'(frame_words(shadow_q.rate));
  assign take             = boundary_i & pending_q;
  assign spill            = take & win_spill_i;
  assign hold             = win_spill_i | copy_busy_i | copy_start_q;
  assign fit_fail         = (shadow_q.rate != RateOff) && (judged_region > frame_region);
  assign jitter_fail      = ~judged_jitter_ok;
  assign refuse           = take & ~hold & (fit_fail | jitter_fail);
  assign apply            = take & ~hold & ~refuse;

  // Store a shadow register write in the cycle in which its response is valid, so that a
  // boundary in that cycle does not copy it. A profile write that waits for the region check
  // is stored after the check, and the check reads it from the pending register meanwhile.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q        <= 1'b0;
      pend_wait_q   <= 1'b0;
      pend_offset_q <= '0;
      pend_data_q   <= '0;
    end else if (write_shadow) begin
      pend_q        <= 1'b1;
      pend_wait_q   <= check_dirty_o;
      pend_offset_q <= wr_offset_i;
      pend_data_q   <= wr_data_i;
    end else if (pend_wait_q) begin
      pend_wait_q <= check_stale_i;
    end else begin
      pend_q <= 1'b0;
    end
  end

  assign store = pend_q & ~pend_wait_q;

  // Apply the pending write to the shadow registers
  always_comb begin
    shadow_written = shadow_q;
    unique case (pend_offset_q)
      OffPortCtrl: begin
        shadow_written.rate = rate_e'(PortCtrlRateW'(pend_data_q >> PortCtrlRateLsb));
        shadow_written.cycle_len =
            cycle_len_e'(PortCtrlCycleLenW'(pend_data_q >> PortCtrlCycleLenLsb));
      end
      OffSnapshot: shadow_written.snapshot_offset = words_t'(pend_data_q >> SnapshotOffsetLsb);
      OffProfile0: shadow_written.profile[0] = profile_t'(pend_data_q);
      OffProfile1: shadow_written.profile[1] = profile_t'(pend_data_q);
      OffProfile2: shadow_written.profile[2] = profile_t'(pend_data_q);
      OffPoll: begin
        shadow_written.poll_interval_log2 = PollIntervalW'(pend_data_q >> PollIntervalLsb);
        shadow_written.poll_size          = 8'(pend_data_q >> PollSizeLsb);
      end
      OffStale:    shadow_written.stale_limit = StaleLimitW'(pend_data_q >> StaleLimitLsb);
      OffDiscovery: begin
        shadow_written.discovery_period = words_t'(pend_data_q >> DiscoveryPeriodLsb);
        shadow_written.window_len       = words_t'(pend_data_q >> DiscoveryWindowLsb);
      end
      OffReport: begin
        shadow_written.report_words = ReportWordsW'(pend_data_q >> ReportWordsLsb);
        shadow_written.window_words = ReportWindowW'(pend_data_q >> ReportWindowLsb);
      end
      default:     ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q     <= CfgReset;
      active_q     <= CfgReset;
      pwr_select_q <= '0;
    end else begin
      if (store) begin
        shadow_q <= shadow_written;
      end
      if (write_pwr_state) begin
        pwr_select_q <= onu_t'(wr_data_i >> PwrStateOnuLsb);
      end

      // Copy the shadow registers into use in the boundary cycle
      if (apply) begin
        active_q <= shadow_q;
      end

      // Let the live registers take effect at once
      if (write_sync) begin
        shadow_q.nominal_period <= period_t'(wr_data_i >> SyncPeriodLsb);
        shadow_q.sync_tolerance <= 4'(wr_data_i >> SyncToleranceLsb);
        active_q.nominal_period <= period_t'(wr_data_i >> SyncPeriodLsb);
        active_q.sync_tolerance <= 4'(wr_data_i >> SyncToleranceLsb);
      end
    end
  end

  assign port_cfg_o        = active_q;
  assign pwr_sel_o         = pwr_select_q;

  // Pass a power command on in the cycle before its write response
  assign pwr_cmd_o.onu     = onu_t'(cmd_onu);
  assign pwr_cmd_o.state   = pwr_state_e'(PwrCmdStateW'(wr_data_i >> PwrCmdStateLsb));
  assign pwr_cmd_valid_o   = write_pwr_cmd;

  // Pass a ranging request on in the cycle before its write response
  assign range_cmd_o       = onu_t'(range_onu);
  assign range_cmd_valid_o = write_range_cmd;

  // Pop the equalization delay head that a read returns
  assign eqd_pop_o         = rd_en_i & (rd_offset_i == OffEqdFifo) & eqd_valid_i;
  assign shadow_profile_o  = pend_q ? shadow_written.profile : shadow_q.profile;

  // Make a request pending from the cycle after its response is first valid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q     <= 1'b0;
      pending_q     <= 1'b0;
      refused_q     <= 1'b0;
      reason_q      <= '0;
      applied_q     <= '0;
      done_evt_q    <= 1'b0;
      refused_evt_q <= 1'b0;
      copy_start_q  <= 1'b0;
      copy_apply_q  <= 1'b0;
    end else begin
      request_q     <= write_commit & wr_data_i[CommitRequestLsb];
      pending_q     <= (pending_q & ~(apply | refuse)) | request_q;
      done_evt_q    <= apply;
      refused_evt_q <= refuse;
      copy_start_q  <= boundary_i;
      copy_apply_q  <= apply;
      if (apply) begin
        refused_q <= 1'b0;
        applied_q <= applied_q + 1'b1;
      end
      if (refuse) begin
        refused_q <= 1'b1;
        reason_q  <= fit_fail ? reason_t'(RefuseRegionFit) : reason_t'(RefuseFixedJitter);
      end

      // Hold the commit under a window that runs into the new cycle, without a refusal
      if (spill) begin
        reason_q <= reason_t'(RefuseWindowOpen);
      end
    end
  end

  assign copy_start_o     = copy_start_q;
  assign commit_pending_o = pending_q;
  assign copy_apply_o     = copy_apply_q;

  // Merge the commit events into the port events
  port_evt_t evt;

  always_comb begin
    evt                = port_evt_i;
    evt.commit_done    = port_evt_i.commit_done | done_evt_q;
    evt.commit_refused = port_evt_i.commit_refused | refused_evt_q;
  end

  // Keep sticky status bits, and let a new event win over a clear
  logic [StickyBits-1:0] status_q;
  logic [StickyBits-1:0] status_set;
  logic [StickyBits-1:0] status_clear;

  always_comb begin
    status_set                              = '0;
    status_set[PortStatusSyncMissingLsb]    = evt.sync_missing;
    status_set[PortStatusSyncRelockLsb]     = evt.sync_relock;
    status_set[PortStatusDeadlineMissLsb]   = evt.deadline_miss;
    status_set[PortStatusOvercommitLsb]     = evt.overcommit;
    status_set[PortStatusBurstShortenedLsb] = evt.burst_shortened;
    status_set[PortStatusCommitRefusedLsb]  = evt.commit_refused;
    status_set[PortStatusBadTagLsb]         = evt.record_bad_tag;
    status_set[PortStatusBadTypeLsb]        = evt.record_bad_type;
    status_set[PortStatusRangingDroppedLsb] = evt.ranging_dropped;
    status_set[PortStatusWindowSkippedLsb]  = evt.window_skip;
    status_set[PortStatusEqdLostLsb]        = evt.eqd_lost;
    status_set[PortStatusRangeRefusedLsb]   = evt.range_refused | range_refused;
  end

  assign status_clear = write_status ? StickyBits'(wr_data_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= (status_q & ~status_clear) | status_set;
    end
  end

  // Count events, saturating, and count an event after a clear in its cycle. A refusal at
  // the write and one at the head of the queue can meet in one cycle, so that counter steps
  // by up to 2.
  data_t [Counters-1:0]      count_q;
  logic  [Counters-1:0]      count_event;
  logic  [Counters-1:0][1:0] count_step;

  assign count_event = {
    evt.range_refused | range_refused,
    evt.eqd_lost,
    evt.window_skip,
    evt.window_moved,
    evt.window_open,
    evt.commit_refused,
    evt.burst_shortened,
    evt.overcommit,
    evt.sync_relock,
    evt.sync_missing,
    evt.deadline_miss,
    evt.ranging_dropped,
    evt.record_bad_type,
    evt.record_bad_tag
  };

  always_comb begin
    for (int i = 0; i < Counters; i++) begin
      count_step[i] = {1'b0, count_event[i]};
    end
    count_step[Counters-1] = 2'(evt.range_refused) + 2'(range_refused);
  end

  for (genvar i = 0; i < Counters; i++) begin : g_counter
    logic                    clear;
    data_t                   base;
    logic  [$bits(data_t):0] sum;

    assign clear = do_write & counter_offset & (32'(counter_index) == i);
    assign base  = clear ? '0 : count_q[i];
    assign sum   = {1'b0, base} + ($bits(data_t) + 1)'(count_step[i]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[i] <= '0;
      end else if (clear || (count_event[i] && count_q[i] != '1)) begin
        count_q[i] <= sum[$bits(data_t)] ? '1 : data_t'(sum);
      end
    end
  end

  // Pulse the frame number load and the margin clear with the write response
  logic frame_load_q;
  logic margin_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_load_q   <= 1'b0;
      margin_clear_q <= 1'b0;
    end else begin
      frame_load_q   <= write_frame;
      margin_clear_q <= write_margin;
    end
  end

  assign frame_load_o       = frame_load_q;
  assign min_margin_clear_o = margin_clear_q;

  // Raise interrupt events
  always_comb begin
    irq_event_o = '0;
    irq_event_o[IrqDeadlineMiss] = evt.deadline_miss;
    irq_event_o[IrqSync] = evt.sync_missing | evt.sync_relock;
    irq_event_o[IrqOvercommit] = evt.overcommit;
    irq_event_o[IrqBurstShortened] = evt.burst_shortened;
    irq_event_o[IrqCommitDone] = evt.commit_done;
    irq_event_o[IrqCommitRefused] = evt.commit_refused;
    irq_event_o[IrqRecordDropped] = evt.record_bad_tag | evt.record_bad_type | evt.ranging_dropped;
    irq_event_o[IrqEqdReady] = evt.eqd_posted | evt.window_skip | evt.range_refused | range_refused;
  end

  // Read a register
  logic [3:0] read_counter;

  assign read_counter = 4'((32'(rd_offset_i) >> 2) - FirstCounter);

  always_comb begin
    rd_data_o = '0;
    unique case (rd_offset_i)
      OffPortCtrl: begin
        rd_data_o[PortCtrlRateLsb+:PortCtrlRateW]         = shadow_q.rate;
        rd_data_o[PortCtrlCycleLenLsb+:PortCtrlCycleLenW] = shadow_q.cycle_len;
      end
      OffCommit: begin
        rd_data_o[CommitPendingLsb] = pending_q | request_q;
        rd_data_o[CommitRefusedLsb] = refused_q;
        rd_data_o[CommitReasonLsb+:CommitReasonW] = reason_q;
        rd_data_o[CommitAppliedLsb+:CommitAppliedW] = applied_q;
      end
      OffFrameNum:  rd_data_o[FrameNumNumberLsb+:FrameNumNumberW] = frame_num_i;
      OffSnapshot:  rd_data_o[SnapshotOffsetLsb+:SnapshotOffsetW] = shadow_q.snapshot_offset;
      OffSync: begin
        rd_data_o[SyncPeriodLsb+:SyncPeriodW]       = shadow_q.nominal_period;
        rd_data_o[SyncToleranceLsb+:SyncToleranceW] = shadow_q.sync_tolerance;
      end
      OffProfile0:  rd_data_o = data_t'(shadow_q.profile[0]);
      OffProfile1:  rd_data_o = data_t'(shadow_q.profile[1]);
      OffProfile2:  rd_data_o = data_t'(shadow_q.profile[2]);
      OffPoll: begin
        rd_data_o[PollIntervalLsb+:PollIntervalW] = shadow_q.poll_interval_log2;
        rd_data_o[PollSizeLsb+:PollSizeW]         = shadow_q.poll_size;
      end
      OffStale:     rd_data_o[StaleLimitLsb+:StaleLimitW] = shadow_q.stale_limit;
      OffDiscovery: begin
        rd_data_o[DiscoveryPeriodLsb+:DiscoveryPeriodW] = shadow_q.discovery_period;
        rd_data_o[DiscoveryWindowLsb+:DiscoveryWindowW] = shadow_q.window_len;
      end
      OffReport: begin
        rd_data_o[ReportWordsLsb+:ReportWordsW]   = shadow_q.report_words;
        rd_data_o[ReportWindowLsb+:ReportWindowW] = shadow_q.window_words;
      end
      OffPortStatus: begin
        rd_data_o[StickyBits-1:0]            = status_q;
        rd_data_o[PortStatusLockedLsb]       = sync_locked_i;
        rd_data_o[PortStatusFramePendingLsb] = frame_pending_i;
      end
      OffPeriod:    rd_data_o[PeriodValueLsb+:PeriodValueW] = sync_period_i;
      OffMapEnd:    rd_data_o[MapEndCyclesLsb+:MapEndCyclesW] = map_end_i;
      OffMinMargin: rd_data_o[MinMarginCyclesLsb+:MinMarginCyclesW] = min_margin_i;
      OffCntBadTag, OffCntBadType, OffCntRanging, OffCntMiss, OffCntSyncMiss, OffCntRelock,
      OffCntOvercommit, OffCntShortened, OffCntRefused, OffCntWinOpen, OffCntWinMoved,
      OffCntWinSkip, OffCntEqdLost, OffCntRangeRefused: begin
        rd_data_o = count_q[read_counter];
      end
      OffPwrState: begin
        rd_data_o[PwrStateOnuLsb+:PwrStateOnuW]     = pwr_select_q;
        rd_data_o[PwrStateStateLsb+:PwrStateStateW] = pwr_status_i.state;
        rd_data_o[PwrStateAwareLsb]                 = pwr_status_i.aware;
        rd_data_o[PwrStateWokenLsb]                 = pwr_status_i.woken;
        rd_data_o[PwrStateCmdPendingLsb]            = pwr_status_i.cmd_pending;
        rd_data_o[PwrStateTimerLsb+:PwrStateTimerW] = pwr_status_i.left;
      end
      OffEqdFifo: begin
        if (eqd_valid_i) begin
          rd_data_o[EqdFifoValidLsb]            = 1'b1;
          rd_data_o[EqdFifoOnuLsb+:EqdFifoOnuW] = eqd_head_i.onu;
          rd_data_o[EqdFifoEqdLsb+:EqdFifoEqdW] = eqd_head_i.eqd;
        end
      end
      default:      rd_data_o = '0;
    endcase
  end

  assign rd_error_o = ~offset_mapped(rd_offset_i);

  // Commit checks
  `GD_ASSERT(a_apply_or_refuse, !(apply && refuse), clk_i, rst_ni)
  `GD_ASSERT(a_decide_when_pending, (apply || refuse) |-> pending_q, clk_i, rst_ni)
  `GD_ASSERT(a_apply_not_in_copy, apply |-> !copy_busy_i, clk_i, rst_ni)
  `GD_ASSERT(a_hold_under_spill, win_spill_i |-> !(apply || refuse), clk_i, rst_ni)
  `GD_ASSERT(a_spill_keeps_pending, spill |=> pending_q, clk_i, rst_ni)
  `GD_ASSERT(a_one_shadow_write, write_shadow |-> !pend_wait_q, clk_i, rst_ni)
  `GD_ASSERT(a_cfg_stable, !$past(apply) && !$past(write_sync) |-> $stable(port_cfg_o), clk_i,
             rst_ni)
  `GD_ASSERT(a_reserved_rate, active_q.rate != rate_e'(2'd3), clk_i, rst_ni)
  `GD_ASSERT(a_reserved_cycle, active_q.cycle_len != cycle_len_e'(2'd3), clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_boundary_known, boundary_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_events_known, port_evt_i, clk_i, rst_ni)

  // Pending frame number checks
`ifndef GD_NO_ASSERT
  // Track a write pending or written in the last cycle, and one held at the last boundary
  logic check_frame_write;
  logic check_frame_before_q;
  logic check_frame_held_q;

  assign check_frame_write = frame_load_q & sync_locked_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_frame_before_q <= 1'b0;
      check_frame_held_q   <= 1'b0;
    end else begin
      check_frame_before_q <= frame_pending_i | check_frame_write;
      if (boundary_i) begin
        check_frame_held_q <= frame_pending_i;
      end
    end
  end
`endif

  `GD_ASSERT(a_frame_pending_locked, frame_pending_i |-> sync_locked_i, clk_i, rst_ni)
  `GD_ASSERT(a_frame_pending_after_write,
             check_frame_write |=> (frame_pending_i || (boundary_i && !win_spill_i)), clk_i, rst_ni)
  `GD_ASSERT(a_frame_pending_set_by_write, frame_pending_i |-> check_frame_before_q, clk_i, rst_ni)
  `GD_ASSERT(a_frame_pending_cleared_at_boundary,
             (check_frame_before_q && !frame_pending_i) |-> (boundary_i && !win_spill_i), clk_i,
             rst_ni)
  `GD_ASSERT(a_frame_pending_taken, (boundary_i && !win_spill_i) |-> !frame_pending_i, clk_i,
             rst_ni)
  `GD_ASSERT(a_frame_pending_held,
             (boundary_i && win_spill_i && check_frame_before_q) |-> frame_pending_i, clk_i, rst_ni)
  `GD_ASSERT(a_frame_held_taken_next, (boundary_i && check_frame_held_q) |-> !frame_pending_i,
             clk_i, rst_ni)

  // Ranging refusal checks
  `GD_ASSERT(a_refused_not_queued, range_refused |-> !range_cmd_valid_o && wr_error_o, clk_i,
             rst_ni)
  `GD_ASSERT(a_queued_not_calendar, range_cmd_valid_o |-> !cal_onus_i[OnuAddrW'(range_cmd_o)],
             clk_i, rst_ni)

endmodule
