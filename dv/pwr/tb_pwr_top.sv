// Power unit bench top

module tb_pwr_top
  import gd_pkg::*;
#(
  parameter int unsigned NUM_ONUS = 64
) (
  input logic clk_i,
  input logic rst_ni,

  // Port settings and frame events
  input logic [ 1:0] rate_i,
  input logic [ 1:0] cycle_len_i,
  input logic [ 7:0] report_words_i,
  input logic [ 2:0] fec_i,
  input logic [23:0] guard_i,
  input logic [23:0] preamble_i,
  input logic        snapshot_i,
  input logic        boundary_i,
  input logic [15:0] epoch_i,

  // Commit copy
  input logic        copy_valid_i,
  input logic [ 7:0] copy_onu_i,
  input logic        copy_prov_i,
  input logic [ 1:0] copy_profile_i,
  input logic [ 9:0] copy_alloc_i,
  input logic [15:0] copy_doze_i,
  input logic [15:0] copy_sleep_i,
  input logic [15:0] copy_aware_i,
  input logic        copy_done_i,

  // Registers
  input  logic        cmd_valid_i,
  input  logic [ 7:0] cmd_onu_i,
  input  logic [ 1:0] cmd_state_i,
  input  logic [ 7:0] sel_i,
  output logic [ 1:0] status_state_o,
  output logic        status_aware_o,
  output logic        status_woken_o,
  output logic        status_pending_o,
  output logic [15:0] status_left_o,
  output logic        status_valid_o,

  // Wake stream of a two-port block, port 0 served
  input  logic [63:0] wake_tdata_i,
  input  logic        wake_tvalid_i,
  output logic        wake_tready_o,
  input  logic        init_done_i,
  output logic        wake_port1_o,
  output logic [ 1:0] wake_evt_o,

  // Regions
  input  logic [15:0] cal_start_i,
  input  logic        cal_ready_i,
  output logic [63:0] dyn_start_o,
  output logic        dyn_ready_o,

  // Settled frame and report list
  output logic [NUM_ONUS-1:0] onu_awake_o,
  output gd_pkg::frame_tag_t  onu_awake_tag_o,
  output logic [NUM_ONUS-1:0] onu_gather_o,
  output logic                frame_ready_o,
  input  logic [NUM_ONUS-1:0] onu_burst_i,
  input  logic                onu_burst_valid_i,
  output logic                rep_valid_o,
  input  logic                rep_ready_i,
  output logic                rep_last_o,
  output logic                rep_planned_o,
  output logic [         1:0] rep_profile_o,
  output logic [         3:0] rep_gen_o,
  output logic [         9:0] rep_alloc_o,
  output logic [         7:0] rep_onu_o,
  output logic [        15:0] rep_start_o,

  // Generation reads
  output logic       gen_req_valid_o,
  output logic [9:0] gen_req_index_o,
  input  logic       gen_req_ready_i,
  input  logic [3:0] gen_rsp_gen_i,
  input  logic       gen_rsp_valid_i
);

  port_cfg_t         port_cfg;
  frame_evt_t  [1:0] frame_evt;
  onu_copy_t         onu_copy;
  pwr_cmd_t          pwr_cmd;
  pwr_status_t       pwr_status;
  wake_req_t         wake_req;
  logic        [1:0] wake_req_valid;
  logic              wake_drop;
  dyn_starts_t       cal_start;
  dyn_starts_t       dyn_start;
  rep_grant_t        rep_grant;

  always_comb begin
    port_cfg              = '0;
    port_cfg.rate         = rate_e'(rate_i);
    port_cfg.cycle_len    = cycle_len_e'(cycle_len_i);
    port_cfg.report_words = report_words_i;
    for (int r = 0; r < NumProfiles; r++) begin
      port_cfg.profile[r].fec      = fec_i[r];
      port_cfg.profile[r].guard    = guard_i[8*r+:8];
      port_cfg.profile[r].preamble = preamble_i[8*r+:8];
    end
    for (int p = 0; p < 2; p++) begin
      frame_evt[p]          = '0;
      frame_evt[p].snapshot = snapshot_i;
      frame_evt[p].boundary = boundary_i;
      frame_evt[p].epoch    = epoch_i;
    end
    onu_copy                    = '0;
    onu_copy.onu                = copy_onu_i;
    onu_copy.entry.valid        = copy_prov_i;
    onu_copy.entry.profile      = copy_profile_i;
    onu_copy.entry.report_alloc = copy_alloc_i;
    onu_copy.entry.doze_frames  = copy_doze_i;
    onu_copy.entry.sleep_frames = copy_sleep_i;
    onu_copy.entry.aware_frames = copy_aware_i;
    pwr_cmd.onu                 = cmd_onu_i;
    pwr_cmd.state               = pwr_state_e'(cmd_state_i);
    for (int k = 0; k < MaxCycleFrames; k++) begin
      cal_start[k] = cal_start_i;
    end
  end

  gd_pwr_wake #(
    .NUM_PORTS(2),
    .NUM_ONUS (NUM_ONUS)
  ) u_wake (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .init_done_i     (init_done_i),
    .wake_tdata_i    (wake_tdata_i),
    .wake_tvalid_i   (wake_tvalid_i),
    .wake_tready_o   (wake_tready_o),
    .frame_evt_i     (frame_evt),
    .port_on_i       ({1'b1, rate_i != 2'd0}),
    .wake_req_o      (wake_req),
    .wake_req_valid_o(wake_req_valid),
    .port_drop_i     ({1'b0, wake_drop}),
    .wake_evt_o      (wake_evt_o)
  );

  gd_pwr #(
    .NUM_ONUS  (NUM_ONUS),
    .NUM_ALLOCS(1024)
  ) u_pwr (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .port_cfg_i       (port_cfg),
    .frame_evt_i      (frame_evt[0]),
    .onu_copy_i       (onu_copy),
    .onu_copy_valid_i (copy_valid_i),
    .copy_done_i      (copy_done_i),
    .pwr_cmd_i        (pwr_cmd),
    .pwr_cmd_valid_i  (cmd_valid_i),
    .pwr_sel_i        (sel_i),
    .pwr_status_o     (pwr_status),
    .pwr_status_valid_o(status_valid_o),
    .wake_req_i       (wake_req),
    .wake_req_valid_i (wake_req_valid[0]),
    .wake_drop_o      (wake_drop),
    .cal_start_i      (cal_start),
    .cal_ready_i      (cal_ready_i),
    .dyn_start_o      (dyn_start),
    .dyn_ready_o      (dyn_ready_o),
    .rep_start_i      (cal_start),
    .onu_awake_o      (onu_awake_o),
    .onu_awake_tag_o  (onu_awake_tag_o),
    .onu_gather_o     (onu_gather_o),
    .pwr_frame_ready_o(frame_ready_o),
    .onu_burst_i      (onu_burst_i),
    .onu_burst_valid_i(onu_burst_valid_i),
    .rep_grant_o      (rep_grant),
    .rep_grant_valid_o(rep_valid_o),
    .rep_grant_ready_i(rep_ready_i),
    .gen_req_index_o  (gen_req_index_o),
    .gen_req_valid_o  (gen_req_valid_o),
    .gen_req_ready_i  (gen_req_ready_i),
    .gen_rsp_gen_i    (gen_rsp_gen_i),
    .gen_rsp_valid_i  (gen_rsp_valid_i)
  );

  assign wake_port1_o     = wake_req_valid[1];
  assign status_state_o   = pwr_status.state;
  assign status_aware_o   = pwr_status.aware;
  assign status_woken_o   = pwr_status.woken;
  assign status_pending_o = pwr_status.cmd_pending;
  assign status_left_o    = pwr_status.left;
  assign dyn_start_o      = dyn_start;
  assign rep_last_o       = rep_grant.last;
  assign rep_planned_o    = rep_grant.planned;
  assign rep_profile_o    = rep_grant.profile;
  assign rep_gen_o        = rep_grant.tag.gen;
  assign rep_alloc_o      = rep_grant.tag.index;
  assign rep_onu_o        = rep_grant.onu;
  assign rep_start_o      = rep_grant.start;

endmodule
