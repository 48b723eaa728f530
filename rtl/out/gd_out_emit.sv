// Port map emission and deadline

`include "gd_assert.svh"

module gd_out_emit
  import gd_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input  logic           clk_i,
  input  logic           rst_ni,
  input  logic           init_done_i,
  input  rate_e          rate_i,
  input  logic           snapshot_i,
  input  logic           boundary_i,
  input  logic           deadline_i,
  input  frame_t         map_frame_i,
  input  logic           cycle_skipped_i,
  input  logic           job_wait_i,
  output period_t        map_end_o,
  output period_t        min_margin_o,
  input  logic           min_margin_clear_i,
  input  logic    [63:0] map_tdata_i,
  input  logic           map_tvalid_i,
  output logic           map_tready_o,
  input  logic           map_tlast_i,
  output logic    [63:0] gnt_tdata_o,
  output logic           gnt_tvalid_o,
  input  logic           gnt_tready_i,
  output logic           gnt_tlast_o,
  output logic           deadline_miss_o
);

  localparam int unsigned BeatW = 64;
  localparam int unsigned OwedDepth = 4;
  localparam period_t MarginMax = '1;
  localparam count_t MissedMax = '1;

  typedef enum logic [1:0] {
    InIdle    = 2'd0,
    InForward = 2'd1,
    InDrop    = 2'd2
  } in_state_e;

  typedef struct packed {
    frame_t frame;
    count_t grants_sent;
    logic   no_job;
    count_t maps_missed;
  } marker_t;

  typedef struct packed {
    logic             marker;
    logic             last;
    logic [BeatW-1:0] data;
  } out_beat_t;

  localparam int unsigned OutW = $bits(out_beat_t);

  // Input side
  in_state_e         state_q;
  in_state_e         state_d;
  map_header_t       header;
  desc_type_e        in_type;
  logic              rate_on;
  logic              deadline;
  logic              in_header;
  logic              header_drop;
  logic              header_send;
  logic              in_dropped;
  logic              drop_take;
  logic              dropped_q;
  logic              beat_send;
  logic              beat_drop;
  logic              want_map;
  logic              push_map;
  frame_t            cur_frame_q;
  count_t            grants_q;
  logic              unused_header;

  // Deadline side
  logic              cut;
  logic              alone;
  logic              miss_q;
  logic              post_cycle_q;

  // Owed maps, whose marker went out before their header arrived
  logic              owed_push;
  logic              owed_pop;
  logic              owed_ready;
  logic              owed_valid;
  frame_t            owed_frame;
  logic        [2:0] unused_owed_count;
  logic              owed_match;

  // Marker waiting for the output, merging later misses
  marker_t           marker_in;
  marker_t           marker_q;
  marker_t           marker_d;
  logic              marker_push;
  logic              marker_valid_q;
  logic              marker_valid_d;
  logic              push_marker;
  logic              marker_merge;
  map_trunc_t        marker_beat;

  // Output buffer
  out_beat_t         skid_in;
  out_beat_t         skid_out;
  logic              skid_valid;
  logic              skid_ready;
  logic              out_fire;
  logic              complete;

  // Completion and margin tracking
  period_t           ts_q;
  period_t           snap_ts_q;
  period_t           base_q;
  period_t           done_ts_q;
  period_t           map_end_q;
  period_t           min_margin_q;
  period_t           min_base;
  period_t           margin;
  logic              inflight_q;
  logic              inflight_old_q;
  logic              cur_pushed_q;
  logic              cur_done_q;
  logic              margin_valid;

  assign header = map_header_t'(map_tdata_i);
  assign in_type = desc_type_e'(map_tdata_i[BeatW-1-:4]);
  assign rate_on = (rate_i != RateOff);

  // Leave the header fields that the output does not check
  assign unused_header = ^{header.dtype, header.port, header.reserved, header.reserved_b};
  assign deadline = deadline_i & init_done_i;

  // Take a header, dropping the map when its deadline has passed or the port is off
  assign in_header = (state_q == InIdle) & map_tvalid_i & init_done_i;
  assign owed_match = owed_valid & (owed_frame == header.frame);
  assign owed_pop = in_header & owed_valid;
  assign header_drop = in_header & (owed_match | (~owed_valid & ~rate_on));

  // Take the marker of a map that the burst builder dropped, so that its deadline misses the map
  // without owing it. A marker of a map whose deadline has passed is dropped like its header.
  assign in_dropped = (in_type == DescMapTruncated);
  assign drop_take = in_header & in_dropped & ~owed_valid & rate_on & ~deadline & ~snapshot_i;

  // Send a header only behind the previous map and every waiting marker, and no beat of a
  // map in a deadline cycle, so that the deadline sees a settled map.
  assign header_send = in_header & ~in_dropped & ~owed_valid & rate_on & ~deadline & ~inflight_q &
                       ~marker_valid_q;
  assign beat_send = (state_q == InForward) & map_tvalid_i & ~deadline & ~marker_valid_q;
  assign beat_drop = (state_q == InDrop) & map_tvalid_i;

  assign want_map = header_send | beat_send;
  assign push_map = want_map & skid_ready;
  assign push_marker = marker_valid_q & skid_ready;
  assign map_tready_o = push_map | header_drop | beat_drop | drop_take;

  // Cut the map in flight at its deadline, or send the marker alone when it has not started
  assign cut = deadline & (state_q == InForward);
  assign alone = deadline & (state_q != InForward) & ~cur_pushed_q & rate_on;

  // Note the cycle after a boundary, in which the allocator posts the new job. A deadline then
  // finds that job not yet counted as waiting on job_wait_i.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_cycle_q <= 1'b0;
    end else begin
      post_cycle_q <= boundary_i;
    end
  end

  // Owe the framer nothing more for a map of a cycle without a job, which never comes
  assign marker_push = cut | alone;
  assign owed_push   = alone & ~cycle_skipped_i & ~dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= 1'b0;
    end else if (snapshot_i) begin
      dropped_q <= 1'b0;
    end else if (drop_take) begin
      dropped_q <= 1'b1;
    end
  end

  always_comb begin
    marker_in             = '0;
    marker_in.maps_missed = count_t'(1);
    if (cut) begin
      marker_in.frame       = cur_frame_q;
      marker_in.grants_sent = grants_q;
    end else begin
      marker_in.frame  = map_frame_i;
      marker_in.no_job = cycle_skipped_i | job_wait_i | post_cycle_q;
    end
  end

  // Step through the map
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      InIdle: begin
        if ((push_map || header_drop) && !map_tlast_i) begin
          state_d = header_drop ? InDrop : InForward;
        end
      end
      InForward: begin
        if (cut) begin
          state_d = InDrop;
        end else if (push_map && map_tlast_i) begin
          state_d = InIdle;
        end
      end
      InDrop: begin
        if (beat_drop && map_tlast_i) begin
          state_d = InIdle;
        end
      end
      default: state_d = InIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= InIdle;
      cur_frame_q <= '0;
      grants_q    <= '0;
      miss_q      <= 1'b0;
    end else begin
      state_q <= state_d;
      miss_q  <= cut | alone;
      if (header_send && skid_ready) begin
        cur_frame_q <= header.frame;
        grants_q    <= '0;
      end else if (beat_send && skid_ready) begin
        grants_q <= grants_q + 1'b1;
      end
    end
  end

  // Queue the owed frames
  gd_fifo #(
    .WIDTH(FrameW),
    .DEPTH(OwedDepth)
  ) u_owed (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (owed_push),
    .in_ready_o (owed_ready),
    .in_data_i  (map_frame_i),
    .out_valid_o(owed_valid),
    .out_ready_i(owed_pop),
    .out_data_o (owed_frame),
    .count_o    (unused_owed_count)
  );

  // Merge a miss into the marker that still waits for the output buffer
  assign marker_merge = marker_push & marker_valid_q & ~push_marker;

  always_comb begin
    marker_d       = marker_q;
    marker_valid_d = marker_valid_q & ~push_marker;
    if (marker_merge) begin
      marker_d.frame       = marker_in.frame;
      marker_d.grants_sent = marker_in.grants_sent;
      marker_d.no_job      = marker_q.no_job | marker_in.no_job;
      if (marker_q.maps_missed != MissedMax) begin
        marker_d.maps_missed = marker_q.maps_missed + 1'b1;
      end
    end else if (marker_push) begin
      marker_d       = marker_in;
      marker_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_q       <= '0;
      marker_valid_q <= 1'b0;
    end else begin
      marker_q       <= marker_d;
      marker_valid_q <= marker_valid_d;
    end
  end

  // Build the marker beat
  always_comb begin
    marker_beat             = '0;
    marker_beat.dtype       = DescMapTruncated;
    marker_beat.port        = port_t'(PORT);
    marker_beat.frame       = marker_q.frame;
    marker_beat.grants_sent = marker_q.grants_sent;
    marker_beat.no_job      = marker_q.no_job;
    marker_beat.maps_missed = marker_q.maps_missed;
  end

  // Merge markers and map beats into the output buffer
  always_comb begin
    skid_in = '0;
    if (marker_valid_q) begin
      skid_in.marker = 1'b1;
      skid_in.last   = 1'b1;
      skid_in.data   = marker_beat;
    end else begin
      skid_in.last = map_tlast_i;
      skid_in.data = map_tdata_i;
    end
  end

  gd_skid #(
    .WIDTH(OutW)
  ) u_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (marker_valid_q | want_map),
    .in_ready_o (skid_ready),
    .in_data_i  (skid_in),
    .out_valid_o(skid_valid),
    .out_ready_i(gnt_tready_i),
    .out_data_o (skid_out)
  );

  assign gnt_tvalid_o = skid_valid;
  assign gnt_tdata_o = skid_out.data;

  // Gate the last flag with valid, because the buffer's data register has no reset
  assign gnt_tlast_o = skid_valid & skid_out.last;

  assign out_fire = skid_valid & gnt_tready_i;
  assign complete = out_fire & skid_out.last & ~skid_out.marker;

  // Time the maps from their snapshot. A map whose last beat is still in the output
  // buffer at a snapshot belongs to the earlier one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ts_q           <= '0;
      snap_ts_q      <= '0;
      base_q         <= '0;
      done_ts_q      <= '0;
      map_end_q      <= '0;
      inflight_q     <= 1'b0;
      inflight_old_q <= 1'b0;
      cur_pushed_q   <= 1'b0;
      cur_done_q     <= 1'b0;
    end else begin
      ts_q <= ts_q + 1'b1;

      if (snapshot_i) begin
        snap_ts_q      <= ts_q;
        cur_pushed_q   <= 1'b0;
        cur_done_q     <= 1'b0;
        inflight_old_q <= inflight_q & ~complete;
      end

      if (header_send && skid_ready) begin
        base_q <= snap_ts_q;
      end

      if (push_map && map_tlast_i) begin
        inflight_q   <= 1'b1;
        cur_pushed_q <= 1'b1;
      end else if (complete) begin
        inflight_q <= 1'b0;
      end

      if (complete) begin
        map_end_q      <= ts_q - base_q;
        inflight_old_q <= 1'b0;
        if (!inflight_old_q) begin
          cur_done_q <= 1'b1;
          done_ts_q  <= ts_q;
        end
      end
    end
  end

  // Take the slack of each map at its deadline, 0 when its last beat is still waiting
  assign margin_valid = deadline & cur_pushed_q;
  assign margin       = cur_done_q ? ts_q - done_ts_q : '0;
  assign min_base     = min_margin_clear_i ? MarginMax : min_margin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      min_margin_q <= MarginMax;
    end else if (margin_valid && (margin < min_base)) begin
      min_margin_q <= margin;
    end else begin
      min_margin_q <= min_base;
    end
  end

  assign map_end_o       = map_end_q;
  assign min_margin_o    = min_margin_q;
  assign deadline_miss_o = miss_q;

`ifndef GD_NO_ASSERT
  // Track map order on the grant stream and the grant count of the map in flight
  logic       check_gnt_in_map_q;
  count_t     check_grant_count_q;
  desc_type_e check_out_type;
  logic       check_out_opens;
  logic       check_out_inside;

  assign check_out_type   = desc_type_e'(gnt_tdata_o[BeatW-1-:4]);
  assign check_out_opens  = check_out_type inside {DescMapHeader, DescMapTruncated};
  assign check_out_inside = check_out_type inside {DescGrant, DescMapTruncated};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_gnt_in_map_q  <= 1'b0;
      check_grant_count_q <= '0;
    end else begin
      if (out_fire) begin
        check_gnt_in_map_q <= ~gnt_tlast_o;
      end
      if (header_send && skid_ready) begin
        check_grant_count_q <= header.grant_count;
      end
    end
  end
