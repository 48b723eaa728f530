// Two-level ONU search

`include "gd_assert.svh"

module gd_pwr_pick
  import gd_pkg::*;
#(
  parameter int unsigned NUM_ONUS = 256
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        load_i,
  input  logic [        NUM_ONUS-1:0] bits_i,
  input  logic                        take_i,
  output logic                        valid_o,
  output logic [$clog2(NUM_ONUS)-1:0] onu_o
);

  localparam int unsigned GroupW = (NUM_ONUS >= 16) ? 16 : NUM_ONUS;
  localparam int unsigned Groups = NUM_ONUS / GroupW;
  localparam int unsigned BitW = $clog2(GroupW);
  localparam int unsigned GroupIdxW = (Groups > 1) ? $clog2(Groups) : 1;

  logic [NUM_ONUS-1:0]             bits_q;

  // Summarize each group
  logic [  Groups-1:0][GroupW-1:0] group_bits;
  logic [  Groups-1:0]             group_any;

  assign group_bits = bits_q;

  for (genvar g = 0; g < Groups; g++) begin : g_group
    assign group_any[g] = |group_bits[g];
  end

  // Find the lowest group, then the lowest bit in it
  logic [GroupIdxW-1:0] group;
  logic [   GroupW-1:0] lane_bits;
  logic [     BitW-1:0] lane;

  always_comb begin
    group = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        group = GroupIdxW'(g);
      end
    end
  end

  assign lane_bits = group_bits[group];

  always_comb begin
    lane = '0;
    for (int b = GroupW - 1; b >= 0; b--) begin
      if (lane_bits[b]) begin
        lane = BitW'(b);
      end
    end
  end

  assign valid_o = |group_any;
  assign onu_o   = $clog2(NUM_ONUS)'(32'(group) * GroupW + 32'(lane));

  // Load a new set or clear the bit taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q <= '0;
    end else if (load_i) begin
      bits_q <= bits_i;
    end else if (take_i) begin
      bits_q[onu_o] <= 1'b0;
    end
  end

  // Search checks
  `GD_ASSERT_PARAM(a_groups_param, Groups * GroupW == NUM_ONUS)
  `GD_ASSERT(a_take_valid, take_i |-> valid_o, clk_i, rst_ni)
  `GD_ASSERT(a_pick_set, valid_o |-> bits_q[onu_o], clk_i, rst_ni)
  `GD_ASSERT(a_pick_lowest, valid_o |-> ((bits_q & ((NUM_ONUS'(1) << onu_o) - 1'b1)) == '0), clk_i,
             rst_ni)

endmodule
