// Formal harness of the wake intake

module fv_wake
  import gd_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 2,
  parameter int unsigned NUM_ONUS  = 4
) (
  input logic                       clk_i,
  input logic                       rst_ni,
  input logic                       init_done_i,
  input logic       [         63:0] wake_tdata_i,
  input logic                       wake_tvalid_i,
  input frame_evt_t [NUM_PORTS-1:0] frame_evt_i,
  input logic       [NUM_PORTS-1:0] port_on_i,
  input logic       [NUM_PORTS-1:0] port_drop_i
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

  logic                 wake_tready;
  wake_req_t            wake_req;
  logic [NUM_PORTS-1:0] wake_req_valid;
  logic [          1:0] wake_evt;

  gd_pwr_wake #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_ONUS (NUM_ONUS)
  ) u_wake (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .init_done_i     (init_done_i),
    .wake_tdata_i    (wake_tdata_i),
    .wake_tvalid_i   (wake_tvalid_i),
    .wake_tready_o   (wake_tready),
    .frame_evt_i     (frame_evt_i),
    .port_on_i       (port_on_i),
    .wake_req_o      (wake_req),
    .wake_req_valid_o(wake_req_valid),
    .port_drop_i     (port_drop_i),
    .wake_evt_o      (wake_evt)
  );

endmodule
