// Quiet window placement

`include "gd_assert.svh"

module gd_qwin_place
  import gd_pkg::*;
#(
  parameter int unsigned NUM_ONUS = 256
) (
  input logic       clk_i,
  input logic       rst_ni,
  input port_cfg_t  port_cfg_i,
  input frame_evt_t frame_evt_i,

  // Calendar region and due slots
  input dyn_starts_t cal_start_i,
  input logic        cal_ready_i,
  input cal_due_t    cal_due_i,

  // Report plan
  output dyn_starts_t plan_start_o,
  output logic        plan_ready_o,
  input  dyn_starts_t rep_end_i,
  input  logic        rep_ready_i,

  input logic [NUM_ONUS-1:0] onu_awake_i,
  input logic                commit_pending_i,
  input logic                frame_pending_i,

  // ONUs with a used entry in the active calendar
  input logic [NUM_ONUS-1:0] cal_onus_i,
  input logic                cal_onus_valid_i,

  // Head of the ranging queue
  input  logic head_valid_i,
  input  onu_t head_onu_i,
  output logic head_pop_o,
  output logic head_busy_o,

  // Regions and windows of the cycle
  output dyn_starts_t rep_start_o,
  output dyn_starts_t dyn_start_o,
  output logic        dyn_ready_o,
  output logic        place_done_o,
  output win_plan_t   win_plan_o,
  output logic        win_spill_o,

  // ONU of the cycle's ranging window
  output logic ranged_o,
  output onu_t ranged_onu_o,

  output logic evt_open_o,
  output logic evt_moved_o,
  output logic evt_skip_o,
  output logic evt_refused_o
);

  localparam int unsigned OnuIdxW = $clog2(NUM_ONUS);
  localparam int unsigned Frames = MaxCycleFrames;
  localparam int unsigned FrameIdxW = $clog2(MaxCycleFrames);
  localparam int unsigned ResidueW = $clog2(CalDueResidues);
  localparam int unsigned PrepStages = 3;
  localparam int unsigned EndW = WordW + 1;

  typedef logic [FrameIdxW-1:0] frame_idx_t;
  typedef logic [EndW-1:0] end_words_t;

  typedef enum logic [2:0] {
    PlaceIdle     = 3'd0,
    PlaceWait     = 3'd1,
    PlaceCount    = 3'd2,
    PlacePrep     = 3'd3,
    PlaceDiscover = 3'd4,
    PlaceRange    = 3'd5
  } place_state_e;

  // Count the FEC codewords of the window grant, ceil(words / 54) for up to 255 words
  logic [2:0] codewords;

  always_comb begin
    codewords = '0;
    for (int c = 0; c < 5; c++) begin
      if (32'(port_cfg_i.window_words) > c * FecData) begin
        codewords = codewords + 1'b1;
      end
    end
  end

  // Window length, the window grant's burst in profile 0 at least
  logic   [WordW:0] grant_parity;
  logic   [WordW:0] grant_wire;
  logic   [WordW:0] grant_slot;
  words_t           overhead0;
  words_t           window_len;

  assign grant_parity = (WordW + 1)'(codewords) * (WordW + 1)'(FecParity);
  assign grant_wire   = (WordW + 1)'(port_cfg_i.window_words) +
                        (port_cfg_i.profile[0].fec ? grant_parity : '0);
  assign overhead0  = words_t'(port_cfg_i.profile[0].guard) +
                      words_t'(port_cfg_i.profile[0].preamble);
  assign grant_slot = (WordW + 1)'(overhead0) + grant_wire;
  assign window_len = (32'(port_cfg_i.window_len) > 32'(grant_slot)) ?
                      port_cfg_i.window_len : words_t'(grant_slot);

  // Settings of the cycle, taken once the report plan is known
  place_state_e       state_q;
  logic               commit_sample_q;
  logic               request_hold_q;
  frame_t             first_frame_q;
  logic         [2:0] frames_q;
  words_t             frame_len_q;
  words_t             window_len_q;
  words_t             overhead_q;
  words_t             grant_slot_q;
  logic         [7:0] grant_words_q;
  logic               windows_on_q;
  words_t             period_q;
  logic               take;
  logic         [1:0] prep_q;
  frame_idx_t         due_frame;
  logic               place;
  logic               skip;

  assign take = (state_q == PlaceWait) && rep_ready_i;

  // Sample the commit and frame number requests in the cycle after the boundary. Either
  // one keeps the windows of this cycle out of the next, so that the request is taken there.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_sample_q <= 1'b0;
      request_hold_q  <= 1'b0;
    end else begin
      commit_sample_q <= frame_evt_i.snapshot && frame_evt_i.boundary;
      if (commit_sample_q) begin
        request_hold_q <= commit_pending_i | frame_pending_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_frame_q <= '0;
      frames_q      <= 3'd1;
      frame_len_q   <= '0;
      window_len_q  <= '0;
      overhead_q    <= '0;
      grant_slot_q  <= '0;
      grant_words_q <= '0;
      windows_on_q  <= 1'b0;
      period_q      <= '0;
    end else begin
      if (frame_evt_i.snapshot && frame_evt_i.boundary) begin
        first_frame_q <= frame_evt_i.map_frame;
      end
      if (take) begin
        frames_q      <= cycle_frames(port_cfg_i.cycle_len);
        frame_len_q   <= frame_words(port_cfg_i.rate);
        window_len_q  <= window_len;
        overhead_q    <= overhead0;
        grant_slot_q  <= words_t'(grant_slot);
        grant_words_q <= port_cfg_i.window_words;
        windows_on_q  <= (port_cfg_i.rate != RateOff) && (port_cfg_i.window_len != '0);
        period_q      <= port_cfg_i.discovery_period;
      end
    end
  end

  // Count down to the discovery windows, one frame of the cycle a cycle
  logic   [       2:0] count_k_q;
  words_t              countdown_q;
  logic                discover_on;
  logic   [Frames-1:0] discover_due_q;

  assign discover_on = windows_on_q && (period_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      countdown_q    <= '0;
      count_k_q      <= '0;
      discover_due_q <= '0;
    end else if (take) begin
      count_k_q      <= '0;
      discover_due_q <= '0;
      if ((port_cfg_i.rate == RateOff) || (port_cfg_i.window_len == '0) ||
          (port_cfg_i.discovery_period == '0)) begin
        countdown_q <= '0;
      end else if (countdown_q >= port_cfg_i.discovery_period) begin
        countdown_q <= port_cfg_i.discovery_period - 1'b1;
      end
    end else if (state_q == PlaceCount) begin
      count_k_q <= count_k_q + 1'b1;
      if (discover_on) begin
        discover_due_q[frame_idx_t'(count_k_q)] <= (countdown_q == '0);
        countdown_q <= (countdown_q == '0) ? period_q - 1'b1 : countdown_q - 1'b1;
      end
    end else if (state_q == PlaceDiscover && (place || skip)) begin
      discover_due_q[due_frame] <= 1'b0;
    end
  end

  // Plan starts, frame 0 after a window of the last cycle
  logic   spill_q;
  words_t spill_words_q;

  always_comb begin
    plan_start_o = cal_start_i;
    if (spill_q && (spill_words_q > cal_start_i[0])) begin
      plan_start_o[0] = spill_words_q;
    end
  end

  assign plan_ready_o = cal_ready_i;
  assign win_spill_o  = spill_q;

  // Judge every frame as a window start in three stages. A placed window never changes the
  // plan, so the search only has to find the free frames.
  words_t     [Frames-1:0] w_q;
  end_words_t [Frames-1:0] end_q;
  words_t     [Frames-1:0] planned_q;
  words_t     [Frames-1:0] due_next_q;
  words_t     [Frames-1:0] spill_words;
  logic       [Frames-1:0] fit_q;
  logic       [Frames-1:0] grant_end_ok_q;
  words_t     [Frames-1:0] over_q;
  logic       [Frames-1:0] due_clear_q;
  words_t     [Frames-1:0] next_start_q;
  words_t     [Frames-1:0] next_end_q;
  logic       [Frames-1:0] spill_ok_q;
  logic                    prep;

  assign prep = (state_q == PlacePrep);

  for (genvar k = 0; k < Frames; k++) begin : g_judge
    logic       [ResidueW-1:0] residue;
    end_words_t                next_end;
    logic                      next_fits;

    assign residue        = ResidueW'(first_frame_q + frame_t'(k + 1));
    assign spill_words[k] = words_t'(end_q[k] - end_words_t'(frame_len_q));

    // Check the next frame, in this cycle or the next one
    if (k + 1 < Frames) begin : g_next
      assign next_end = end_words_t'(next_start_q[k]) + end_words_t'(planned_q[k+1]);
      assign next_fits = (3'(k + 1) < frames_q) ? (next_end <= end_words_t'(frame_len_q)) :
                                                  ((over_q[k] <= frame_len_q) && !request_hold_q);
    end else begin : g_last
      logic unused_end;

      assign next_end   = '0;
      assign unused_end = next_end[WordW];
      assign next_fits  = (over_q[k] <= frame_len_q) && !request_hold_q;
    end

    always_ff @(posedge clk_i) begin
      if (prep) begin
        w_q[k] <= rep_end_i[k];
        end_q[k] <= end_words_t'(rep_end_i[k]) + end_words_t'(window_len_q);
        planned_q[k] <= rep_end_i[k] - plan_start_o[k];
        due_next_q[k] <= cal_due_i[residue];

        // Keep the window grant inside its own frame
        grant_end_ok_q[k] <= (end_words_t'(rep_end_i[k]) + end_words_t'(grant_slot_q) <=
                              end_words_t'(frame_len_q));

        fit_q[k] <= (end_q[k] <= end_words_t'(frame_len_q));
        over_q[k] <= spill_words[k];
        due_clear_q[k]  <= (end_q[k] > end_words_t'(frame_len_q)) &&
                           (spill_words[k] <= due_next_q[k]) && grant_end_ok_q[k];
        next_start_q[k] <= (spill_words[k] > cal_start_i[0]) ? spill_words[k] : cal_start_i[0];

        next_end_q[k] <= words_t'(next_end);
        spill_ok_q[k] <= due_clear_q[k] && next_fits;
      end
    end
  end

  // Search the frames of one window, one candidate a cycle
  logic                    search_q;
  frame_idx_t              cand_q;
  frame_idx_t              cand;
  frame_idx_t              cand_next;
  logic                    cand_last;
  logic       [Frames-1:0] start_taken_q;
  logic       [Frames-1:0] covered_q;
  logic                    cand_free;
  logic                    next_free;
  logic                    cand_fits;
  logic                    cand_ok;
  logic                    searching;
  logic                    discover_any;
  logic                    range_due;
  logic                    head_asleep;
  logic                    head_calendar;
  logic                    head_judged;

  always_comb begin
    due_frame = '0;
    for (int k = Frames - 1; k >= 0; k--) begin
      if (discover_due_q[k]) begin
        due_frame = frame_idx_t'(k);
      end
    end
  end

  assign discover_any = (discover_due_q != '0);
  assign range_due = windows_on_q && head_valid_i;
  assign head_asleep = !onu_awake_i[OnuIdxW'(head_onu_i)];

  // Refuse a head whose ONU holds calendar entries ahead of the sleep check
  assign head_calendar = cal_onus_i[OnuIdxW'(head_onu_i)];
  assign head_judged = (state_q == PlaceRange) && range_due;
  assign searching     = ((state_q == PlaceDiscover) && discover_any) ||
                         (head_judged && !head_calendar && !head_asleep);

  assign cand = search_q ? cand_q : ((state_q == PlaceDiscover) ? due_frame : '0);
  assign cand_next = cand + 1'b1;
  assign cand_last = (3'(cand) + 3'd1 >= frames_q);
  assign cand_free = !start_taken_q[cand] && !covered_q[cand];
  assign next_free = cand_last || (!start_taken_q[cand_next] && !covered_q[cand_next]);
  assign cand_fits = fit_q[cand] || (spill_ok_q[cand] && next_free);
  assign cand_ok = cand_free && cand_fits;
  assign place = searching && cand_ok;
  assign skip = searching && !cand_ok && cand_last;

  // Step the placement
  logic   ready_q;
  logic   done_q;
  logic   spill_new_q;
  words_t spill_new_words_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= PlaceIdle;
      prep_q        <= '0;
      search_q      <= 1'b0;
      cand_q        <= '0;
      ready_q       <= 1'b0;
      done_q        <= 1'b0;
      spill_q       <= 1'b0;
      spill_words_q <= '0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        PlaceIdle: begin
        end
        PlaceWait: begin
          if (rep_ready_i) begin
            state_q <= PlaceCount;
          end
        end
        PlaceCount: begin
          if (count_k_q + 3'd1 >= frames_q) begin
            state_q <= PlacePrep;
            prep_q  <= '0;
          end
        end
        PlacePrep: begin
          prep_q <= prep_q + 1'b1;
          if (32'(prep_q) == PrepStages - 1) begin
            state_q <= PlaceDiscover;
          end
        end
        PlaceDiscover: begin
          search_q <= searching && !place && !skip;
          cand_q   <= cand_next;
          if (!discover_any) begin
            state_q <= PlaceRange;
          end
        end
        PlaceRange: begin
          search_q <= searching && !place && !skip;
          cand_q   <= cand_next;
          if (!searching || place || skip) begin
            state_q <= PlaceIdle;
            ready_q <= 1'b1;
            done_q <= 1'b1;
            spill_q <= spill_new_q || (place && !fit_q[cand] && cand_last);
            spill_words_q <= (place && !fit_q[cand] && cand_last) ? over_q[cand] :
                                                                   spill_new_words_q;
          end
        end
        default: state_q <= PlaceIdle;
      endcase
      if (frame_evt_i.snapshot && frame_evt_i.boundary) begin
        state_q  <= PlaceWait;
        ready_q  <= 1'b0;
        search_q <= 1'b0;
      end
    end
  end

  // Lay the regions and the windows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rep_start_o       <= '0;
      dyn_start_o       <= '0;
      win_plan_o        <= '0;
      start_taken_q     <= '0;
      covered_q         <= '0;
      spill_new_q       <= 1'b0;
      spill_new_words_q <= '0;
    end else if (take) begin
      rep_start_o       <= plan_start_o;
      dyn_start_o       <= rep_end_i;
      win_plan_o        <= '0;
      start_taken_q     <= '0;
      covered_q         <= '0;
      covered_q[0]      <= spill_q;
      spill_new_q       <= 1'b0;
      spill_new_words_q <= '0;
    end else if (place) begin
      start_taken_q[cand]        <= 1'b1;
      win_plan_o[cand].present   <= 1'b1;
      win_plan_o[cand].discovery <= (state_q == PlaceDiscover);
      win_plan_o[cand].onu       <= (state_q == PlaceDiscover) ? '1 : head_onu_i;
      win_plan_o[cand].start     <= w_q[cand] + overhead_q;
      win_plan_o[cand].size      <= words_t'(grant_words_q);
      dyn_start_o[cand]          <= fit_q[cand] ? words_t'(end_q[cand]) : frame_len_q;
      if (!fit_q[cand] && !cand_last) begin
        covered_q[cand_next]   <= 1'b1;
        rep_start_o[cand_next] <= next_start_q[cand];
        dyn_start_o[cand_next] <= next_end_q[cand];
      end
      if (!fit_q[cand] && cand_last) begin
        spill_new_q       <= 1'b1;
        spill_new_words_q <= over_q[cand];
      end
    end
  end

  // Take the ranging head off the queue when it is placed, refused or asleep
  assign head_pop_o = head_judged && (head_calendar || head_asleep || place);

  // Flag the placement that will judge the head, from the cycle after the boundary. A port whose
  // windows cannot open keeps its queue, so its placement is not waited for.
  assign head_busy_o = (state_q inside {PlaceCount, PlacePrep, PlaceDiscover, PlaceRange}) ||
                       ((state_q == PlaceWait) && (port_cfg_i.rate != RateOff) &&
                        (port_cfg_i.window_len != '0));

  // Keep the ranged ONU of the cycle for the gather and the assembly
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ranged_o     <= 1'b0;
      ranged_onu_o <= '0;
    end else if (take) begin
      ranged_o <= 1'b0;
    end else if ((state_q == PlaceRange) && place) begin
      ranged_o     <= 1'b1;
      ranged_onu_o <= head_onu_i;
    end
  end

  assign dyn_ready_o  = ready_q && !(frame_evt_i.snapshot && frame_evt_i.boundary);

  // Mark the end of the placement in the first cycle of its regions
  assign place_done_o = done_q && !(frame_evt_i.snapshot && frame_evt_i.boundary);

  // Events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_open_o  <= 1'b0;
      evt_moved_o <= 1'b0;
      evt_skip_o  <= 1'b0;
    end else begin
      evt_open_o  <= place;
      evt_moved_o <= place && (cand != ((state_q == PlaceDiscover) ? due_frame : '0));
      evt_skip_o  <= skip || (head_judged && !head_calendar && head_asleep);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_refused_o <= 1'b0;
    end else begin
      evt_refused_o <= head_judged && head_calendar;
    end
  end

  // Unused inputs
  logic unused_inputs;

  assign unused_inputs = ^{port_cfg_i.snapshot_offset, port_cfg_i.poll_interval_log2,
                           port_cfg_i.poll_size, port_cfg_i.stale_limit, port_cfg_i.report_words,
                           port_cfg_i.sync_tolerance, port_cfg_i.nominal_period,
                           frame_evt_i.frame_start, frame_evt_i.deadline, frame_evt_i.epoch,
                           frame_evt_i.cycle_count, next_end_q[Frames-1], planned_q[0],
                           cal_start_i[Frames-1:1]};

  // Window checks
  `GD_ASSERT(a_one_start, place |-> !start_taken_q[cand], clk_i, rst_ni)
  `GD_ASSERT(a_not_covered, place |-> !covered_q[cand], clk_i, rst_ni)
  `GD_ASSERT(a_start_in_cycle, place |-> (3'(cand) < frames_q), clk_i, rst_ni)
  `GD_ASSERT(a_plan_order, prep |-> (rep_end_i[0] >= plan_start_o[0]), clk_i, rst_ni)
  `GD_ASSERT(a_plan_held, (state_q inside {PlacePrep, PlaceDiscover, PlaceRange}) |-> rep_ready_i,
             clk_i, rst_ni)
  `GD_ASSERT(a_head_judged_after_copy, head_judged |-> cal_onus_valid_i, clk_i, rst_ni)
  `GD_ASSERT(a_ranged_not_calendar, place && (state_q == PlaceRange) |-> !head_calendar, clk_i,
             rst_ni)
  `GD_ASSERT(a_refused_or_skipped, !(evt_refused_o && evt_skip_o), clk_i, rst_ni)
  `GD_ASSERT(a_hold_no_spill, place && cand_last && !fit_q[cand] |-> !request_hold_q, clk_i, rst_ni)
  `GD_ASSERT(
    a_boundary_idle,
    frame_evt_i.snapshot && frame_evt_i.boundary |-> (state_q inside {PlaceIdle, PlaceWait}),
    clk_i, rst_ni)
  `GD_ASSERT(a_place_before_boundary, frame_evt_i.snapshot && frame_evt_i.boundary |-> !done_q,
             clk_i, rst_ni)
  `GD_ASSERT(a_place_done_rise, place_done_o |-> dyn_ready_o && !$past(dyn_ready_o), clk_i, rst_ni)

  // Region checks
  for (genvar k = 0; k < Frames; k++) begin : g_region_checks
    `GD_ASSERT(a_dyn_in_frame, dyn_ready_o && windows_on_q |-> (dyn_start_o[k] <= frame_len_q),
               clk_i, rst_ni)
    `GD_ASSERT(a_rep_before_dyn, dyn_ready_o |-> (rep_start_o[k] <= dyn_start_o[k]), clk_i, rst_ni)
  end
  `GD_ASSERT(a_dyn_stable, dyn_ready_o && $past(dyn_ready_o) |-> $stable(dyn_start_o), clk_i,
             rst_ni)
  `GD_ASSERT(a_rep_stable, dyn_ready_o && $past(dyn_ready_o) |-> $stable(rep_start_o), clk_i,
             rst_ni)
  `GD_ASSERT(a_plan_stable, dyn_ready_o && $past(dyn_ready_o) |-> $stable(win_plan_o), clk_i,
             rst_ni)
  `GD_ASSERT_KNOWN_IF(a_cal_known, {cal_start_i, cal_due_i}, prep, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_rep_known, rep_end_i, prep, clk_i, rst_ni)

  // Outcomes
  `GD_COVER(c_spill_in_cycle, place && !fit_q[cand] && !cand_last, clk_i, rst_ni)
  `GD_COVER(c_spill_next_cycle, place && !fit_q[cand] && cand_last, clk_i, rst_ni)
  `GD_COVER(c_moved, place && search_q, clk_i, rst_ni)
  `GD_COVER(c_skip, skip, clk_i, rst_ni)

endmodule
