// Formal harness of gd_hint

module fv_hint
  import gd_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 2
) (
  input logic                                       clk_i,
  input logic                                       rst_ni,
  input logic                                       init_done_i,
  input logic       [         63:0]                 hint_tdata_i,
  input logic                                       hint_tvalid_i,
  input frame_evt_t [NUM_PORTS-1:0]                 frame_evt_i,
  input cal_ll_t    [NUM_PORTS-1:0][CalEntries-1:0] ll_view_i,
  input logic       [NUM_PORTS-1:0]                 copy_busy_i,
  input logic       [NUM_PORTS-1:0]                 port_on_i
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

  // Tie the epoch of each port to its frame number, so that the store write relates to the
  // hint by equalities, which the prover finds quickly. The test-hint bench keeps the two
  // apart and checks the epoch arithmetic.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      assume (frame_evt_i[p].epoch == frame_evt_i[p].map_frame);
    end
  end

  logic                        hint_tready;
  hint_write_t [NUM_PORTS-1:0] hint_write;
  logic        [NUM_PORTS-1:0] hint_write_valid;
  logic        [          4:0] hint_evt;

  gd_hint #(
    .NUM_PORTS(NUM_PORTS)
  ) u_hint (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .init_done_i       (init_done_i),
    .hint_tdata_i      (hint_tdata_i),
    .hint_tvalid_i     (hint_tvalid_i),
    .hint_tready_o     (hint_tready),
    .frame_evt_i       (frame_evt_i),
    .ll_view_i         (ll_view_i),
    .copy_busy_i       (copy_busy_i),
    .port_on_i         (port_on_i),
    .hint_write_o      (hint_write),
    .hint_write_valid_o(hint_write_valid),
    .hint_evt_o        (hint_evt)
  );

endmodule
