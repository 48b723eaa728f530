// Initialization sweep counter

`include "gd_assert.svh"

module gd_init_sweep #(
  parameter  int unsigned DEPTH  = 64,
  localparam int unsigned IndexW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  output logic              active_o,
  output logic [IndexW-1:0] index_o
);

  logic              active_q;
  logic [IndexW-1:0] index_q;

  // Visit every entry once after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b1;
      index_q  <= '0;
    end else if (active_q) begin
      index_q <= index_q + 1'b1;
      if (index_q == IndexW'(DEPTH - 1)) begin
        active_q <= 1'b0;
      end
    end
  end

  assign active_o = active_q;
  assign index_o  = index_q;

  `GD_ASSERT_PARAM(a_depth_param, DEPTH > 0)
  `GD_ASSERT(a_done_stays, !active_q |=> !active_q, clk_i, rst_ni)

endmodule
