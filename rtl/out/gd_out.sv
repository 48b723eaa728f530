// Port frame timing and map output

`include "gd_assert.svh"

module gd_out
  import gd_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              init_done_i,
  input  logic              frame_sync_i,
  input  port_cfg_t         port_cfg_i,
  input  logic              frame_load_i,
  input  frame_t            frame_load_value_i,
  input  logic              win_spill_i,
  output frame_t            frame_num_o,
  output logic              frame_pending_o,
  output frame_evt_t        frame_evt_o,
  output logic              sync_locked_o,
  output period_t           sync_period_o,
  output period_t           map_end_o,
  output period_t           min_margin_o,
  input  logic              min_margin_clear_i,
  input  logic       [63:0] map_tdata_i,
  input  logic              map_tvalid_i,
  output logic              map_tready_o,
  input  logic              map_tlast_i,
  input  logic              cycle_skipped_i,
  input  logic              job_wait_i,
  output logic       [63:0] gnt_tdata_o,
  output logic              gnt_tvalid_o,
  input  logic              gnt_tready_i,
  output logic              gnt_tlast_o,
  output port_evt_t         port_evt_o
);

  frame_evt_t frame_evt;
  logic       sync_missing;
  logic       sync_relock;
  logic       deadline_miss;
  logic       unused_cfg;

  // Frame timing
  gd_out_timing u_timing (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .init_done_i       (init_done_i),
    .frame_sync_i      (frame_sync_i),
    .nominal_period_i  (port_cfg_i.nominal_period),
    .sync_tolerance_i  (port_cfg_i.sync_tolerance),
    .snapshot_offset_i (port_cfg_i.snapshot_offset),
    .cycle_len_i       (port_cfg_i.cycle_len),
    .frame_load_i      (frame_load_i),
    .frame_load_value_i(frame_load_value_i),
    .win_spill_i       (win_spill_i),
    .frame_num_o       (frame_num_o),
    .frame_pending_o   (frame_pending_o),
    .frame_evt_o       (frame_evt),
    .sync_locked_o     (sync_locked_o),
    .sync_period_o     (sync_period_o),
    .sync_missing_o    (sync_missing),
    .sync_relock_o     (sync_relock)
  );

  // Map emission
  gd_out_emit #(
    .PORT(PORT)
  ) u_emit (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .init_done_i       (init_done_i),
    .rate_i            (port_cfg_i.rate),
    .snapshot_i        (frame_evt.snapshot),
    .boundary_i        (frame_evt.boundary),
    .deadline_i        (frame_evt.deadline),
    .map_frame_i       (frame_evt.map_frame),
    .cycle_skipped_i   (cycle_skipped_i),
    .job_wait_i        (job_wait_i),
    .map_end_o         (map_end_o),
    .min_margin_o      (min_margin_o),
    .min_margin_clear_i(min_margin_clear_i),
    .map_tdata_i       (map_tdata_i),
    .map_tvalid_i      (map_tvalid_i),
    .map_tready_o      (map_tready_o),
    .map_tlast_i       (map_tlast_i),
    .gnt_tdata_o       (gnt_tdata_o),
    .gnt_tvalid_o      (gnt_tvalid_o),
    .gnt_tready_i      (gnt_tready_i),
    .gnt_tlast_o       (gnt_tlast_o),
    .deadline_miss_o   (deadline_miss)
  );

  assign frame_evt_o = frame_evt;

  // Leave the settings that only the allocation path reads
  assign unused_cfg = ^{port_cfg_i.profile, port_cfg_i.poll_interval_log2, port_cfg_i.poll_size,
                        port_cfg_i.stale_limit, port_cfg_i.report_words,
                        port_cfg_i.discovery_period, port_cfg_i.window_len,
                        port_cfg_i.window_words};

  // Raise only the events of this unit
  always_comb begin
    port_evt_o               = '0;
    port_evt_o.sync_missing  = sync_missing;
    port_evt_o.sync_relock   = sync_relock;
    port_evt_o.deadline_miss = deadline_miss;
  end

  // Parameter checks
  `GD_ASSERT_PARAM(a_port_param, PORT < MaxPorts)

endmodule
