// Power states of one port

`include "gd_assert.svh"

module gd_pwr
  import gd_pkg::*;
#(
  parameter int unsigned NUM_ONUS   = 256,
  parameter int unsigned NUM_ALLOCS = 1024
) (
  input logic       clk_i,
  input logic       rst_ni,
  input port_cfg_t  port_cfg_i,
  input frame_evt_t frame_evt_i,

  // Commit copy of the ONU entries, one taken beat per pulse
  input onu_copy_t onu_copy_i,
  input logic      onu_copy_valid_i,
  input logic      copy_done_i,

  // Registers
  input  pwr_cmd_t    pwr_cmd_i,
  input  logic        pwr_cmd_valid_i,
  input  onu_t        pwr_sel_i,
  output pwr_status_t pwr_status_o,
  output logic        pwr_status_valid_o,

  // Wake intake
  input  wake_req_t wake_req_i,
  input  logic      wake_req_valid_i,
  output logic      wake_drop_o,

  // Region starts
  input  dyn_starts_t cal_start_i,
  input  logic        cal_ready_i,
  output dyn_starts_t dyn_start_o,
  output logic        dyn_ready_o,
  input  dyn_starts_t rep_start_i,

  // Settled frame
  output logic       [NUM_ONUS-1:0] onu_awake_o,
  output frame_tag_t                onu_awake_tag_o,
  output logic       [NUM_ONUS-1:0] onu_gather_o,
  output logic                      pwr_frame_ready_o,

  // Report list of each map
  input  logic       [NUM_ONUS-1:0] onu_burst_i,
  input  logic                      onu_burst_valid_i,
  output rep_grant_t                rep_grant_o,
  output logic                      rep_grant_valid_o,
  input  logic                      rep_grant_ready_i,

  // Generation reads of the report allocs
  output alloc_idx_t gen_req_index_o,
  output logic       gen_req_valid_o,
  input  logic       gen_req_ready_i,
  input  gen_t       gen_rsp_gen_i,
  input  logic       gen_rsp_valid_i
);

  localparam int unsigned OnuIdxW = $clog2(NUM_ONUS);
  localparam int unsigned StartDelay = 3;
  localparam int unsigned SpanW = 4;

  typedef logic [OnuIdxW-1:0] onu_idx_t;

  // Timer entry of one ONU
  typedef struct packed {
    pwr_state_e state;
    logic       aware;
    words_t     left;
  } timer_t;

  // Settle sequence
  typedef enum logic [1:0] {
    SettleIdle  = 2'd0,
    SettleWait  = 2'd1,
    SettleWalk  = 2'd2,
    SettleDrain = 2'd3
  } settle_e;

  // Per-ONU bitmaps
  logic        [      NUM_ONUS-1:0]               prov_q;
  logic        [      NUM_ONUS-1:0]               sleeping_q;
  logic        [      NUM_ONUS-1:0]               woken_q;
  logic        [      NUM_ONUS-1:0]               aware_q;
  logic        [      NUM_ONUS-1:0]               gather_q;
  logic        [      NUM_ONUS-1:0]               woken_settled_q;

  // Pending commands and wakes, live and as captured at the snapshot
  logic        [      NUM_ONUS-1:0]               cmd_live_q;
  logic        [      NUM_ONUS-1:0][         1:0] cmd_state_q;
  logic        [      NUM_ONUS-1:0]               cmd_new_q;
  logic        [      NUM_ONUS-1:0]               cmd_cap_q;
  logic        [      NUM_ONUS-1:0][         1:0] cmd_cap_state_q;
  logic        [      NUM_ONUS-1:0]               wake_live_q;
  logic        [      NUM_ONUS-1:0]               wake_cap_q;

  // Planned report slots of each frame of the cycle
  logic        [MaxCycleFrames-1:0][NUM_ONUS-1:0] plan_q;
  dyn_starts_t                                    plan_end_q;

  // Snapshot state
  settle_e                                        settle_q;
  logic                                           boundary_q;
  logic                                           copy_seen_q;
  logic        [               1:0]               delay_q;
  logic                                           frame_ready_q;
  logic                                           dyn_ready_q;
  logic        [               1:0]               frame_index_q;
  logic        [               2:0]               cycle_n_q;
  logic                                           rate_on;
  logic                                           snapshot;

  assign snapshot = frame_evt_i.snapshot;
  assign rate_on  = (port_cfg_i.rate != RateOff);

  // Register the command, the cycle in which its write response is first valid
  logic     cmd_in_valid_q;
  pwr_cmd_t cmd_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_in_valid_q <= 1'b0;
    end else begin
      cmd_in_valid_q <= pwr_cmd_valid_i && ((32'(pwr_cmd_i.onu) >> OnuIdxW) == 0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pwr_cmd_valid_i) begin
      cmd_in_q <= pwr_cmd_i;
    end
  end

  // Split wakes into those pending at the last snapshot and later ones
  logic     wake_old;
  onu_idx_t wake_onu;
  onu_idx_t cmd_onu;

  assign wake_old = wake_req_valid_i && (wake_req_i.stamp != frame_evt_i.epoch);
  assign wake_onu = onu_idx_t'(wake_req_i.onu);
  assign cmd_onu  = onu_idx_t'(cmd_in_q.onu);

  // Walk pipeline
  logic                      pick_valid;
  onu_idx_t                  pick_onu;
  logic                      pick_take;
  logic                      pick_load;
  logic       [NUM_ONUS-1:0] visit;
  logic                      walk_valid_q;
  onu_idx_t                  walk_onu_q;
  timer_t                    timer_rdata;
  onu_entry_t                entry_rdata;
  logic                      timer_write;
  timer_t                    timer_wdata;
  logic                      walk_start;
  logic                      walk_off;
  logic                      walk_end;
  logic                      plan_valid_q;

  // Start the walk a few cycles after the snapshot, so that wakes stamped before it have
  // landed, and at a boundary once the copy is in and the plan starts are known
  assign walk_start = (settle_q == SettleWait) && (delay_q == '0) &&
                      (!boundary_q || (copy_seen_q && cal_ready_i));
  assign walk_off = walk_start && !rate_on;
  assign pick_load = walk_start;
  assign pick_take = (settle_q == SettleWalk) && pick_valid;
  assign walk_end = (settle_q == SettleDrain) && !walk_valid_q && !plan_valid_q;

  always_comb begin
    visit = sleeping_q | wake_cap_q;
    for (int o = 0; o < NUM_ONUS; o++) begin
      if (cmd_cap_q[o] && (boundary_q || (cmd_cap_state_q[o] == PwrAwake))) begin
        visit[o] = 1'b1;
      end
    end
    if (boundary_q) begin
      visit |= woken_q;
    end
    if (!rate_on) begin
      visit = '0;
    end
  end

  gd_pwr_pick #(
    .NUM_ONUS(NUM_ONUS)
  ) u_pick (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .load_i (pick_load),
    .bits_i (visit),
    .take_i (pick_take),
    .valid_o(pick_valid),
    .onu_o  (pick_onu)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= 1'b0;
      walk_onu_q   <= '0;
    end else begin
      walk_valid_q <= pick_take;
      if (pick_take) begin
        walk_onu_q <= pick_onu;
      end
    end
  end

  // Settle one ONU
  logic       w_wake;
  logic       w_sleep_cmd;
  logic       w_prov;
  logic       w_sleeping;
  logic       w_woken;
  logic       w_clear_cmd;
  logic       w_drop;
  logic       n_sleeping;
  logic       n_woken;
  timer_t     n_timer;
  pwr_state_e w_cmd_state;

  // Phase lengths of the ONU's active entry
  typedef struct packed {
    words_t doze;
    words_t sleep;
    words_t aware;
  } lengths_t;

  lengths_t lengths;

  assign lengths = '{
      doze: entry_rdata.doze_frames,
      sleep: entry_rdata.sleep_frames,
      aware: entry_rdata.aware_frames
    };

  function automatic words_t phase_len(lengths_t entry, pwr_state_e state, logic aware);
    words_t len;
    if (aware) begin
      len = (state == PwrWatchfulSleep) ? words_t'(1) : entry.aware;
    end else begin
      len = (state == PwrDoze) ? entry.doze : entry.sleep;
    end
    return (len == '0) ? words_t'(1) : len;
  endfunction

  assign w_cmd_state = pwr_state_e'(cmd_cap_state_q[walk_onu_q]);
  assign w_prov = prov_q[walk_onu_q];
  assign w_sleeping = sleeping_q[walk_onu_q];
  assign w_woken = woken_q[walk_onu_q];
  assign w_wake = wake_cap_q[walk_onu_q] || (cmd_cap_q[walk_onu_q] && (w_cmd_state == PwrAwake));
  assign w_sleep_cmd = boundary_q && cmd_cap_q[walk_onu_q] && (w_cmd_state != PwrAwake);

  always_comb begin
    n_sleeping  = w_sleeping;
    n_woken     = w_woken;
    n_timer     = timer_rdata;
    w_clear_cmd = 1'b0;
    w_drop      = 1'b0;
    if (w_wake) begin
      w_clear_cmd = 1'b1;
      w_drop      = wake_cap_q[walk_onu_q] && !w_prov;
      if (w_prov && w_sleeping) begin
        n_sleeping = 1'b0;
        n_woken    = 1'b1;
      end
    end else if (w_sleep_cmd) begin
      w_clear_cmd = 1'b1;
      if (w_prov) begin
        n_sleeping    = 1'b1;
        n_woken       = 1'b0;
        n_timer.state = w_cmd_state;
        n_timer.aware = 1'b0;
        n_timer.left  = phase_len(lengths, w_cmd_state, 1'b0);
      end
    end else if (w_sleeping) begin
      if (timer_rdata.left <= words_t'(1)) begin
        n_timer.aware = !timer_rdata.aware;
        n_timer.left  = phase_len(lengths, timer_rdata.state, !timer_rdata.aware);
      end else begin
        n_timer.left = timer_rdata.left - 1'b1;
      end
    end
    if (!n_sleeping) begin
      n_timer = '{state: PwrAwake, aware: 1'b0, left: '0};
    end
  end

  assign timer_write = walk_valid_q;
  assign timer_wdata = n_timer;
  assign wake_drop_o = walk_valid_q && w_drop;

  // Find the frames of the cycle in which the ONU is aware, with every length capped at 4
  // because a cycle has at most 4 frames
  function automatic logic [SpanW-1:0] cap4(words_t value);
    return (value >= words_t'(4)) ? SpanW'(4) : SpanW'(value);
  endfunction

  logic [MaxCycleFrames-1:0] w_aware_in;
  logic [         SpanW-1:0] span_first;
  logic [         SpanW-1:0] span_second;
  logic [         SpanW-1:0] span_third;

  assign span_first  = cap4(n_timer.left);
  assign span_second = span_first + cap4(phase_len(lengths, n_timer.state, !n_timer.aware));
  assign span_third  = span_second + cap4(phase_len(lengths, n_timer.state, n_timer.aware));

  always_comb begin
    for (int k = 0; k < MaxCycleFrames; k++) begin
      if (SpanW'(k) < span_first) begin
        w_aware_in[k] = n_timer.aware;
      end else if (SpanW'(k) < span_second) begin
        w_aware_in[k] = !n_timer.aware;
      end else if (SpanW'(k) < span_third) begin
        w_aware_in[k] = n_timer.aware;
      end else begin
        w_aware_in[k] = !n_timer.aware;
      end
    end
  end

  // Plan stage: the ONU's candidate frames with its slot size
  onu_idx_t                      plan_onu_q;
  logic     [MaxCycleFrames-1:0] plan_want_q;
  logic     [           WordW:0] plan_slot_q;
  logic     [           WordW:0] slot_words  [NumProfiles];
  logic     [           WordW:0] frame_len;

  assign frame_len = (WordW + 1)'(frame_words(port_cfg_i.rate));

  gd_pwr_slot u_slot (
    .port_cfg_i  (port_cfg_i),
    .slot_words_o(slot_words)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_valid_q <= 1'b0;
    end else begin
      plan_valid_q <= walk_valid_q && boundary_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_valid_q) begin
      plan_onu_q  <= walk_onu_q;
      plan_slot_q <= slot_words[entry_rdata.profile];
      for (int k = 0; k < MaxCycleFrames; k++) begin
        plan_want_q[k] <= w_prov && (port_cfg_i.report_words != '0) &&
                          (3'(k) < cycle_n_q) && (n_woken || (n_sleeping && w_aware_in[k]));
      end
    end
  end

  // Tag the settled frame with its snapshot, which ready falls with
  frame_tag_t awake_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_tag_q <= '0;
    end else if (snapshot) begin
      awake_tag_q <= frame_evt_i.epoch[FrameTagW-1:0];
    end
  end

  // Sequence the snapshot steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q      <= SettleIdle;
      boundary_q    <= 1'b0;
      copy_seen_q   <= 1'b0;
      delay_q       <= '0;
      frame_ready_q <= 1'b0;
      dyn_ready_q   <= 1'b0;
      frame_index_q <= '0;
      cycle_n_q     <= 3'd1;
    end else begin
      if (copy_done_i) begin
        copy_seen_q <= 1'b1;
      end
      if (settle_q == SettleWait && delay_q != '0) begin
        delay_q <= delay_q - 1'b1;
      end
      unique case (settle_q)
        SettleIdle: begin
        end
        SettleWait: begin
          if (walk_start) begin
            settle_q <= SettleWalk;
            if (boundary_q) begin
              cycle_n_q <= cycle_frames(port_cfg_i.cycle_len);
            end
          end
        end
        SettleWalk: begin
          if (!pick_valid) begin
            settle_q <= SettleDrain;
          end
        end
        SettleDrain: begin
          if (walk_end) begin
            settle_q      <= SettleIdle;
            frame_ready_q <= 1'b1;
            if (boundary_q) begin
              dyn_ready_q <= 1'b1;
            end
          end
        end
        default: settle_q <= SettleIdle;
      endcase
      if (snapshot) begin
        settle_q      <= SettleWait;
        boundary_q    <= frame_evt_i.boundary;
        copy_seen_q   <= 1'b0;
        delay_q       <= 2'(StartDelay - 1);
        frame_ready_q <= 1'b0;
        frame_index_q <= frame_evt_i.boundary ? 2'd0 : frame_index_q + 1'b1;
        if (frame_evt_i.boundary) begin
          dyn_ready_q <= 1'b0;
        end
      end
    end
  end

  // Update the bitmaps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prov_q          <= '0;
      sleeping_q      <= '0;
      woken_q         <= '0;
      aware_q         <= '0;
      gather_q        <= '1;
      woken_settled_q <= '0;
      cmd_live_q      <= '0;
      cmd_state_q     <= '0;
      cmd_new_q       <= '0;
      cmd_cap_q       <= '0;
      cmd_cap_state_q <= '0;
      wake_live_q     <= '0;
      wake_cap_q      <= '0;
    end else begin
      // Capture the pending commands and wakes at the snapshot
      if (snapshot) begin
        cmd_cap_q       <= cmd_live_q;
        cmd_cap_state_q <= cmd_state_q;
        cmd_new_q       <= '0;
        wake_cap_q      <= wake_live_q;
        wake_live_q     <= '0;
      end

      // Keep the wakes and commands of a port that is off for the next snapshot
      if (walk_off) begin
        wake_live_q <= wake_live_q | wake_cap_q;
      end

      // Apply the commit copy. It stands for the state at the snapshot, so a command written
      // since then stays pending.
      if (onu_copy_valid_i && ((32'(onu_copy_i.onu) >> OnuIdxW) == 0)) begin
        prov_q[onu_idx_t'(onu_copy_i.onu)] <= onu_copy_i.entry.valid;
        if (!onu_copy_i.entry.valid) begin
          sleeping_q[onu_idx_t'(onu_copy_i.onu)] <= 1'b0;
          woken_q[onu_idx_t'(onu_copy_i.onu)]    <= 1'b0;
          aware_q[onu_idx_t'(onu_copy_i.onu)]    <= 1'b0;
          if (!cmd_new_q[onu_idx_t'(onu_copy_i.onu)]) begin
            cmd_live_q[onu_idx_t'(onu_copy_i.onu)] <= 1'b0;
          end
        end
      end

      // Write the settled ONU
      if (walk_valid_q) begin
        sleeping_q[walk_onu_q] <= n_sleeping;
        woken_q[walk_onu_q]    <= n_woken;
        aware_q[walk_onu_q]    <= n_sleeping && n_timer.aware;
        if (w_clear_cmd && !cmd_new_q[walk_onu_q]) begin
          cmd_live_q[walk_onu_q] <= 1'b0;
        end
      end

      // End the woken state of ONUs with a grant in the map
      if (onu_burst_valid_i) begin
        woken_q <= woken_q & ~onu_burst_i;
      end

      // Store new wakes and commands, after every clear
      if (wake_req_valid_i && ((32'(wake_req_i.onu) >> OnuIdxW) == 0)) begin
        if (wake_old) begin
          wake_cap_q[wake_onu] <= 1'b1;
        end else begin
          wake_live_q[wake_onu] <= 1'b1;
        end
      end
      if (cmd_in_valid_q) begin
        cmd_live_q[cmd_onu]  <= 1'b1;
        cmd_state_q[cmd_onu] <= cmd_in_q.state;
        cmd_new_q[cmd_onu]   <= 1'b1;
      end

      // Keep the awake bits of the boundary for the gather
      if (walk_end && boundary_q) begin
        gather_q <= ~sleeping_q;
      end

      // Keep the woken flags as settled for PWR_STATE, since the frame's grants clear them later
      if (walk_end) begin
        woken_settled_q <= woken_q;
      end
    end
  end

  // Plan the report slots in ascending ONU order
  logic [MaxCycleFrames-1:0] plan_take;
  logic [           WordW:0] plan_next [MaxCycleFrames];

  always_comb begin
    for (int k = 0; k < MaxCycleFrames; k++) begin
      plan_next[k] = (WordW + 1)'(plan_end_q[k]) + plan_slot_q;
      plan_take[k] = plan_valid_q && plan_want_q[k] && (plan_next[k] <= frame_len);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_q     <= '0;
      plan_end_q <= '0;
    end else if (walk_start && boundary_q) begin
      plan_q     <= '0;
      plan_end_q <= cal_start_i;
    end else begin
      for (int k = 0; k < MaxCycleFrames; k++) begin
        if (plan_take[k]) begin
          plan_q[k][plan_onu_q] <= 1'b1;
          plan_end_q[k]         <= words_t'(plan_next[k]);
        end
      end
    end
  end

  assign dyn_start_o       = plan_end_q;
  assign dyn_ready_o       = dyn_ready_q && !(snapshot && frame_evt_i.boundary);
  assign onu_awake_o       = ~sleeping_q;
  assign onu_awake_tag_o   = awake_tag_q;
  assign onu_gather_o      = gather_q;
  assign pwr_frame_ready_o = frame_ready_q;

  // Timer and entry RAMs
  logic     timer_read;
  onu_idx_t timer_raddr;
  logic     status_read_q;
  logic     sel_ok;
  logic     status_ok_q;
  onu_idx_t status_onu_q;

  assign timer_read  = pick_take || !(settle_q inside {SettleWalk, SettleDrain});
  assign sel_ok      = ((32'(pwr_sel_i) >> OnuIdxW) == 0);
  assign timer_raddr = pick_take ? pick_onu : onu_idx_t'(pwr_sel_i);

  gd_ram_1r1w #(
    .DEPTH(NUM_ONUS),
    .WIDTH($bits(timer_t))
  ) u_timer_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .read_i (timer_read),
    .raddr_i(timer_raddr),
    .rdata_o(timer_rdata),
    .write_i(timer_write),
    .waddr_i(walk_onu_q),
    .wdata_i(timer_wdata)
  );

  logic     entry_read;
  onu_idx_t entry_raddr;
  logic     rep_read;
  onu_idx_t rep_raddr;

  assign entry_read  = pick_take || rep_read;
  assign entry_raddr = pick_take ? pick_onu : rep_raddr;

  gd_ram_1r1w #(
    .DEPTH(NUM_ONUS),
    .WIDTH($bits(onu_entry_t))
  ) u_entry_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .read_i (entry_read),
    .raddr_i(entry_raddr),
    .rdata_o(entry_rdata),
    .write_i(onu_copy_valid_i && ((32'(onu_copy_i.onu) >> OnuIdxW) == 0)),
    .waddr_i(onu_idx_t'(onu_copy_i.onu)),
    .wdata_i(onu_copy_i.entry)
  );

  // Read the selected ONU for PWR_STATE whenever the walk leaves the timer RAM free. The value
  // is valid once it was read after the walk of the last snapshot, for the ONU still selected.
  logic settled;
  logic status_settled_q;
  onu_t status_sel_q;
  logic status_ready_q;
  onu_t status_out_sel_q;

  assign settled = (settle_q == SettleIdle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_read_q    <= 1'b0;
      status_onu_q     <= '0;
      status_ok_q      <= 1'b0;
      status_settled_q <= 1'b0;
      status_sel_q     <= '0;
      status_ready_q   <= 1'b0;
      status_out_sel_q <= '0;
      pwr_status_o     <= '0;
    end else begin
      status_read_q <= timer_read && !pick_take;
      if (timer_read && !pick_take) begin
        status_onu_q     <= onu_idx_t'(pwr_sel_i);
        status_ok_q      <= sel_ok;
        status_settled_q <= settled;
        status_sel_q     <= pwr_sel_i;
      end
      status_ready_q <= status_read_q && status_settled_q && settled;
      if (status_read_q) begin
        status_out_sel_q <= status_sel_q;
      end
      if (status_read_q && !status_ok_q) begin
        pwr_status_o <= '{state: PwrAwake, default: '0};
      end else if (status_read_q) begin
        pwr_status_o.state       <= sleeping_q[status_onu_q] ? timer_rdata.state : PwrAwake;
        pwr_status_o.aware       <= sleeping_q[status_onu_q] && timer_rdata.aware;
        pwr_status_o.left        <= sleeping_q[status_onu_q] ? timer_rdata.left : '0;
        pwr_status_o.woken       <= woken_settled_q[status_onu_q];
        pwr_status_o.cmd_pending <= cmd_live_q[status_onu_q];
      end
    end
  end

  assign pwr_status_valid_o = status_ready_q && settled && (status_out_sel_q == pwr_sel_i);

  // Report list of each map
  gd_pwr_rep #(
    .NUM_ONUS  (NUM_ONUS),
    .NUM_ALLOCS(NUM_ALLOCS)
  ) u_rep (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .port_cfg_i       (port_cfg_i),
    .start_i          (onu_burst_valid_i),
    .plan_i           (plan_q[frame_index_q]),
    .region_start_i   (rep_start_i[frame_index_q]),
    .aware_i          (aware_q),
    .woken_i          (woken_q),
    .onu_burst_i      (onu_burst_i),
    .slot_words_i     (slot_words),
    .entry_read_o     (rep_read),
    .entry_raddr_o    (rep_raddr),
    .entry_rdata_i    (entry_rdata),
    .rep_grant_o      (rep_grant_o),
    .rep_grant_valid_o(rep_grant_valid_o),
    .rep_grant_ready_i(rep_grant_ready_i),
    .gen_req_index_o  (gen_req_index_o),
    .gen_req_valid_o  (gen_req_valid_o),
    .gen_req_ready_i  (gen_req_ready_i),
    .gen_rsp_gen_i    (gen_rsp_gen_i),
    .gen_rsp_valid_i  (gen_rsp_valid_i)
  );

  // Unused fields
  logic unused_inputs;

  assign unused_inputs = ^{frame_evt_i.frame_start, frame_evt_i.deadline, frame_evt_i.map_frame,
                           frame_evt_i.cycle_count, onu_copy_i.entry.calendar};

  // Parameter checks
  `GD_ASSERT_PARAM(a_onus_param,
                   NUM_ONUS >= 4 && NUM_ONUS <= MaxOnus && (NUM_ONUS & (NUM_ONUS - 1)) == 0)

  // Sequence checks
  `GD_ASSERT(a_walk_in_frame, (settle_q inside {SettleWalk, SettleDrain}) |-> !snapshot, clk_i,
             rst_ni)
  `GD_ASSERT(a_copy_before_walk,
             onu_copy_valid_i |-> (settle_q != SettleWalk) && (settle_q != SettleDrain), clk_i,
             rst_ni)
  `GD_ASSERT(a_wake_lands_first, wake_old |-> snapshot || (settle_q == SettleWait), clk_i, rst_ni)
  `GD_ASSERT(a_burst_after_settle, onu_burst_valid_i |-> frame_ready_q, clk_i, rst_ni)
  `GD_ASSERT(a_rep_not_in_walk, rep_read |-> !pick_take, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_cmd_known, pwr_cmd_valid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_cmd_data_known, pwr_cmd_i, pwr_cmd_valid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_wake_known, wake_req_valid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_wake_data_known, wake_req_i, wake_req_valid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_burst_known, onu_burst_i, onu_burst_valid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_cal_known, cal_start_i, walk_start && boundary_q, clk_i, rst_ni)

  // State invariants
  `GD_ASSERT(a_sleeping_provisioned, (sleeping_q & ~prov_q) == '0, clk_i, rst_ni)
  `GD_ASSERT(a_woken_awake, (sleeping_q & woken_q) == '0, clk_i, rst_ni)
  `GD_ASSERT(a_aware_sleeping, (aware_q & ~sleeping_q) == '0, clk_i, rst_ni)
  `GD_ASSERT(
    a_timer_running,
    walk_valid_q && w_sleeping && !w_wake && !w_sleep_cmd |-> (timer_rdata.left != '0) && (timer_rdata.state != PwrAwake),
    clk_i, rst_ni)
  `GD_ASSERT(a_regions_fit, dyn_ready_o && rate_on |-> (32'(plan_end_q[0]) <= 32'(frame_len)),
             clk_i, rst_ni)
  `GD_ASSERT(a_regions_stable, dyn_ready_o && $past(dyn_ready_o) |-> $stable(dyn_start_o), clk_i,
             rst_ni)
  `GD_ASSERT(a_gather_stable, dyn_ready_o && $past(dyn_ready_o) |-> $stable(gather_q), clk_i,
             rst_ni)
  `GD_ASSERT(a_awake_stable, frame_ready_q && $past(frame_ready_q) |-> $stable(sleeping_q), clk_i,
             rst_ni)

  // Outcomes
  `GD_COVER(c_wake_sleeper, walk_valid_q && w_wake && w_sleeping && w_prov, clk_i, rst_ni)
  `GD_COVER(c_enter_sleep, walk_valid_q && w_sleep_cmd && w_prov, clk_i, rst_ni)
  `GD_COVER(c_phase_flip, walk_valid_q && w_sleeping && timer_rdata.left == words_t'(1), clk_i,
            rst_ni)
  `GD_COVER(c_slot_left_out, plan_valid_q && (plan_want_q & ~plan_take) != '0, clk_i, rst_ni)

endmodule
