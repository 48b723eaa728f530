// Allocator pipelined multiplier

`include "gd_assert.svh"

module gd_alloc_mul #(
  parameter int unsigned A_W = 16,
  parameter int unsigned B_W = 16,
  parameter int unsigned SLICE_W = 4,
  parameter int unsigned SIDE_W = 1,
  localparam int unsigned Stages = (B_W + SLICE_W - 1) / SLICE_W,
  localparam int unsigned P_W = A_W + B_W
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              valid_i,
  input  logic [   A_W-1:0] a_i,
  input  logic [   B_W-1:0] b_i,
  input  logic [SIDE_W-1:0] side_i,
  output logic              valid_o,
  output logic [   P_W-1:0] product_o,
  output logic [SIDE_W-1:0] side_o,
  output logic              busy_o
);

  // Each stage adds one slice of b and retires SLICE_W final low bits
  localparam int unsigned PadW = Stages * SLICE_W;
  localparam int unsigned SumW = A_W + SLICE_W;

  logic [Stages-1:0] valid_q;
  logic [   A_W-1:0] a_q     [Stages];
  logic [  PadW-1:0] b_q     [Stages];
  logic [   A_W-1:0] high_q  [Stages];
  logic [  PadW-1:0] low_q   [Stages];
  logic [SIDE_W-1:0] side_q  [Stages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  for (genvar s = 0; s < Stages; s++) begin : g_stage
    logic              stage_valid;
    logic [   A_W-1:0] stage_a;
    logic [  PadW-1:0] stage_b;
    logic [   A_W-1:0] stage_high;
    logic [  PadW-1:0] stage_low;
    logic [SIDE_W-1:0] stage_side;
    logic [  SumW-1:0] sum;

    // Select the stage inputs
    if (s == 0) begin : g_first
      assign stage_valid = valid_i;
      assign stage_a     = a_i;
      assign stage_b     = PadW'(b_i);
      assign stage_high  = '0;
      assign stage_low   = '0;
      assign stage_side  = side_i;
    end else begin : g_next
      assign stage_valid = valid_q[s-1];
      assign stage_a     = a_q[s-1];
      assign stage_b     = b_q[s-1];
      assign stage_high  = high_q[s-1];
      assign stage_low   = low_q[s-1];
      assign stage_side  = side_q[s-1];
    end

    // Add one partial product to the running high part
    assign sum = SumW'(stage_high) + SumW'(stage_a) * SumW'(stage_b[s*SLICE_W+:SLICE_W]);

    always_ff @(posedge clk_i) begin
      if (stage_valid) begin
        a_q[s]    <= stage_a;
        b_q[s]    <= stage_b;
        high_q[s] <= sum[SumW-1:SLICE_W];
        low_q[s]  <= stage_low;
        low_q[s][s*SLICE_W+:SLICE_W] <= sum[SLICE_W-1:0];
        side_q[s] <= stage_side;
      end
    end
  end

  assign valid_o   = valid_q[Stages-1];
  assign product_o = P_W'({high_q[Stages-1], low_q[Stages-1]});
  assign side_o    = side_q[Stages-1];
  assign busy_o    = valid_i | (|valid_q);

  // Parameter checks
  `GD_ASSERT_PARAM(a_stages_param, Stages >= 2)
  `GD_ASSERT_PARAM(a_width_param, A_W > 0 && B_W > 0 && SLICE_W > 0)

  // Input checks
  `GD_ASSERT_KNOWN(a_valid_known, valid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_operands_known, {a_i, b_i}, valid_i, clk_i, rst_ni)

endmodule
