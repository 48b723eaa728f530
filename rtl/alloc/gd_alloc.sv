// Shared allocator

`include "gd_assert.svh"

module gd_alloc
  import gd_pkg::*;
  import gd_alloc_pkg::*;
#(
  parameter int unsigned NUM_PORTS  = 4,
  parameter int unsigned NUM_ONUS   = 256,
  parameter int unsigned NUM_ALLOCS = 1024
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  frame_evt_t   [NUM_PORTS-1:0]      frame_evt_i,
  input  logic         [NUM_PORTS-1:0]      late_check_i,
  input  port_cfg_t    [NUM_PORTS-1:0]      port_cfg_i,
  input  dyn_starts_t  [NUM_PORTS-1:0]      dyn_start_i,
  input  logic         [NUM_PORTS-1:0]      dyn_ready_i,
  input  logic         [NUM_PORTS-1:0]      gather_ready_i,
  output logic         [NUM_PORTS-1:0]      gather_start_o,
  input  gather_item_t [NUM_PORTS-1:0][1:0] gather_item_i,
  input  logic         [NUM_PORTS-1:0][1:0] gather_item_valid_i,
  output logic         [NUM_PORTS-1:0][1:0] gather_item_ready_o,
  input  logic         [NUM_PORTS-1:0][1:0] gather_done_i,
  output grant_rec_t   [NUM_PORTS-1:0][1:0] grant_rec_o,
  output logic         [NUM_PORTS-1:0][1:0] grant_rec_valid_o,
  input  logic         [NUM_PORTS-1:0]      grant_rec_ready_i,
  output logic         [NUM_PORTS-1:0]      grant_job_last_o,
  output job_summary_t [NUM_PORTS-1:0]      grant_summary_o,
  output logic         [NUM_PORTS-1:0]      job_late_o,
  output logic         [NUM_PORTS-1:0]      job_wait_o,
  output port_evt_t    [NUM_PORTS-1:0]      port_evt_o
);

  localparam int unsigned ListDepth = NUM_ALLOCS / 2;
  localparam int unsigned ListAddrW = $clog2(ListDepth);
  localparam int unsigned ListCountW = $clog2(ListDepth + 1);
  localparam int unsigned BeatDepth = 16;
  localparam int unsigned BeatCountW = $clog2(BeatDepth + 1);

  typedef enum logic [4:0] {
    StIdle,
    StWait,
    StGather,
    StCapacity,
    StFillCheck,
    StScan,
    StRefine,
    StSubScan,
    StLevel,
    StLevelWait,
    StOpen,
    StRelevelWait,
    StFloor,
    StBudget,
    StGrant,
    StFinal,
    StFlush
  } state_e;

  // Job queue
  logic         [     NUM_PORTS-1:0]                 boundary_q;
  logic         [     NUM_PORTS-1:0]                 post;
  logic         [     NUM_PORTS-1:0]                 post_queued;
  logic                                              job_valid;
  port_t                                             job_head;
  logic                                              job_pop;
  logic         [     NUM_PORTS-1:0]                 job_queued;
  logic         [     NUM_PORTS-1:0]                 late_check;
  logic         [     NUM_PORTS-1:0]                 port_late;
  logic         [     NUM_PORTS-1:0]                 head_select;
  logic                                              head_late;
  logic                                              held_late;

  // Job state
  state_e                                            state_q;
  port_t                                             port_q;
  rate_e                                             rate_q;
  cycle_len_e                                        cycle_len_q;
  profile_t     [   NumProfiles-1:0]                 profile_q;
  logic         [               7:0]                 poll_size_q;
  words_t       [MaxCycleFrames-1:0]                 dyn_q;
  logic                                              start_q;
  logic                                              gather_clear_q;
  logic         [               1:0]                 done_seen_q;
  logic         [     NUM_PORTS-1:0]                 port_select;
  logic                                              port_ready;

  // Gather
  logic         [               1:0]                 item_valid;
  gather_item_t [               1:0]                 item;
  logic         [   NumProfiles-1:0]                 profile_fec;
  logic         [   NumProfiles-1:0][           8:0] profile_overhead;
  logic         [               1:0]                 list_write;
  logic         [               1:0][ ListAddrW-1:0] list_write_addr;
  work_t        [               1:0]                 list_write_entry;
  logic         [               1:0]                 gather_hist;
  logic         [    ListCountW-1:0]                 list_count         [2];
  logic         [GuaranteedSumW-1:0]                 guaranteed_sum;
  logic         [  OverheadSumW-1:0]                 overhead_sum;
  logic         [      WantSumW-1:0]                 na_want_sum;
  logic         [    WeightSumW-1:0]                 na_weight_sum;
  logic         [      WantSumW-1:0]                 be_want_sum;
  logic         [    WeightSumW-1:0]                 be_weight_sum;
  logic         [               1:0]                 gather_busy;

  // Capacity
  logic                                              cap_start_q;
  logic                                              cap_done;
  cap_t                                              cap_fill;
  logic                                              overcommit_pulse_q;
  job_summary_t                                      summary;

  // Fill state
  fill_e                                             fill_q;
  cap_t                                              fill_cap_q;
  logic                                              all_fit_q;
  logic         [          BinW-1:0]                 level_bin_q;
  cap_t                                              sat_want_q;
  logic         [    WeightSumW-1:0]                 above_weight_q;
  logic         [      WantSumW-1:0]                 fill_want_total;
  logic         [    WeightSumW-1:0]                 fill_weight_total;
  logic                                              fill_fits;
  logic                                              fill_end;
  logic                                              floor_end;

  // Scan and level
  logic                                              scan_start;
  logic                                              scan_sub;
  logic                                              scan_read;
  logic         [          BinW-1:0]                 scan_read_bin;
  logic         [               1:0][  BinWantW-1:0] scan_want;
  logic         [               1:0][BinWeightW-1:0] scan_weight;
  logic                                              scan_done;
  logic                                              scan_found;
  logic         [          BinW-1:0]                 scan_index;
  cap_t                                              scan_sum_want;
  logic         [    WeightSumW-1:0]                 scan_sum_weight;
  logic                                              scan_busy;
  logic                                              level_start;
  logic                                              level_done;
  logic         [        LevelW-1:0]                 level;
  logic         [   LevelShiftW-1:0]                 level_shift;
  logic                                              level_busy;

  // Spare word budget
  logic         [               1:0]                 request;
  rank_e        [               1:0]                 rank;
  logic         [               1:0]                 late;
  logic         [               1:0]                 take;
  logic                                              budget_count;
  logic                                              budget_clear;
  logic                                              budget_deal;
  logic                                              budget_ready;
  logic                                              budget_busy;

  // Passes
  pass_e                                             mode_q;
  logic         [    ListCountW-1:0]                 step_q;
  logic                                              pass_clear_q;
  logic         [    ListCountW-1:0]                 step_count;
  logic                                              in_pass;
  logic                                              issue;
  logic         [               1:0]                 pass_read;
  logic                                              pass_done;
  logic         [               1:0]                 fill_grant_valid;
  logic         [               1:0][     WireW-1:0] fill_grant;
  logic         [      WantSumW-1:0]                 fill_grant_sum;
  logic                                              fill_grant_busy;
  weight_t      [               1:0]                 open_weight;
  logic         [    WeightSumW-1:0]                 open_weight_sum;
  logic                                              open_weight_busy;
  logic                                              open_end;
  cap_t                                              level_want;
  logic         [    WeightSumW-1:0]                 level_weight;
  logic         [               1:0]                 rec_valid;
  grant_rec_t   [               1:0]                 rec;
  logic         [               1:0]                 rec_last;
  logic         [               1:0]                 pass_busy;
  logic         [               1:0]                 hist_busy;

  // Beats towards the ports
  logic                                              beat_push;
  beat_t                                             beat_in;
  logic                                              beat_in_ready;
  logic                                              beat_valid;
  beat_t                                             beat_out;
  logic         [    BeatCountW-1:0]                 beat_count;
  logic         [    BeatCountW-1:0]                 inflight_q;
  logic                                              beat_room;
  logic                                              beat_ready;
  logic         [     NUM_PORTS-1:0]                 beat_select;
  logic                                              empty_beat;

  // Pipeline stage enables, one per pipeline
  logic         [               1:0]                 stage_enable;

  // Post a job at every boundary of a port that is on after the commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boundary_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        boundary_q[p] <= frame_evt_i[p].boundary;
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_post
    assign post[p] = boundary_q[p] & (port_cfg_i[p].rate != RateOff);
  end

  gd_alloc_jobq #(
    .NUM_PORTS(NUM_PORTS)
  ) u_jobq (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .post_i      (post_queued),
    .cancel_i    (port_late),
    .pop_i       (job_pop),
    .head_valid_o(job_valid),
    .head_port_o (job_head),
    .queued_o    (job_queued)
  );

  assign job_pop = (state_q == StIdle) & job_valid & ~head_late;

  // Follow each port's job from its post to the start of its gather
  logic [NUM_PORTS-1:0] job_waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_waiting_q <= '0;
    end else begin
      job_waiting_q <= (post | (job_waiting_q & ~gather_start_o)) & ~port_late;
    end
  end

  // Skip a job whose gather has not started at a late check of its port, which gd_top gives at
  // every snapshot and at the deadline of a cycle of one frame. A gather after the next boundary
  // would read the regions of the next cycle while the units of the port waited on it.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_late
    assign late_check[p] = late_check_i[p] | frame_evt_i[p].boundary;
  end

  // A deadline in the cycle of the post, the cycle after a boundary snapshot with an offset at
  // the deadline count, finds the job late before it is queued
  assign port_late   = late_check & (job_waiting_q | post);
  assign post_queued = post & ~late_check;
  assign job_late_o  = port_late;

  // Hold the skip of a late job until the next boundary, so that every frame of its cycle is
  // marked as one without a job
  logic [NUM_PORTS-1:0] late_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_cycle_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (port_late[p] && frame_evt_i[p].deadline) begin
          late_cycle_q[p] <= 1'b1;
        end else if (late_check_i[p] && !frame_evt_i[p].deadline) begin
          late_cycle_q[p] <= 1'b0;
        end
      end
    end
  end

  // Select the late flags of the queue head and of the job held here
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_head_select
    assign head_select[p] = job_head == port_t'(p);
  end

  assign head_late  = |(port_late & head_select);
  assign held_late  = |(port_late & port_select);
  assign job_wait_o = job_waiting_q | late_cycle_q | (post & late_check);

  // Port settings of the job
  for (genvar r = 0; r < NumProfiles; r++) begin : g_profile
    assign profile_fec[r]      = profile_q[r].fec;
    assign profile_overhead[r] = 9'(profile_q[r].guard) + 9'(profile_q[r].preamble);
  end

  // Select the job's port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_select
    assign port_select[p] = port_q == port_t'(p);
  end

  // Start the gather once the commit copy is done and the port's report regions are planned
  assign port_ready = |(gather_ready_i & dyn_ready_i & port_select);

  // Take the gather items of the job's port
  for (genvar h = 0; h < 2; h++) begin : g_item
    assign item[h]       = gather_item_i[port_q][h];
    assign item_valid[h] = gather_item_valid_i[port_q][h] & (state_q == StGather);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_gather_port
    assign gather_start_o[p]      = start_q & port_select[p] & ~port_late[p];
    assign gather_item_ready_o[p] = {2{(state_q == StGather) & port_select[p]}};
  end

  gd_alloc_gather #(
    .NUM_ONUS  (NUM_ONUS),
    .NUM_ALLOCS(NUM_ALLOCS)
  ) u_gather (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (gather_clear_q),
    .poll_size_i  (poll_size_q),
    .fec_i        (profile_fec),
    .overhead_i   (profile_overhead),
    .item_valid_i (item_valid),
    .item_i       (item),
    .write_valid_o(list_write),
    .write_addr_o (list_write_addr),
    .write_entry_o(list_write_entry),
    .hist_valid_o (gather_hist),
    .count_o      (list_count),
    .guaranteed_o (guaranteed_sum),
    .overhead_o   (overhead_sum),
    .na_want_o    (na_want_sum),
    .na_weight_o  (na_weight_sum),
    .be_want_o    (be_want_sum),
    .be_weight_o  (be_weight_sum),
    .busy_o       (gather_busy)
  );

  // Capacity and overcommit
  gd_alloc_cap u_cap (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start_i     (cap_start_q),
    .rate_i      (rate_q),
    .cycle_len_i (cycle_len_q),
    .profile_i   (profile_q),
    .dyn_start_i (dyn_q),
    .overhead_i  (overhead_sum),
    .guaranteed_i(guaranteed_sum),
    .done_o      (cap_done),
    .fill_cap_o  (cap_fill),
    .summary_o   (summary)
  );

  // Pick the totals of the fill that runs
  assign fill_want_total = (fill_q == FillNonAssured) ? na_want_sum : be_want_sum;
  assign fill_weight_total = (fill_q == FillNonAssured) ? na_weight_sum : be_weight_sum;
  assign fill_fits = ((fill_want_total >> CapW) == '0) & (CapW'(fill_want_total) <= fill_cap_q);

  // Sequence the passes of a job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q            <= StIdle;
      port_q             <= '0;
      rate_q             <= RateOff;
      cycle_len_q        <= Cycle1;
      profile_q          <= '0;
      poll_size_q        <= '0;
      dyn_q              <= '0;
      start_q            <= 1'b0;
      gather_clear_q     <= 1'b0;
      done_seen_q        <= '0;
      cap_start_q        <= 1'b0;
      overcommit_pulse_q <= 1'b0;
      fill_q             <= FillNonAssured;
      fill_cap_q         <= '0;
      all_fit_q          <= 1'b0;
      level_bin_q        <= '0;
      sat_want_q         <= '0;
      above_weight_q     <= '0;
      mode_q             <= PassIdle;
      step_q             <= '0;
      pass_clear_q       <= 1'b0;
    end else begin
      start_q            <= 1'b0;
      gather_clear_q     <= 1'b0;
      cap_start_q        <= 1'b0;
      overcommit_pulse_q <= 1'b0;
      pass_clear_q       <= 1'b0;
      if (issue) begin
        step_q <= step_q + 1'b1;
      end

      unique case (state_q)
        StIdle: begin
          if (job_valid && !head_late) begin
            port_q  <= job_head;
            state_q <= StWait;
          end
        end

        // Start the gather once the port's commit copy is done
        StWait: begin
          if (held_late) begin
            state_q <= StIdle;
          end else if (port_ready) begin
            rate_q         <= port_cfg_i[port_q].rate;
            cycle_len_q    <= port_cfg_i[port_q].cycle_len;
            profile_q      <= port_cfg_i[port_q].profile;
            poll_size_q    <= port_cfg_i[port_q].poll_size;
            dyn_q          <= dyn_start_i[port_q];
            start_q        <= 1'b1;
            gather_clear_q <= 1'b1;
            done_seen_q    <= '0;
            state_q        <= StGather;
          end
        end

        // Drop the job when its start meets its port's next boundary
        StGather: begin
          done_seen_q <= done_seen_q | gather_done_i[port_q];
          if (start_q && held_late) begin
            state_q <= StIdle;
          end else if ((&done_seen_q) && !(|gather_busy)) begin
            cap_start_q <= 1'b1;
            state_q     <= StCapacity;
          end
        end

        // The non-assured fill gets what the guaranteed words leave
        StCapacity: begin
          if (cap_done) begin
            overcommit_pulse_q <= summary.overcommit;
            fill_q             <= FillNonAssured;
            fill_cap_q         <= cap_fill;
            state_q            <= StFillCheck;
          end
        end

        // Grant every want when the fill's wants fit, else search the level
        StFillCheck: begin
          if (fill_fits) begin
            all_fit_q <= 1'b1;
            mode_q    <= (fill_q == FillNonAssured) ? PassGrant : PassFinal;
            step_q    <= '0;
            pass_clear_q <= 1'b1;
            state_q   <= (fill_q == FillNonAssured) ? StGrant : StFinal;
          end else begin
            all_fit_q <= 1'b0;
            state_q   <= StScan;
          end
        end

        StScan: begin
          if (scan_done) begin
            level_bin_q    <= scan_index;
            sat_want_q     <= scan_found ? scan_sum_want : '0;
            above_weight_q <= scan_found ? scan_sum_weight : fill_weight_total;
            if (scan_found && (32'(scan_index) >= MinRefineBin)) begin
              mode_q       <= PassRefine;
              step_q       <= '0;
              pass_clear_q <= 1'b1;
              state_q      <= StRefine;
            end else begin
              state_q <= StLevel;
            end
          end
        end

        StRefine: begin
          if (pass_done) begin
            mode_q  <= PassIdle;
            state_q <= StSubScan;
          end
        end

        StSubScan: begin
          if (scan_done) begin
            sat_want_q     <= scan_sum_want;
            above_weight_q <= scan_sum_weight;
            state_q        <= StLevel;
          end
        end

        // No weight above the level leaves every want below it
        StLevel: begin
          if (above_weight_q == '0) begin
            all_fit_q    <= 1'b1;
            mode_q       <= (fill_q == FillNonAssured) ? PassGrant : PassFinal;
            step_q       <= '0;
            pass_clear_q <= 1'b1;
            state_q      <= (fill_q == FillNonAssured) ? StGrant : StFinal;
          end else begin
            state_q <= StLevelWait;
          end
        end

        // Find the full members of the first level, then form the level again without them
        StLevelWait: begin
          if (level_done) begin
            mode_q       <= PassOpen;
            step_q       <= '0;
            pass_clear_q <= 1'b1;
            state_q      <= StOpen;
          end
        end

        StOpen: begin
          if (pass_done) begin
            mode_q  <= PassIdle;
            state_q <= StRelevelWait;
          end
        end

        // Sum the floor grants before the spare words are dealt
        StRelevelWait: begin
          if (level_done) begin
            mode_q       <= PassFloor;
            step_q       <= '0;
            pass_clear_q <= 1'b1;
            state_q      <= StFloor;
          end
        end

        StFloor: begin
          if (pass_done) begin
            mode_q  <= PassIdle;
            state_q <= StBudget;
          end
        end

        StBudget: begin
          if (budget_ready) begin
            mode_q       <= (fill_q == FillNonAssured) ? PassGrant : PassFinal;
            step_q       <= '0;
            pass_clear_q <= 1'b1;
            state_q      <= (fill_q == FillNonAssured) ? StGrant : StFinal;
          end
        end

        // The best-effort fill gets what the non-assured grants left
        StGrant: begin
          if (pass_done) begin
            mode_q     <= PassIdle;
            fill_q     <= FillBestEffort;
            fill_cap_q <= fill_cap_q - CapW'(fill_grant_sum);
            state_q    <= StFillCheck;
          end
        end

        StFinal: begin
          if (pass_done) begin
            mode_q  <= PassIdle;
            state_q <= StFlush;
          end
        end

        // Keep the summary until the port has taken the last beat
        StFlush: begin
          if (beat_count == '0) begin
            state_q <= StIdle;
          end
        end

        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  // Start the scans and the level
  assign scan_start  = ((state_q == StFillCheck) && !fill_fits) ||
                       ((state_q == StRefine) && pass_done);
  assign scan_sub = state_q == StRefine;
  assign open_end = (state_q == StOpen) && pass_done;
  assign level_start = ((state_q == StLevel) && (above_weight_q != '0)) || open_end;
  assign level_want = open_end ? CapW'(fill_grant_sum) : sat_want_q;
  assign level_weight = open_end ? open_weight_sum : above_weight_q;

  gd_alloc_scan u_scan (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (scan_start),
    .sub_mode_i   (scan_sub),
    .cap_i        (fill_cap_q),
    .want_base_i  (scan_sub ? sat_want_q : '0),
    .weight_base_i(scan_sub ? above_weight_q : fill_weight_total),
    .base_bin_i   (level_bin_q),
    .read_o       (scan_read),
    .read_bin_o   (scan_read_bin),
    .read_want_i  (scan_want),
    .read_weight_i(scan_weight),
    .done_o       (scan_done),
    .found_o      (scan_found),
    .index_o      (scan_index),
    .want_o       (scan_sum_want),
    .weight_o     (scan_sum_weight),
    .busy_o       (scan_busy)
  );

  gd_alloc_level u_level (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .start_i (level_start),
    .cap_i   (fill_cap_q),
    .want_i  (level_want),
    .weight_i(level_weight),
    .done_o  (level_done),
    .level_o (level),
    .shift_o (level_shift),
    .busy_o  (level_busy)
  );

  // Walk both work lists in step, one item of each per cycle
  assign step_count = (list_count[0] > list_count[1]) ? list_count[0] : list_count[1];
  assign in_pass = (state_q == StRefine) | (state_q == StOpen) | (state_q == StFloor) |
                   (state_q == StGrant) | (state_q == StFinal);
  assign beat_room = 32'(inflight_q) + 32'(beat_count) < BeatDepth;
  assign issue      = in_pass & ~pass_clear_q & (step_q < step_count) &
                      ((mode_q != PassFinal) | beat_room);
  assign pass_done  = in_pass & ~pass_clear_q & ~issue & (step_q == step_count) &
                      ~(|pass_busy) & ~fill_grant_busy & ~open_weight_busy;

  for (genvar h = 0; h < 2; h++) begin : g_pass
    assign pass_read[h] = issue & (step_q < list_count[h]);

    gd_alloc_pass #(
      .NUM_ALLOCS(NUM_ALLOCS)
    ) u_pass (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .gather_write_i    (list_write[h]),
      .gather_addr_i     (list_write_addr[h]),
      .gather_entry_i    (list_write_entry[h]),
      .gather_hist_i     (gather_hist[h]),
      .mode_i            (mode_q),
      .fill_i            (fill_q),
      .bin_i             (level_bin_q),
      .hist_clear_i      (gather_clear_q | (pass_clear_q & (mode_q != PassFinal))),
      .all_fit_i         (all_fit_q),
      .level_i           (level),
      .shift_i           (level_shift),
      .read_i            (pass_read[h]),
      .read_addr_i       (ListAddrW'(step_q)),
      .read_last_i       (step_q == step_count - 1'b1),
      .hist_read_i       (scan_read),
      .hist_read_bin_i   (scan_read_bin),
      .hist_want_o       (scan_want[h]),
      .hist_weight_o     (scan_weight[h]),
      .fill_grant_valid_o(fill_grant_valid[h]),
      .fill_grant_o      (fill_grant[h]),
      .open_weight_o     (open_weight[h]),
      .rec_valid_o       (rec_valid[h]),
      .rec_o             (rec[h]),
      .rec_last_o        (rec_last[h]),
      .busy_o            (pass_busy[h]),
      .hist_busy_o       (hist_busy[h]),
      .late_clear_i      (pass_clear_q),
      .request_o         (request[h]),
      .rank_o            (rank[h]),
      .late_o            (late[h]),
      .take_i            (take[h])
    );
  end

  assign fill_end = ((state_q == StGrant) || (state_q == StFinal)) && pass_done;
  assign floor_end = (state_q == StFloor) && pass_done;

  // Count the open members by rank in the floor pass, and deal them the spare words in the grant pass
  assign budget_clear = pass_clear_q & (mode_q == PassFloor);
  assign budget_count = (mode_q == PassFloor) & ~pass_clear_q;
  assign budget_deal = ((mode_q == PassGrant) | (mode_q == PassFinal)) & ~all_fit_q;

  gd_alloc_budget u_budget (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .count_clear_i(budget_clear),
    .count_i      (budget_count),
    .load_i       (floor_end),
    .cap_i        (fill_cap_q),
    .floor_i      (fill_grant_sum),
    .ready_o      (budget_ready),
    .deal_i       (budget_deal),
    .request_i    (request),
    .rank_i       (rank),
    .late_i       (late),
    .take_o       (take),
    .busy_o       (budget_busy)
  );

  // Sum the weights of the open members for the second level
  gd_alloc_acc #(
    .IN_W (WeightW),
    .SUM_W(WeightSumW),
    .LOW_W(WeightSumW)
  ) u_open_weight (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(pass_clear_q),
    .valid_i(fill_grant_valid),
    .value_i(open_weight),
    .sum_o  (open_weight_sum),
    .busy_o (open_weight_busy)
  );

  // Sum the full wants, the floor grants, then the grants, of the fill that runs
  gd_alloc_acc #(
    .IN_W (WireW),
    .SUM_W(WantSumW),
    .LOW_W(WireW + 3)
  ) u_fill_grant (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(pass_clear_q),
    .valid_i(fill_grant_valid),
    .value_i(fill_grant),
    .sum_o  (fill_grant_sum),
    .busy_o (fill_grant_busy)
  );

  // Collect the records of one step into a beat, or the lone beat of an empty job
  assign empty_beat = (state_q == StFinal) & pass_clear_q & (step_count == '0);
  assign beat_push  = (|rec_valid) | empty_beat;

  always_comb begin
    beat_in       = '0;
    beat_in.port  = port_q;
    beat_in.last  = empty_beat | (rec_valid[0] & rec_last[0]) | (rec_valid[1] & rec_last[1]);
    beat_in.valid = rec_valid;
    beat_in.rec   = rec;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + BeatCountW'(issue & (mode_q == PassFinal)) -
                    BeatCountW'(|rec_valid);
    end
  end

  gd_fifo #(
    .WIDTH($bits(beat_t)),
    .DEPTH(BeatDepth)
  ) u_beats (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (beat_push),
    .in_ready_o (beat_in_ready),
    .in_data_i  (beat_in),
    .out_valid_o(beat_valid),
    .out_ready_i(beat_ready),
    .out_data_o (beat_out),
    .count_o    (beat_count)
  );

  // Drive the beat to its port
  assign beat_ready = |(grant_rec_ready_i & beat_select);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_out
    logic selected;

    assign beat_select[p]       = beat_out.port == port_t'(p);
    assign selected             = beat_valid & beat_select[p];
    assign grant_rec_o[p]       = beat_out.rec;
    assign grant_rec_valid_o[p] = beat_out.valid & {2{selected}};
    assign grant_job_last_o[p]  = selected & beat_out.last;
    assign grant_summary_o[p]   = summary;

    always_comb begin
      port_evt_o[p]            = '0;
      port_evt_o[p].overcommit = overcommit_pulse_q & port_select[p];
    end
  end

  // Stage enables follow valid data in each pipeline and in the shared scan and level units
  for (genvar h = 0; h < 2; h++) begin : g_enable
    assign stage_enable[h] = gather_busy[h] | pass_busy[h] | hist_busy[h] | scan_busy | level_busy |
                             budget_busy;
  end

  `GD_ASSERT_KNOWN(a_stage_enable_known, stage_enable, clk_i, rst_ni)

  // Parameter checks
  `GD_ASSERT_PARAM(a_ports_param, NUM_PORTS >= 1 && NUM_PORTS <= MaxPorts)
  `GD_ASSERT_PARAM(
    a_allocs_param,
    NUM_ALLOCS >= 8 && NUM_ALLOCS <= MaxAllocs && (NUM_ALLOCS & (NUM_ALLOCS - 1)) == 0)

  // Handshake checks
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check_port
    logic beat_offered;

    assign beat_offered = (|grant_rec_valid_o[p]) | grant_job_last_o[p];

    `GD_ASSERT_STABLE_HS(a_grant_stable, beat_offered, grant_rec_ready_i[p], {
                         grant_rec_o[p], grant_rec_valid_o[p], grant_job_last_o[p]}, clk_i, rst_ni)
    `GD_ASSERT_KNOWN(a_ready_known, grant_rec_ready_i[p], clk_i, rst_ni)
    `GD_ASSERT_KNOWN(a_item_valid_known, gather_item_valid_i[p], clk_i, rst_ni)
    `GD_ASSERT(a_items_in_gather,
               (|gather_item_valid_i[p]) |-> (state_q == StGather) && (port_q == port_t'(p)), clk_i,
               rst_ni)
    `GD_ASSERT(a_start_when_ready, gather_start_o[p] |-> gather_ready_i[p], clk_i, rst_ni)
    `GD_ASSERT(a_job_in_cycle, late_check[p] |=> !job_waiting_q[p], clk_i, rst_ni)
    `GD_ASSERT(a_start_in_cycle, gather_start_o[p] |-> job_waiting_q[p] && !late_check[p], clk_i,
               rst_ni)
    `GD_ASSERT(a_post_after_end, post[p] |-> !job_waiting_q[p], clk_i, rst_ni)
    `GD_ASSERT(a_late_once,
               port_late[p] |-> $onehot(
                 {
                   post[p],
                   job_queued[p],
                   (port_q == port_t'(p)) && ((state_q == StWait) ||
                                            ((state_q == StGather) && start_q))
                 }
               ),
               clk_i, rst_ni)
    `GD_COVER(c_job_late, port_late[p], clk_i, rst_ni)
    `GD_ASSERT_KNOWN(a_boundary_known, frame_evt_i[p].boundary, clk_i, rst_ni)
    for (genvar h = 0; h < 2; h++) begin : g_check_lane
      `GD_ASSERT_STABLE_HS(a_item_stable, gather_item_valid_i[p][h], gather_item_ready_o[p][h],
                           gather_item_i[p][h], clk_i, rst_ni)
    end
  end
  `GD_ASSERT(a_done_once, (state_q == StGather) |-> !(|(gather_done_i[port_q] & done_seen_q)),
             clk_i, rst_ni)
  `GD_ASSERT(a_no_item_after_done,
             (state_q == StGather) |-> !(|(gather_item_valid_i[port_q] & done_seen_q)), clk_i,
             rst_ni)

  // Beat buffer checks
  `GD_ASSERT(a_beat_room, beat_push |-> beat_in_ready, clk_i, rst_ni)
  `GD_ASSERT(a_beat_lanes_aligned, (&rec_valid) |-> (rec_last[0] == rec_last[1]), clk_i, rst_ni)
  `GD_ASSERT(a_inflight_bound, 32'(inflight_q) + 32'(beat_count) <= BeatDepth, clk_i, rst_ni)

  // Work list checks
  for (genvar h = 0; h < 2; h++) begin : g_check_list
    `GD_ASSERT(a_read_written, pass_read[h] |-> (step_q < list_count[h]), clk_i, rst_ni)
    `GD_ASSERT(a_list_bound, 32'(list_count[h]) <= ListDepth, clk_i, rst_ni)
  end

  // Fill invariants
  `GD_ASSERT(a_fill_within_capacity, fill_end |-> (fill_grant_sum <= WantSumW'(fill_cap_q)), clk_i,
             rst_ni)
  `GD_ASSERT(a_scan_alone, scan_start || scan_busy |-> !(|hist_busy) && !(|gather_hist), clk_i,
             rst_ni)
  `GD_ASSERT(a_sub_scan_found, (state_q == StSubScan) && scan_done |-> scan_found, clk_i, rst_ni)
  `GD_ASSERT(a_open_within_capacity,
             open_end |-> (fill_grant_sum <= WantSumW'(fill_cap_q)) && (open_weight_sum != '0),
             clk_i, rst_ni)
  `GD_ASSERT(a_floor_within_capacity, floor_end |-> (fill_grant_sum <= WantSumW'(fill_cap_q)),
             clk_i, rst_ni)
  `GD_ASSERT(a_requests_in_pass,
             (|request) |-> (mode_q == PassOpen) || (mode_q == PassFloor) || budget_deal, clk_i,
             rst_ni)
  `GD_ASSERT(a_grant_after_budget,
             ((state_q == StGrant) || (state_q == StFinal)) && !all_fit_q |-> budget_ready, clk_i,
             rst_ni)
  `GD_ASSERT(a_level_below_cap, level_start |-> (level_want <= fill_cap_q), clk_i, rst_ni)
  `GD_ASSERT(a_summary_on_last,
             (|grant_job_last_o) |-> (state_q == StFlush) || (state_q == StFinal), clk_i, rst_ni)

endmodule
