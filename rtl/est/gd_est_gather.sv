// Gather lane of one half

`include "gd_assert.svh"

module gd_est_gather
  import gd_pkg::*;
  import gd_est_pkg::*;
#(
  parameter int unsigned NUM_ONUS = 256,
  parameter int unsigned NUM_ALLOCS = 1024,
  parameter int unsigned EPOCH_BITS = EpochW,
  parameter int unsigned LANE = 0,
  localparam int unsigned Half = NUM_ALLOCS / 2,
  localparam int unsigned PosW = $clog2(Half),
  localparam int unsigned OnuIdxW = $clog2(NUM_ONUS)
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        start_i,
  input  logic         [    PosW-1:0] rot_i,
  input  epoch_t                      job_epoch_i,
  input  rec_frame_t                  job_frame_i,
  input  logic         [         3:0] stale_limit_i,
  input  cycle_len_e                  cycle_len_i,
  input  logic         [         7:0] poll_size_i,
  input  logic                        apply_inflight_i,
  input  logic         [    Half-1:0] bits_i,
  input  logic                        set_i,
  input  logic         [    PosW-1:0] set_pos_i,
  output logic                        clear_o,
  output logic                        park_o,
  output logic         [ OnuIdxW-1:0] park_onu_o,
  output logic         [    PosW-1:0] clear_pos_o,
  input  logic         [NUM_ONUS-1:0] onu_valid_i,
  input  logic         [NUM_ONUS-1:0] onu_gather_i,
  input  logic                        ranged_i,
  input  onu_t                        ranged_onu_i,
  input  profile_idx_t [NUM_ONUS-1:0] onu_profile_i,
  output logic                        read_o,
  output logic         [    PosW-1:0] read_pos_o,
  input  est_entry_t                  rdata_i,
  output logic                        busy_o,
  output logic                        active_o,
  output gather_item_t                item_o,
  output logic                        item_valid_o,
  input  logic                        item_ready_i,
  output logic                        done_o
);

  localparam int unsigned Stages = 5;
  localparam epoch_t EpochMask = epoch_mask(EPOCH_BITS);
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned StageCountW = $clog2(Stages + 1);

  // Stage indices: G1 holds the read in flight, G2 the captured entry, G5 the demand
  localparam int unsigned G1 = 0;
  localparam int unsigned G2 = 1;
  localparam int unsigned G3 = 2;
  localparam int unsigned G5 = 4;

  lane_state_e                   state_q;
  lane_state_e                   state_d;

  logic                          walk_start;
  logic                          walk_valid;
  logic        [       PosW-1:0] walk_pos;
  logic                          walk_busy;
  logic                          take;
  logic        [ FifoCountW-1:0] fifo_count;
  logic        [StageCountW-1:0] stage_count;
  logic                          pipe_empty;

  logic        [     Stages-1:0] stage_valid_q;
  logic        [     Stages-1:0] stage_touched_q;
  logic        [       PosW-1:0] stage_pos_q     [Stages];

  // Lane sequence: wait for the updates in flight on this half, walk, then empty the pipeline
  assign walk_start = (state_q == LaneDrain) && !apply_inflight_i;
  assign pipe_empty = (stage_valid_q == '0);

  always_comb begin
    state_d = state_q;
    done_o  = 1'b0;
    unique case (state_q)
      LaneIdle: begin
        if (start_i) begin
          state_d = LaneDrain;
        end
      end
      LaneDrain: begin
        if (walk_start) begin
          state_d = LaneRun;
        end
      end
      LaneRun: begin
        if (!walk_busy) begin
          state_d = LaneFlush;
        end
      end
      LaneFlush: begin
        if (pipe_empty && (fifo_count == '0)) begin
          state_d = LaneIdle;
          done_o  = 1'b1;
        end
      end
      default: begin
        state_d = LaneIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LaneIdle;
    end else begin
      state_q <= state_d;
    end
  end

  assign busy_o   = (state_q == LaneDrain) || (state_q == LaneRun);
  assign active_o = (state_q != LaneIdle);

  // Walk the set bits from the rotation start
  gd_est_bitmap #(
    .WIDTH(Half)
  ) u_bitmap (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .bits_i     (bits_i),
    .start_i    (walk_start),
    .start_pos_i(rot_i),
    .take_i     (take),
    .valid_o    (walk_valid),
    .pos_o      (walk_pos),
    .busy_o     (walk_busy)
  );

  // Read while the item queue has room for every read in flight
  always_comb begin
    stage_count = '0;
    for (int s = 0; s < Stages; s++) begin
      stage_count = stage_count + StageCountW'(stage_valid_q[s]);
    end
  end

  assign take       = (state_q == LaneRun) && walk_valid &&
                      (32'(fifo_count) + 32'(stage_count) < FifoDepth);
  assign read_o = take;
  assign read_pos_o = walk_pos;

  // Track the positions in flight and mark those whose bit was set after the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q   <= '0;
      stage_touched_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[Stages-2:0], take};
      stage_touched_q[G1] <= 1'b0;
      for (int s = 1; s < Stages; s++) begin
        stage_touched_q[s] <= stage_touched_q[s-1] || (set_i && (set_pos_i == stage_pos_q[s-1]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    stage_pos_q[G1] <= walk_pos;
    for (int s = 1; s < Stages; s++) begin
      stage_pos_q[s] <= stage_pos_q[s-1];
    end
  end

  // G2: capture the entry and the copy that the job reads
  sla_entry_t                  sla_q;
  gen_t                        gen_q;
  recip_t                      recip_q;
  est_demand_t                 read_copy_q;
  est_demand_t                 live_copy_q;
  words_t      [HistSlots-1:0] hist_q;
  rec_frame_t                  hist_last_q;
  credit_t                     credit_q;
  logic                        poll_pending_q;

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[G1]) begin
      sla_q <= rdata_i.sla;
      gen_q <= rdata_i.gen;
      recip_q <= rdata_i.recip;
      read_copy_q    <= (((rdata_i.snap_epoch ^ job_epoch_i) & EpochMask) == '0) ? rdata_i.snap :
                        rdata_i.live;
      live_copy_q <= rdata_i.live;
      hist_q <= rdata_i.hist;
      hist_last_q <= rdata_i.hist_last;
      credit_q <= rdata_i.credit;
      poll_pending_q <= rdata_i.poll_pending;
    end
  end

  // Demand of both copies, ready in G5
  wire_words_t read_demand;
  wire_words_t live_demand;
  logic        live_ahead;

  gd_est_demand u_demand (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .read_copy_i  (read_copy_q),
    .live_copy_i  (live_copy_q),
    .est_mode_i   (sla_q.est_mode),
    .hist_i       (hist_q),
    .hist_last_i  (hist_last_q),
    .frame_i      (job_frame_i),
    .stale_limit_i(stale_limit_i),
    .cycle_len_i  (cycle_len_i),
    .read_demand_o(read_demand),
    .live_demand_o(live_demand),
    .live_ahead_o (live_ahead)
  );

  // Leave out the ranged ONU without clearing or parking its entries
  logic onu_ranged;

  assign onu_ranged = ranged_i && (sla_q.onu == ranged_onu_i);

  // G2 to G3: look up the ONU and carry the SLA fields
  gather_side_t side_d;
  gather_side_t side_q [G3:G5];

  always_comb begin
    logic onu_in_range;

    onu_in_range         = ((32'(sla_q.onu) >> OnuIdxW) == 0);
    side_d.gen           = gen_q;
    side_d.onu           = sla_q.onu;
    side_d.profile       = onu_profile_i[sla_q.onu[OnuIdxW-1:0]];
    side_d.fixed         = sla_q.fixed;
    side_d.assured       = sla_q.assured;
    side_d.maximum       = sla_q.maximum;
    side_d.fixed_assured = {1'b0, sla_q.fixed} + {1'b0, sla_q.assured};
    side_d.elig          = sla_q.elig;
    side_d.weight        = sla_q.weight;
    side_d.recip         = recip_q;
    side_d.credit        = credit_q;
    side_d.poll_pending  = poll_pending_q;
    side_d.dynamic       = sla_q.valid && (sla_q.timing == TimingDynamic);
    side_d.onu_valid     = onu_in_range && onu_valid_i[sla_q.onu[OnuIdxW-1:0]] && !onu_ranged;
    side_d.onu_awake     = !onu_in_range || onu_gather_i[sla_q.onu[OnuIdxW-1:0]];
  end

  always_ff @(posedge clk_i) begin
    side_q[G3] <= side_d;
    for (int s = G3 + 1; s <= G5; s++) begin
      side_q[s] <= side_q[s-1];
    end
  end

  // Unused entry fields
  logic unused_entry;

  assign unused_entry = ^{sla_q.alloc_id, rdata_i.last_grant_epoch};

  // G5: grant parts, work item and bit clear
  gather_side_t side;
  logic         part_fixed;
  logic         part_assured;
  logic         part_fill;
  logic         part_poll;
  logic         work;
  logic         idle_entry;
  gather_item_t item;

  assign side = side_q[G5];

  assign part_fixed = (side.fixed != '0);
  assign part_assured = (side.assured != '0) && (read_demand > WireW'(side.fixed));
  assign part_fill    = (side.elig != EligNone) && (read_demand > side.fixed_assured) &&
                        ({1'b0, side.maximum} > side.fixed_assured);
  assign part_poll = side.poll_pending && (poll_size_i != '0) && (side.maximum != '0);
  assign work         = side.dynamic && side.onu_valid && side.onu_awake &&
                        (part_fixed || part_assured || part_fill || part_poll);

  // An entry that is not valid and dynamic becomes so only through a commit copy, which sets its
  // bit again. Any other entry keeps its bit while it has fixed words, demand in either copy or a
  // pending poll, whatever its ONU, so that an ONU copy needs no bitmap update. A live report
  // ahead of the job's frame counts again in a later frame without any set, so it keeps the bit.
  assign idle_entry = !side.dynamic ||
                      ((side.fixed == '0) && (read_demand == '0) && (live_demand == '0) &&
                       !side.poll_pending && !live_ahead);

  // Park the other entries of a sleeping ONU instead of clearing them, so that later walks pass
  // them until an ONU of the port wakes and the parked bits return
  assign clear_o = stage_valid_q[G5] && !stage_touched_q[G5] && (idle_entry || !side.onu_awake);
  assign park_o = clear_o && !idle_entry;
  assign clear_pos_o = stage_pos_q[G5];
  assign park_onu_o = side.onu[OnuIdxW-1:0];

  always_comb begin
    item.index        = alloc_idx_t'({stage_pos_q[G5], LANE[0]});
    item.gen          = side.gen;
    item.onu          = side.onu;
    item.profile      = side.profile;
    item.fixed        = side.fixed;
    item.assured      = side.assured;
    item.maximum      = side.maximum;
    item.elig         = side.elig;
    item.weight       = side.weight;
    item.recip        = side.recip;
    item.demand       = read_demand;
    item.credit       = side.credit;
    item.poll_pending = side.poll_pending;
  end

  // Queue the work items for the allocator
  logic push;
  logic push_ready;

  assign push = stage_valid_q[G5] && work;

  gd_fifo #(
    .WIDTH($bits(gather_item_t)),
    .DEPTH(FifoDepth)
  ) u_items (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (push),
    .in_ready_o (push_ready),
    .in_data_i  (item),
    .out_valid_o(item_valid_o),
    .out_ready_i(item_ready_i),
    .out_data_o (item_o),
    .count_o    (fifo_count)
  );

  // Lane checks
  `GD_ASSERT(a_push_room, push |-> push_ready, clk_i, rst_ni)
  `GD_ASSERT(a_park_asleep, park_o |-> !side.onu_awake && !work, clk_i, rst_ni)
  `GD_ASSERT(a_ahead_kept, clear_o && live_ahead && side.dynamic |-> park_o, clk_i, rst_ni)
  `GD_ASSERT(a_start_idle, start_i |-> (state_q == LaneIdle), clk_i, rst_ni)
  `GD_ASSERT(a_no_set_on_read, read_o |-> !set_i, clk_i, rst_ni)
  `GD_ASSERT(a_read_in_run, read_o |-> (state_q == LaneRun) && !apply_inflight_i, clk_i, rst_ni)
  `GD_ASSERT(a_g2_capture, stage_valid_q[G2] |-> $past(stage_valid_q[G1]), clk_i, rst_ni)
  `GD_ASSERT(a_done_empty, done_o |-> !item_valid_o && pipe_empty, clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_item_stable, item_valid_o, item_ready_i, item_o, clk_i, rst_ni)
  `GD_ASSERT(a_item_lane, item_valid_o |-> (item_o.index[0] == LANE[0]), clk_i, rst_ni)

`ifndef GD_NO_ASSERT
  // Items leave in work-list order, each position once per job
  logic            order_first_q;
  logic [PosW-1:0] order_last_q;
  logic [PosW-1:0] order_rot_q;
  logic [PosW-1:0] order_rel;

  assign order_rel = stage_pos_q[G5] - order_rot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_first_q <= 1'b1;
      order_last_q  <= '0;
      order_rot_q   <= '0;
    end else if (start_i) begin
      order_first_q <= 1'b1;
      order_rot_q   <= rot_i;
    end else if (stage_valid_q[G5]) begin
      order_first_q <= 1'b0;
      order_last_q  <= order_rel;
    end
  end

  `GD_ASSERT(a_item_order, stage_valid_q[G5] && !order_first_q |-> order_rel > order_last_q, clk_i,
             rst_ni)
`endif

endmodule
