// Formal harness of gd_pwr

module fv_pwr
  import gd_pkg::*;
#(
  parameter  int unsigned NUM_ONUS   = 4,
  parameter  int unsigned NUM_ALLOCS = 8
) (
  input logic                     clk_i,
  input logic                     rst_ni,
  input port_cfg_t                port_cfg_i,
  input logic                     snapshot_i,
  input logic                     boundary_i,
  input frame_evt_t               frame_evt_free_i,
  input onu_copy_t                onu_copy_i,
  input logic                     onu_copy_valid_i,
  input logic                     copy_done_i,
  input pwr_cmd_t                 pwr_cmd_i,
  input logic                     pwr_cmd_valid_i,
  input onu_t                     pwr_sel_i,
  input wake_req_t                wake_req_i,
  input logic                     wake_req_valid_i,
  input dyn_starts_t              cal_start_i,
  input logic                     cal_ready_i,
  input dyn_starts_t              rep_start_i,
  input logic      [NUM_ONUS-1:0] onu_burst_i,
  input logic                     onu_burst_valid_i,
  input logic                     rep_grant_ready_i,
  input logic                     gen_req_ready_i,
  input gen_t                     gen_rsp_gen_i,
  input logic                     gen_rsp_valid_i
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

  // Frame events as gd_out gives them: the epoch counts snapshots and shows the new count
  // in the snapshot cycle
  epoch_t     epoch_q;
  epoch_t     epoch_shown;
  epoch_t     epoch_last_q;
  frame_evt_t frame_evt;

  assign epoch_shown = snapshot_i ? epoch_q + 1'b1 : epoch_q;

  always_comb begin
    frame_evt          = frame_evt_free_i;
    frame_evt.snapshot = snapshot_i;
    frame_evt.boundary = snapshot_i && boundary_i;
    frame_evt.epoch    = epoch_shown;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q      <= '0;
      epoch_last_q <= '0;
    end else begin
      epoch_q      <= epoch_shown;
      epoch_last_q <= epoch_shown;
    end
  end

  pwr_status_t pwr_status;
  logic        wake_drop;
  dyn_starts_t dyn_start;
  logic        dyn_ready;
  logic [NUM_ONUS-1:0] onu_awake;
  frame_tag_t          onu_awake_tag;
  logic [NUM_ONUS-1:0] onu_gather;
  logic        pwr_frame_ready;
  rep_grant_t  rep_grant;
  logic        rep_grant_valid;
  alloc_idx_t  gen_req_index;
  logic        gen_req_valid;

  // Track the copy window, the report list and the generation read
  logic any_snapshot_q;
  logic copy_open_q;
  logic list_open_q;
  logic gen_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_snapshot_q <= 1'b0;
      copy_open_q    <= 1'b0;
      list_open_q    <= 1'b0;
      gen_wait_q     <= 1'b0;
    end else begin
      if (snapshot_i) begin
        any_snapshot_q <= 1'b1;
      end
      if (snapshot_i && boundary_i) begin
        copy_open_q <= 1'b1;
      end else if (copy_done_i) begin
        copy_open_q <= 1'b0;
      end
      if (onu_burst_valid_i) begin
        list_open_q <= 1'b1;
      end else if (rep_grant_valid && rep_grant_ready_i && rep_grant.last) begin
        list_open_q <= 1'b0;
      end
      if (gen_req_valid && gen_req_ready_i) begin
        gen_wait_q <= 1'b1;
      end else if (gen_rsp_valid_i) begin
        gen_wait_q <= 1'b0;
      end
    end
  end

  // Keep the inputs as the neighbouring units drive them
  always_comb begin
    if (rst_ni && init_q) begin
      assume (!snapshot_i || !any_snapshot_q || (pwr_frame_ready && !list_open_q && !copy_open_q));
      assume (!onu_copy_valid_i || copy_open_q);
      assume (!copy_done_i || copy_open_q);
      assume (!onu_burst_valid_i || (pwr_frame_ready && !list_open_q && !snapshot_i));
      assume (!gen_rsp_valid_i || gen_wait_q);
      assume (!wake_req_valid_i || (wake_req_i.stamp == epoch_last_q));
    end
  end

  gd_pwr #(
    .NUM_ONUS  (NUM_ONUS),
    .NUM_ALLOCS(NUM_ALLOCS)
  ) u_pwr (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .port_cfg_i       (port_cfg_i),
    .frame_evt_i      (frame_evt),
    .onu_copy_i       (onu_copy_i),
    .onu_copy_valid_i (onu_copy_valid_i),
    .copy_done_i      (copy_done_i),
    .pwr_cmd_i        (pwr_cmd_i),
    .pwr_cmd_valid_i  (pwr_cmd_valid_i),
    .pwr_sel_i        (pwr_sel_i),
    .pwr_status_o     (pwr_status),
    .wake_req_i       (wake_req_i),
    .wake_req_valid_i (wake_req_valid_i),
    .wake_drop_o      (wake_drop),
    .cal_start_i      (cal_start_i),
    .cal_ready_i      (cal_ready_i),
    .dyn_start_o      (dyn_start),
    .dyn_ready_o      (dyn_ready),
    .rep_start_i      (rep_start_i),
    .onu_awake_o      (onu_awake),
    .onu_awake_tag_o  (onu_awake_tag),
    .onu_gather_o     (onu_gather),
    .pwr_frame_ready_o(pwr_frame_ready),
    .onu_burst_i      (onu_burst_i),
    .onu_burst_valid_i(onu_burst_valid_i),
    .rep_grant_o      (rep_grant),
    .rep_grant_valid_o(rep_grant_valid),
    .rep_grant_ready_i(rep_grant_ready_i),
    .gen_req_index_o  (gen_req_index),
    .gen_req_valid_o  (gen_req_valid),
    .gen_req_ready_i  (gen_req_ready_i),
    .gen_rsp_gen_i    (gen_rsp_gen_i),
    .gen_rsp_valid_i  (gen_rsp_valid_i)
  );

endmodule
