// Formal harness of gd_rpt

module fv_rpt
  import gd_pkg::*;
(
  input logic              clk_i,
  input logic              rst_ni,
  input logic              init_done_i,
  input port_cfg_t         port_cfg_i,
  input frame_evt_t        frame_evt_i,
  input logic       [63:0] rpt_tdata_i,
  input logic              rpt_tvalid_i,
  input logic              est_rec_ready_i,
  input logic              rng_ready_i
);

  // Keep snapshots apart and the receivers taking items, as gd_est and gd_qwin do
  localparam int unsigned SnapshotGap = 8;
  localparam int unsigned StallMax = 3;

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

  // Count the cycles since the last snapshot and the stalls of each receiver
  logic [5:0] since_q;
  logic [2:0] rec_stall_q;
  logic [2:0] rng_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q     <= '1;
      rec_stall_q <= '0;
      rng_stall_q <= '0;
    end else begin
      since_q     <= frame_evt_i.snapshot ? '0 : ((since_q == '1) ? since_q : since_q + 1'b1);
      rec_stall_q <= est_rec_ready_i ? '0 : rec_stall_q + 1'b1;
      rng_stall_q <= rng_ready_i ? '0 : rng_stall_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && init_q) begin
      assume (!frame_evt_i.snapshot || (32'(since_q) >= SnapshotGap - 1));
      assume (32'(rec_stall_q) < StallMax);
      assume (32'(rng_stall_q) < StallMax);
    end
  end

  est_rec_t    est_rec;
  logic        est_rec_valid;
  rng_result_t rng;
  logic        rng_valid;
  logic        rpt_tready;
  port_evt_t   port_evt;

  gd_rpt #(
    .PORT(0)
  ) u_rpt (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .init_done_i    (init_done_i),
    .port_cfg_i     (port_cfg_i),
    .frame_evt_i    (frame_evt_i),
    .rpt_tdata_i    (rpt_tdata_i),
    .rpt_tvalid_i   (rpt_tvalid_i),
    .rpt_tready_o   (rpt_tready),
    .est_rec_o      (est_rec),
    .est_rec_valid_o(est_rec_valid),
    .est_rec_ready_i(est_rec_ready_i),
    .rng_o          (rng),
    .rng_valid_o    (rng_valid),
    .rng_ready_i    (rng_ready_i),
    .port_evt_o     (port_evt)
  );

endmodule
