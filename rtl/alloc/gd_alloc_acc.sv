// Allocator two-lane exact accumulator

`include "gd_assert.svh"

module gd_alloc_acc #(
  parameter int unsigned IN_W  = 19,
  parameter int unsigned SUM_W = 29,
  parameter int unsigned LOW_W = 22
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       clear_i,
  input  logic [      1:0]           valid_i,
  input  logic [      1:0][IN_W-1:0] value_i,
  output logic [SUM_W-1:0]           sum_o,
  output logic                       busy_o
);

  // The high part takes the carry of the low part one cycle later
  localparam bit Split = SUM_W > LOW_W;
  localparam int unsigned LowW = Split ? LOW_W : SUM_W;
  localparam int unsigned HighW = Split ? SUM_W - LOW_W : 1;

  logic             pair_valid_q;
  logic [   IN_W:0] pair_q;
  logic [ LowW-1:0] low_q;
  logic             carry_q;
  logic [HighW-1:0] high_q;
  logic [   LowW:0] low_sum;

  // Add the two lanes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
      pair_q       <= '0;
    end else if (clear_i) begin
      pair_valid_q <= 1'b0;
      pair_q       <= '0;
    end else begin
      pair_valid_q <= |valid_i;
      if (|valid_i) begin
        pair_q <= (valid_i[0] ? (IN_W + 1)'(value_i[0]) : '0) +
                  (valid_i[1] ? (IN_W + 1)'(value_i[1]) : '0);
      end
    end
  end

  // Accumulate the low part and carry into the high part
  assign low_sum = (LowW + 1)'(low_q) + (LowW + 1)'(pair_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q   <= '0;
      carry_q <= 1'b0;
      high_q  <= '0;
    end else if (clear_i) begin
      low_q   <= '0;
      carry_q <= 1'b0;
      high_q  <= '0;
    end else begin
      if (pair_valid_q) begin
        low_q <= low_sum[LowW-1:0];
      end
      carry_q <= pair_valid_q & low_sum[LowW];
      if (carry_q) begin
        high_q <= high_q + 1'b1;
      end
    end
  end

  if (Split) begin : g_split
    assign sum_o = {high_q, low_q};
  end else begin : g_low
    logic unused_high;

    assign unused_high = ^high_q;
    assign sum_o       = low_q;
  end

  assign busy_o = pair_valid_q | carry_q;

  // Width checks
  `GD_ASSERT_PARAM(a_low_param, LowW > IN_W)
  `GD_ASSERT_KNOWN(a_valid_known, valid_i, clk_i, rst_ni)
  if (!Split) begin : g_check_low
    `GD_ASSERT(a_low_fits, !carry_q, clk_i, rst_ni)
  end
  `GD_ASSERT(a_high_no_wrap, carry_q |-> (high_q != '1), clk_i, rst_ni)

endmodule
