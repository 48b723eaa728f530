// Formal harness of the burst builder's cycle contexts

module fv_ctx
  import gd_pkg::*;
#(
  parameter int unsigned NUM_ONUS   = 4,
  parameter int unsigned NUM_ALLOCS = 8
) (
  input logic clk_i,
  input logic rst_ni,

  input port_cfg_t   port_cfg_i,
  input frame_evt_t  frame_evt_i,
  input dyn_starts_t dyn_start_i,
  input win_plan_t   win_plan_i,
  input logic        place_done_i,

  input grant_rec_t   [1:0] grant_rec_i,
  input logic         [1:0] grant_rec_valid_i,
  input logic               grant_job_last_i,
  input job_summary_t       grant_summary_i,
  input logic               hist_wb_ready_i,

  input cal_grant_t                cal_grant_i,
  input logic                      cal_grant_valid_i,
  input logic       [NUM_ONUS-1:0] onu_awake_i,
  input frame_tag_t                onu_awake_tag_i,
  input logic                      pwr_frame_ready_i,
  input rep_grant_t                rep_grant_i,
  input logic                      rep_grant_valid_i,
  input logic                      hist_trim_ready_i,
  input logic                      map_tready_i
);

  // Start in reset
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_ni);
    end
  end

  logic                grant_rec_ready;
  logic                job_open;
  logic                cycle_skipped;
  hist_wb_t            hist_wb;
  logic                hist_wb_valid;
  logic                cal_grant_ready;
  logic [NUM_ONUS-1:0] onu_burst;
  logic                onu_burst_valid;
  logic                rep_grant_ready;
  hist_trim_t          hist_trim;
  logic                hist_trim_valid;
  logic [63:0]         map_tdata;
  logic                map_tvalid;
  logic                map_tlast;
  port_evt_t           port_evt;
  logic                wb_done;
  frame_t              wb_done_frame;

  gd_burst #(
    .PORT      (0),
    .NUM_ONUS  (NUM_ONUS),
    .NUM_ALLOCS(NUM_ALLOCS)
  ) u_burst (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .port_cfg_i       (port_cfg_i),
    .frame_evt_i      (frame_evt_i),
    .dyn_start_i      (dyn_start_i),
    .win_plan_i       (win_plan_i),
    .place_done_i     (place_done_i),
    .grant_rec_i      (grant_rec_i),
    .grant_rec_valid_i(grant_rec_valid_i),
    .grant_rec_ready_o(grant_rec_ready),
    .grant_job_last_i (grant_job_last_i),
    .grant_summary_i  (grant_summary_i),
    .job_open_o       (job_open),
    .cycle_skipped_o  (cycle_skipped),
    .job_late_i       (1'b0),
    .hist_wb_o        (hist_wb),
    .hist_wb_valid_o  (hist_wb_valid),
    .hist_wb_ready_i  (hist_wb_ready_i),
    .wb_done_o        (wb_done),
    .wb_done_frame_o  (wb_done_frame),
    .cal_grant_i      (cal_grant_i),
    .cal_grant_valid_i(cal_grant_valid_i),
    .cal_grant_ready_o(cal_grant_ready),
    .onu_awake_i      (onu_awake_i),
    .onu_awake_tag_i  (onu_awake_tag_i),
    .pwr_frame_ready_i(pwr_frame_ready_i),
    .onu_burst_o      (onu_burst),
    .onu_burst_valid_o(onu_burst_valid),
    .rep_grant_i      (rep_grant_i),
    .rep_grant_valid_i(rep_grant_valid_i),
    .rep_grant_ready_o(rep_grant_ready),
    .hist_trim_o      (hist_trim),
    .hist_trim_valid_o(hist_trim_valid),
    .hist_trim_ready_i(hist_trim_ready_i),
    .map_tdata_o      (map_tdata),
    .map_tvalid_o     (map_tvalid),
    .map_tready_i     (map_tready_i),
    .map_tlast_o      (map_tlast),
    .port_evt_o       (port_evt)
  );

endmodule
