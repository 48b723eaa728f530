// Record ingest

`include "gd_assert.svh"

module gd_rpt
  import gd_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               init_done_i,
  input  port_cfg_t          port_cfg_i,
  input  frame_evt_t         frame_evt_i,
  input  logic        [63:0] rpt_tdata_i,
  input  logic               rpt_tvalid_i,
  output logic               rpt_tready_o,
  output est_rec_t           est_rec_o,
  output logic               est_rec_valid_o,
  input  logic               est_rec_ready_i,
  output rng_result_t        rng_o,
  output logic               rng_valid_o,
  input  logic               rng_ready_i,
  output port_evt_t          port_evt_o
);

  localparam int unsigned FifoDepth = 64;

  // Queue entry: a snapshot marker, a record or a ranging result, or a marker ahead of the beat
  // accepted in the snapshot cycle. A ranging result is held in the low bits of the record.
  typedef struct packed {
    logic     marker;
    logic     record;
    logic     ranging;
    est_rec_t rec;
  } ingest_t;

  // Classify the beat. Records of a port whose rate is off go on as well, and gd_est drops and
  // counts them, so that one unit raises every bad-tag event.
  rec_desc_t     desc;
  logic          accept;
  logic          is_record;
  logic          is_ranging;
  logic          keep;
  ranging_desc_t rng_desc;
  rng_result_t   rng_beat;

  assign desc     = rec_desc_t'(rpt_tdata_i);
  assign rng_desc = ranging_desc_t'(rpt_tdata_i);

  always_comb begin
    rng_beat.onu    = rng_desc.onu;
    rng_beat.frame  = rng_desc.frame;
    rng_beat.offset = rng_desc.offset;
  end
  assign accept     = rpt_tvalid_i && rpt_tready_o;
  assign is_record  = (desc.dtype == DescAllocRecord);
  assign is_ranging = (desc.dtype == DescRangingResult);
  assign keep       = accept && (is_record || is_ranging);

  // Put the marker behind every beat accepted before the snapshot cycle. Markers that find the
  // queue full wait in a count, and no beat is accepted until they are in.
  localparam int unsigned PendingW = 2;

  logic    [PendingW-1:0] marker_pending_q;
  logic                   marker_need;
  logic                   push;
  logic                   push_ready;
  ingest_t                push_entry;

  assign marker_need = frame_evt_i.snapshot || (marker_pending_q != '0);
  assign push        = keep || marker_need;

  always_comb begin
    push_entry                  = '0;
    push_entry.marker           = marker_need;
    push_entry.record           = keep && is_record;
    push_entry.ranging          = keep && is_ranging;
    push_entry.rec.report_valid = desc.report_valid;
    push_entry.rec.tag          = desc.tag;
    push_entry.rec.frame        = desc.frame;
    push_entry.rec.occupancy    = desc.occupancy;
    push_entry.rec.used         = desc.used;
    if (is_ranging) begin
      push_entry.rec = est_rec_t'($bits(est_rec_t)'(rng_beat));
    end
  end

  // Hold the stream while a marker waits for room
  assign rpt_tready_o = init_done_i && push_ready && (marker_pending_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_pending_q <= '0;
    end else begin
      marker_pending_q <= marker_pending_q + PendingW'(frame_evt_i.snapshot) -
                          PendingW'(marker_need && push_ready);
    end
  end

  // Ingest queue
  ingest_t head;
  logic    head_valid;
  logic    pop;
  logic [$clog2(FifoDepth+1)-1:0] fifo_count;

  gd_fifo #(
    .WIDTH($bits(ingest_t)),
    .DEPTH(FifoDepth)
  ) u_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (push),
    .in_ready_o (push_ready),
    .in_data_i  (push_entry),
    .out_valid_o(head_valid),
    .out_ready_i(pop),
    .out_data_o (head),
    .count_o    (fifo_count)
  );

  // Send the marker of an entry first, then its record to gd_est or its ranging result to
  // gd_qwin
  logic marker_sent_q;
  logic send_marker;
  logic head_payload;

  assign send_marker = head.marker && !marker_sent_q;
  assign head_payload = head.record || head.ranging;
  assign est_rec_valid_o = head_valid && (send_marker || head.record);
  assign rng_valid_o = head_valid && !send_marker && head.ranging;
  assign rng_o = rng_result_t'(head.rec[$bits(rng_result_t)-1:0]);
  assign pop             = head_valid && (send_marker ? est_rec_ready_i && !head_payload :
                                          head.ranging ? rng_ready_i : est_rec_ready_i);

  always_comb begin
    est_rec_o = head.rec;
    if (send_marker) begin
      est_rec_o        = '0;
      est_rec_o.marker = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_sent_q <= 1'b0;
    end else if (pop) begin
      marker_sent_q <= 1'b0;
    end else if (head_valid && send_marker && est_rec_ready_i) begin
      marker_sent_q <= 1'b1;
    end
  end

  // Count the dropped beats
  always_comb begin
    port_evt_o                 = '0;
    port_evt_o.record_bad_type = accept && !is_record && !is_ranging;
  end

  // Unused fields
  logic unused_inputs;

  assign unused_inputs = ^{desc.reserved, rng_desc.dtype, rng_desc.reserved, port_cfg_i, frame_evt_i.frame_start, frame_evt_i.boundary,
                           frame_evt_i.deadline, frame_evt_i.map_frame, frame_evt_i.epoch,
                           frame_evt_i.cycle_count, fifo_count};

  // Parameter checks
  `GD_ASSERT_PARAM(a_port_param, PORT < MaxPorts)

  // Stream checks
  `GD_ASSERT_KNOWN(a_valid_known, rpt_tvalid_i, clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_rpt_stable, rpt_tvalid_i, rpt_tready_o, rpt_tdata_i, clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_rec_stable, est_rec_valid_o, est_rec_ready_i, est_rec_o, clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_rng_stable, rng_valid_o, rng_ready_i, rng_o, clk_i, rst_ni)
  `GD_ASSERT(a_one_payload, head_valid |-> !(head.record && head.ranging), clk_i, rst_ni)
  `GD_ASSERT(a_ready_init, !init_done_i |-> !rpt_tready_o, clk_i, rst_ni)

  // Marker checks
  `GD_ASSERT(a_pending_bound, frame_evt_i.snapshot |-> (marker_pending_q != '1), clk_i, rst_ni)
  `GD_ASSERT(a_pending_holds, (marker_pending_q != '0) |-> !rpt_tready_o, clk_i, rst_ni)
  `GD_ASSERT(a_keep_pushes, keep |-> push_ready, clk_i, rst_ni)
  `GD_ASSERT(a_marker_sent_head, marker_sent_q |-> head_valid && head.marker && head_payload,
             clk_i, rst_ni)

  // Event checks
  `GD_ASSERT(a_ranging_pass, accept && is_ranging |-> push && push_entry.ranging, clk_i, rst_ni)
  `GD_ASSERT(a_records_pass, accept && is_record |-> push && push_entry.record, clk_i, rst_ni)

endmodule