`endif

  // Handshake checks
  `GD_ASSERT_STABLE_HS(a_gnt_stable, gnt_tvalid_o, gnt_tready_i, {gnt_tlast_o, gnt_tdata_o}, clk_i,
                       rst_ni)
  `GD_ASSERT_STABLE_HS(a_map_stable, map_tvalid_i, map_tready_o, {map_tlast_i, map_tdata_i}, clk_i,
                       rst_ni)
  `GD_ASSERT(a_gnt_quiet_in_init, !init_done_i |-> !gnt_tvalid_o, clk_i, rst_ni)

  // Map order checks
  `GD_ASSERT(
    a_map_header_first,
    (map_tvalid_i && state_q == InIdle) |-> (in_type inside {DescMapHeader, DescMapTruncated}),
    clk_i, rst_ni)
  `GD_ASSERT(a_map_grants_follow,
             (map_tvalid_i && state_q == InForward) |-> (in_type == DescGrant), clk_i, rst_ni)
  `GD_ASSERT(a_map_grant_count,
             (beat_send && skid_ready && map_tlast_i) |-> (grants_q + 1'b1 == check_grant_count_q),
             clk_i, rst_ni)
  `GD_ASSERT(a_map_empty_count,
             (header_send && skid_ready && map_tlast_i) |-> (header.grant_count == '0), clk_i,
             rst_ni)
  `GD_ASSERT(a_gnt_opens_map, (gnt_tvalid_o && !check_gnt_in_map_q) |-> check_out_opens, clk_i,
             rst_ni)
  `GD_ASSERT(a_gnt_inside_map, (gnt_tvalid_o && check_gnt_in_map_q) |-> check_out_inside, clk_i,
             rst_ni)
  `GD_ASSERT(a_gnt_marker_last, (gnt_tvalid_o && skid_out.marker) |-> gnt_tlast_o, clk_i, rst_ni)

  // Deadline checks
  `GD_ASSERT(a_cut_own_frame, cut |-> (cur_frame_q == map_frame_i), clk_i, rst_ni)
  `GD_ASSERT(a_marker_counts, marker_valid_q |-> (marker_q.maps_missed != '0), clk_i, rst_ni)
  `GD_ASSERT(a_marker_blocks_maps, marker_valid_q |-> !(header_send || beat_send), clk_i, rst_ni)
  `GD_ASSERT(a_skipped_no_cut, cycle_skipped_i |-> !cut, clk_i, rst_ni)
  `GD_COVER(c_marker_merged, marker_merge, clk_i, rst_ni)
  `GD_ASSERT(a_owed_room, owed_push |-> owed_ready, clk_i, rst_ni)
  `GD_ASSERT(a_owed_in_order, owed_pop |-> owed_match, clk_i, rst_ni)
  `GD_ASSERT(a_dropped_alone, (in_header && in_dropped) |-> map_tlast_i, clk_i, rst_ni)
  `GD_ASSERT(a_dropped_own_frame, drop_take |-> (header.frame == map_frame_i), clk_i, rst_ni)
  `GD_ASSERT(a_dropped_not_sent, dropped_q |-> !cur_pushed_q, clk_i, rst_ni)
  `GD_ASSERT(a_one_map_in_buffer, (header_send && skid_ready) |-> !inflight_q, clk_i, rst_ni)
  `GD_ASSERT(a_map_within_frame, snapshot_i |-> (state_q != InForward), clk_i, rst_ni)
  `GD_ASSERT(a_events_apart, !(snapshot_i && deadline_i), clk_i, rst_ni)

endmodule
