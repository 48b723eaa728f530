// Ingest order checks of gd_rpt

`include "gd_fv.svh"

module gd_rpt_sva
  import gd_pkg::*;
(
  input logic              clk_i,
  input logic              rst_ni,
  input frame_evt_t        frame_evt_i,
  input logic       [63:0] rpt_tdata_i,
  input logic              rpt_tvalid_i,
  input logic              rpt_tready_o,
  input est_rec_t          est_rec_o,
  input logic              est_rec_valid_o,
  input logic              est_rec_ready_i,
  input rng_result_t       rng_o,
  input logic              rng_valid_o,
  input logic              rng_ready_i,
  input logic       [ 1:0] marker_pending_q
);

  // Items owed are bounded by the queue, the pending markers and the entry on its way out
  localparam int unsigned OwedW = 8;

  // Pick the tracked beat or marker, free in the formal build
  logic fv_pick;
  logic fv_pick_marker;

`ifndef GD_FORMAL
  assign fv_pick        = 1'b1;
  assign fv_pick_marker = 1'b1;
`endif

  // Decode the beat as the deframer wrote it
  rec_desc_t     rec;
  ranging_desc_t rng;
  logic          accept;
  logic          is_record;
  logic          is_ranging;
  logic          kept;
  logic          snapshot;

  assign rec        = rec_desc_t'(rpt_tdata_i);
  assign rng        = ranging_desc_t'(rpt_tdata_i);
  assign accept     = rpt_tvalid_i && rpt_tready_o;
  assign is_record  = (rec.dtype == DescAllocRecord);
  assign is_ranging = (rec.dtype == DescRangingResult);
  assign kept       = accept && (is_record || is_ranging);
  assign snapshot   = frame_evt_i.snapshot;

  est_rec_t    rec_expect;
  rng_result_t rng_expect;

  always_comb begin
    rec_expect              = '0;
    rec_expect.report_valid = rec.report_valid;
    rec_expect.tag          = rec.tag;
    rec_expect.frame        = rec.frame;
    rec_expect.occupancy    = rec.occupancy;
    rec_expect.used         = rec.used;
    rng_expect.onu          = rng.onu;
    rng_expect.frame        = rng.frame;
    rng_expect.offset       = EqdW'(rng.offset);
  end

  // Items leaving, one a cycle at most
  logic out_rec;
  logic out_rng;
  logic out_item;
  logic out_marker;

  assign out_rec    = est_rec_valid_o && est_rec_ready_i;
  assign out_rng    = rng_valid_o && rng_ready_i;
  assign out_item   = out_rec || out_rng;
  assign out_marker = out_rec && est_rec_o.marker;

  // Count the items owed: one marker for every snapshot and one item for every kept beat
  logic [OwedW-1:0] owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OwedW'(snapshot) + OwedW'(kept) - OwedW'(out_item);
    end
  end

  // Track one item with the items ahead of it. The marker of a snapshot goes ahead of a beat
  // accepted in the same cycle.
  typedef enum logic [1:0] {
    TrackNone,
    TrackMarker,
    TrackRecord,
    TrackRanging
  } track_e;

  track_e           track_q;
  logic [OwedW-1:0] ahead_q;
  est_rec_t         rec_q;
  rng_result_t      rng_q;
  logic             take_marker;
  logic             take_beat;

  assign take_marker = fv_pick_marker && snapshot && (track_q == TrackNone);
  assign take_beat   = fv_pick && kept && !take_marker && (track_q == TrackNone);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= TrackNone;
      ahead_q <= '0;
      rec_q   <= '0;
      rng_q   <= '0;
    end else if (take_marker) begin
      track_q <= TrackMarker;
      ahead_q <= owed_q - OwedW'(out_item);
    end else if (take_beat) begin
      track_q <= is_record ? TrackRecord : TrackRanging;
      ahead_q <= owed_q - OwedW'(out_item) + OwedW'(snapshot);
      rec_q   <= rec_expect;
      rng_q   <= rng_expect;
    end else if ((track_q != TrackNone) && out_item) begin
      if (ahead_q == '0) begin
        track_q <= TrackNone;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // Let the beats that are not tracked carry no payload in the formal build. The unit passes
  // payloads through without looking at them, so the tracked beat stands for every beat.
`ifdef GD_FORMAL
  `GD_FV_ASSUME(m_fv_opaque, kept && !take_beat, rpt_tdata_i[59:0] == '0, clk_i, rst_ni)
`endif

  logic due;

  assign due = (track_q != TrackNone) && out_item && (ahead_q == '0);

  // Order, integrity and nothing made up
  `GD_FV_ASSERT(a_fv_marker_due, due && (track_q == TrackMarker), out_marker, clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_record_due, due && (track_q == TrackRecord),
                out_rec && !est_rec_o.marker && (est_rec_o == rec_q), clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_ranging_due, due && (track_q == TrackRanging), out_rng && (rng_o == rng_q),
                clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_tracked_owed, track_q != TrackNone, ahead_q < owed_q, clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_nothing_extra, out_item, owed_q != '0, clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_one_item, 1'b1, !(out_rec && out_rng), clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_marker_room, snapshot, marker_pending_q != 2'd3, clk_i, rst_ni)

endmodule
