// Reset synchronizer

`include "gd_assert.svh"

module gd_rst_sync #(
  parameter int unsigned STAGES = 2
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  logic [STAGES-1:0] stage_q;

  // Assert at once and release after STAGES clock edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = stage_q[STAGES-1];

  // Parameter checks
  `GD_ASSERT_PARAM(a_stages_param, STAGES >= 2 && STAGES <= 3)

endmodule
