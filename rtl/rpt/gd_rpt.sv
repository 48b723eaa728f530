// Record ingest

`include "gd_assert.svh"

module gd_rpt
  import gd_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              init_done_i,
  input  port_cfg_t         port_cfg_i,
  input  frame_evt_t        frame_evt_i,
  input  logic       [63:0] rpt_tdata_i,
  input  logic              rpt_tvalid_i,
  output logic              rpt_tready_o,
  output est_rec_t          est_rec_o,
  output logic              est_rec_valid_o,
  input  logic              est_rec_ready_i,
  output port_evt_t         port_evt_o
);

  localparam int unsigned FifoDepth = 64;

  // Queue entry: a snapshot marker, a record, or a marker ahead of the record accepted in the
  // snapshot cycle
  typedef struct packed {
    logic     marker;
    logic     record;
    est_rec_t rec;
  } ingest_t;

  // Classify the beat. Records of a port whose rate is off go on as well, and gd_est drops and
  // counts them, so that one unit raises every bad-tag event.
  rec_desc_t desc;
  logic      accept;
  logic      is_record;
  logic      is_ranging;
  logic      keep;

  assign desc       = rec_desc_t'(rpt_tdata_i);
  assign accept     = rpt_tvalid_i && rpt_tready_o;
  assign is_record  = (desc.dtype == DescAllocRecord);
  assign is_ranging = (desc.dtype == DescRangingResult);
  assign keep       = accept && is_record;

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
    push_entry.record           = keep;
    push_entry.rec.report_valid = desc.report_valid;
    push_entry.rec.tag          = desc.tag;
    push_entry.rec.frame        = desc.frame;
    push_entry.rec.occupancy    = desc.occupancy;
    push_entry.rec.used         = desc.used;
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

  // Send the marker of an entry first, then its record
  logic marker_sent_q;
  logic send_marker;

  assign send_marker     = head.marker && !marker_sent_q;
  assign est_rec_valid_o = head_valid;
  assign pop             = head_valid && est_rec_ready_i && (!send_marker || !head.record);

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
    end else if (head_valid && est_rec_ready_i) begin
      marker_sent_q <= send_marker && head.record;
    end
  end

  // Count the dropped beats
  always_comb begin
    port_evt_o                  = '0;
    port_evt_o.ranging_dropped = accept && is_ranging;
    port_evt_o.record_bad_type  = accept && !is_record && !is_ranging;
  end

  // Unused fields
  logic unused_inputs;

  assign unused_inputs = ^{desc.reserved, port_cfg_i, frame_evt_i.frame_start, frame_evt_i.boundary,
                           frame_evt_i.deadline, frame_evt_i.map_frame, frame_evt_i.epoch,
                           frame_evt_i.cycle_count, fifo_count};

  // Parameter checks
  `GD_ASSERT_PARAM(a_port_param, PORT < MaxPorts)

  // Stream checks
  `GD_ASSERT_KNOWN(a_valid_known, rpt_tvalid_i, clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_rpt_stable, rpt_tvalid_i, rpt_tready_o, rpt_tdata_i, clk_i, rst_ni)
  `GD_ASSERT_STABLE_HS(a_rec_stable, est_rec_valid_o, est_rec_ready_i, est_rec_o, clk_i, rst_ni)
  `GD_ASSERT(a_ready_init, !init_done_i |-> !rpt_tready_o, clk_i, rst_ni)

  // Marker checks
  `GD_ASSERT(a_pending_bound, frame_evt_i.snapshot |-> (marker_pending_q != '1), clk_i, rst_ni)
  `GD_ASSERT(a_pending_holds, (marker_pending_q != '0) |-> !rpt_tready_o, clk_i, rst_ni)
  `GD_ASSERT(a_keep_pushes, keep |-> push_ready, clk_i, rst_ni)
  `GD_ASSERT(a_marker_sent_head, marker_sent_q |-> head_valid && head.marker && head.record, clk_i,
             rst_ni)

  // Event checks
  `GD_ASSERT_ONEHOT0(a_one_event, {port_evt_o.ranging_dropped, port_evt_o.record_bad_type}, clk_i,
                     rst_ni)
  `GD_ASSERT(a_records_pass, accept && is_record |-> push && push_entry.record, clk_i, rst_ni)

endmodule
