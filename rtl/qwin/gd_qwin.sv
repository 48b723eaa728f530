// Quiet windows and ranging of one port

`include "gd_assert.svh"

module gd_qwin
  import gd_pkg::*;
#(
  parameter int unsigned NUM_ONUS = 256
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic init_done_o,

  input port_cfg_t  port_cfg_i,
  input frame_evt_t frame_evt_i,

  // Calendar region and due slots
  input dyn_starts_t cal_start_i,
  input logic        cal_ready_i,
  input cal_due_t    cal_due_i,

  // Report plan of gd_pwr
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

  // Regions and windows of the cycle
  output dyn_starts_t rep_start_o,
  output dyn_starts_t dyn_start_o,
  output logic        dyn_ready_o,
  output logic        place_done_o,
  output win_plan_t   win_plan_o,
  output logic        win_spill_o,

  // ONU of the cycle's ranging window, and the ranging grants of built map headers
  output logic      ranged_o,
  output onu_t      ranged_onu_o,
  input  rng_mark_t rng_mark_i,
  input  logic      rng_mark_valid_i,

  // Ranging requests and results
  input  onu_t        range_cmd_i,
  input  logic        range_cmd_valid_i,
  output logic        range_full_o,
  output logic        range_busy_o,
  input  rng_result_t rng_i,
  input  logic        rng_valid_i,
  output logic        rng_ready_o,

  // EQD_FIFO
  output eqd_post_t eqd_head_o,
  output logic      eqd_valid_o,
  input  logic      eqd_pop_i,

  output port_evt_t port_evt_o
);

  localparam int unsigned RangeDepth = 8;
  localparam int unsigned OnuIdxW = $clog2(NUM_ONUS);

  // Ranging queue
  logic range_ready;
  logic head_valid;
  onu_t head_onu;
  logic head_pop;
  logic [$clog2(RangeDepth+1)-1:0] range_count;

  gd_fifo #(
    .WIDTH($bits(onu_t)),
    .DEPTH(RangeDepth)
  ) u_range_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (range_cmd_valid_i),
    .in_ready_o (range_ready),
    .in_data_i  (range_cmd_i),
    .out_valid_o(head_valid),
    .out_ready_i(head_pop),
    .out_data_o (head_onu),
    .count_o    (range_count)
  );

  assign range_full_o = !range_ready;

  // Window placement
  logic evt_open;
  logic evt_moved;
  logic evt_skip;
  logic evt_refused;

  gd_qwin_place #(
    .NUM_ONUS(NUM_ONUS)
  ) u_place (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .port_cfg_i      (port_cfg_i),
    .frame_evt_i     (frame_evt_i),
    .cal_start_i     (cal_start_i),
    .cal_ready_i     (cal_ready_i),
    .cal_due_i       (cal_due_i),
    .plan_start_o    (plan_start_o),
    .plan_ready_o    (plan_ready_o),
    .rep_end_i       (rep_end_i),
    .rep_ready_i     (rep_ready_i),
    .onu_awake_i     (onu_awake_i),
    .commit_pending_i(commit_pending_i),
    .frame_pending_i (frame_pending_i),
    .cal_onus_i      (cal_onus_i),
    .cal_onus_valid_i(cal_onus_valid_i),
    .head_valid_i    (head_valid),
    .head_onu_i      (head_onu),
    .head_pop_o      (head_pop),
    .head_busy_o     (range_busy_o),
    .rep_start_o     (rep_start_o),
    .dyn_start_o     (dyn_start_o),
    .dyn_ready_o     (dyn_ready_o),
    .place_done_o    (place_done_o),
    .win_plan_o      (win_plan_o),
    .win_spill_o     (win_spill_o),
    .ranged_o        (ranged_o),
    .ranged_onu_o    (ranged_onu_o),
    .evt_open_o      (evt_open),
    .evt_moved_o     (evt_moved),
    .evt_skip_o      (evt_skip),
    .evt_refused_o   (evt_refused)
  );

  // Equalization delays
  logic evt_posted;
  logic evt_lost;
  logic evt_dropped;

  gd_qwin_eqd #(
    .NUM_ONUS(NUM_ONUS)
  ) u_eqd (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .init_done_o  (init_done_o),
    .port_on_i    (port_cfg_i.rate != RateOff),
    .mark_valid_i (rng_mark_valid_i),
    .mark_onu_i   (rng_mark_i.onu),
    .mark_frame_i (rng_mark_i.frame),
    .rng_i        (rng_i),
    .rng_valid_i  (rng_valid_i),
    .rng_ready_o  (rng_ready_o),
    .eqd_head_o   (eqd_head_o),
    .eqd_valid_o  (eqd_valid_o),
    .eqd_pop_i    (eqd_pop_i),
    .evt_posted_o (evt_posted),
    .evt_lost_o   (evt_lost),
    .evt_dropped_o(evt_dropped)
  );

  // Events
  always_comb begin
    port_evt_o                 = '0;
    port_evt_o.window_open     = evt_open;
    port_evt_o.window_moved    = evt_moved;
    port_evt_o.window_skip     = evt_skip;
    port_evt_o.range_refused   = evt_refused;
    port_evt_o.eqd_posted      = evt_posted;
    port_evt_o.eqd_lost        = evt_lost;
    port_evt_o.ranging_dropped = evt_dropped;
  end

  // Unused count
  logic unused_count;

  assign unused_count = ^range_count;

  // Queue checks
  `GD_ASSERT(a_range_room, range_cmd_valid_i |-> range_ready, clk_i, rst_ni)
  `GD_ASSERT(a_range_after_init, range_cmd_valid_i |-> init_done_o, clk_i, rst_ni)
  `GD_ASSERT(a_range_onu, range_cmd_valid_i |-> ((32'(range_cmd_i) >> OnuIdxW) == 0), clk_i, rst_ni)
  `GD_ASSERT(a_pop_head, head_pop |-> head_valid, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_range_known, range_cmd_valid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_pop_known, eqd_pop_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_commit_known, {commit_pending_i, frame_pending_i}, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_mark_known, rng_mark_valid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_mark_onu_known, rng_mark_i, rng_mark_valid_i, clk_i, rst_ni)

endmodule
