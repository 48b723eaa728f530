// Allocator bin and sub-bin scan

`include "gd_assert.svh"

module gd_alloc_scan
  import gd_pkg::*;
  import gd_alloc_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic                                  start_i,
  input  logic                                  sub_mode_i,
  input  cap_t                                  cap_i,
  input  cap_t                                  want_base_i,
  input  logic [WeightSumW-1:0]                 weight_base_i,
  input  logic [      BinW-1:0]                 base_bin_i,
  output logic                                  read_o,
  output logic [      BinW-1:0]                 read_bin_o,
  input  logic [           1:0][  BinWantW-1:0] read_want_i,
  input  logic [           1:0][BinWeightW-1:0] read_weight_i,
  output logic                                  done_o,
  output logic                                  found_o,
  output logic [      BinW-1:0]                 index_o,
  output cap_t                                  want_o,
  output logic [WeightSumW-1:0]                 weight_o,
  output logic                                  busy_o
);

  // Edge of a bin or sub-bin is (128 + 64 m + k) << (e - 7)
  localparam int unsigned EdgeMantW = 8;
  localparam int unsigned ProductW = EdgeMantW + WeightSumW;
  localparam int unsigned ScanExpW = 6;

  typedef logic [ScanW-1:0] scan_sum_t;
  typedef logic [WeightSumW-1:0] weight_sum_t;

  // Issue
  logic                                          issue_q;
  logic        [       BinW-1:0]                 issue_bin_q;
  logic                                          sub_mode_q;
  cap_t                                          cap_q;
  logic        [       BinW-1:0]                 base_bin_q;

  // Stage A bin reads
  logic                                          a_valid_q;
  logic        [       BinW-1:0]                 a_bin_q;
  logic        [            1:0][     ScanW-1:0] a_want_q;
  logic        [            1:0][BinWeightW-1:0] a_weight_q;

  // Stage B both pipelines added
  logic                                          b_valid_q;
  logic        [       BinW-1:0]                 b_bin_q;
  scan_sum_t                                     b_want_q;
  weight_sum_t                                   b_weight_q;
  logic        [        ScanW:0]                 b_want_sum;

  // Stage C sums below the bin
  logic                                          c_valid_q;
  logic        [       BinW-1:0]                 c_bin_q;
  scan_sum_t                                     c_want_q;
  weight_sum_t                                   c_weight_q;
  scan_sum_t                                     acc_want_q;
  weight_sum_t                                   acc_weight_q;
  logic        [        ScanW:0]                 acc_want_sum;

  // Stage D edge times weight
  logic                                          d_valid_q;
  logic        [       BinW-1:0]                 d_bin_q;
  scan_sum_t                                     d_want_q;
  weight_sum_t                                   d_weight_q;
  logic        [   ProductW-1:0]                 d_product_q;
  logic signed [     ScanExpW:0]                 d_shift_q;
  logic        [       BinW-1:0]                 edge_bin;
  logic        [   ScanExpW-1:0]                 edge_exp;
  logic        [  EdgeMantW-1:0]                 edge_mant;

  // Stage E scaled term
  logic                                          e_valid_q;
  logic        [       BinW-1:0]                 e_bin_q;
  scan_sum_t                                     e_want_q;
  weight_sum_t                                   e_weight_q;
  scan_sum_t                                     e_term_q;
  scan_sum_t                                     term_d;
  logic        [ProductW+11-1:0]                 term_wide;

  // Stage F compare and keep the highest bin that fits
  logic        [        ScanW:0]                 level_sum;
  logic                                          fits;
  logic                                          found_q;
  logic        [       BinW-1:0]                 index_q;
  cap_t                                          want_q;
  weight_sum_t                                   weight_q;
  logic                                          done_q;

  // Clamp a bin sum to the scan width
  function automatic scan_sum_t clamp_want(logic [BinWantW-1:0] value);
    return (value >> ScanW) != '0 ? '1 : ScanW'(value);
  endfunction

  // Walk the bins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q     <= 1'b0;
      issue_bin_q <= '0;
      sub_mode_q  <= 1'b0;
      cap_q       <= '0;
      base_bin_q  <= '0;
    end else if (start_i) begin
      issue_q     <= 1'b1;
      issue_bin_q <= '0;
      sub_mode_q  <= sub_mode_i;
      cap_q       <= cap_i;
      base_bin_q  <= base_bin_i;
    end else if (issue_q) begin
      issue_bin_q <= issue_bin_q + 1'b1;
      if (issue_bin_q == BinW'(NumBins - 1)) begin
        issue_q <= 1'b0;
      end
    end
  end

  // Name each bin one cycle ahead of its issue, since the histogram answers a cycle later
  assign read_o     = start_i | (issue_q & (issue_bin_q != BinW'(NumBins - 1)));
  assign read_bin_o = issue_q ? issue_bin_q + 1'b1 : '0;

  // Valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
    end else begin
      a_valid_q <= issue_q;
      b_valid_q <= a_valid_q;
      c_valid_q <= b_valid_q;
      d_valid_q <= c_valid_q;
      e_valid_q <= d_valid_q;
    end
  end

  // Stage A read both histograms
  always_ff @(posedge clk_i) begin
    if (issue_q) begin
      a_bin_q     <= issue_bin_q;
      a_want_q[0] <= clamp_want(read_want_i[0]);
      a_want_q[1] <= clamp_want(read_want_i[1]);
      a_weight_q  <= read_weight_i;
    end
  end

  // Stage B add the pipelines
  assign b_want_sum = (ScanW + 1)'(a_want_q[0]) + (ScanW + 1)'(a_want_q[1]);

  always_ff @(posedge clk_i) begin
    if (a_valid_q) begin
      b_bin_q    <= a_bin_q;
      b_want_q   <= b_want_sum[ScanW] ? '1 : b_want_sum[ScanW-1:0];
      b_weight_q <= WeightSumW'(a_weight_q[0]) + WeightSumW'(a_weight_q[1]);
    end
  end

  // Stage C running sums below the bin
  assign acc_want_sum = (ScanW + 1)'(acc_want_q) + (ScanW + 1)'(b_want_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_want_q   <= '0;
      acc_weight_q <= '0;
    end else if (start_i) begin
      acc_want_q   <= ScanW'(want_base_i);
      acc_weight_q <= weight_base_i;
    end else if (b_valid_q) begin
      acc_want_q   <= acc_want_sum[ScanW] ? '1 : acc_want_sum[ScanW-1:0];
      acc_weight_q <= acc_weight_q - b_weight_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_q) begin
      c_bin_q    <= b_bin_q;
      c_want_q   <= acc_want_q;
      c_weight_q <= acc_weight_q;
    end
  end

  // Stage D multiply the weight above by the edge mantissa
  assign edge_bin  = sub_mode_q ? base_bin_q : c_bin_q;
  assign edge_exp  = ScanExpW'((7'(edge_bin) + 7'd8) >> 1);
  assign edge_mant = {1'b1, edge_bin[0], sub_mode_q ? c_bin_q : 6'd0};

  always_ff @(posedge clk_i) begin
    if (c_valid_q) begin
      d_bin_q     <= c_bin_q;
      d_want_q    <= c_want_q;
      d_weight_q  <= c_weight_q;
      d_product_q <= ProductW'(edge_mant) * ProductW'(c_weight_q);
      d_shift_q   <= $signed({1'b0, edge_exp}) - $signed((ScanExpW + 1)'(24));
    end
  end

  // Stage E scale by the edge exponent, clamping at the scan width
  assign term_wide = (d_shift_q < 0) ? (ProductW + 11)'(d_product_q >> (-d_shift_q)) :
                                       (ProductW + 11)'(d_product_q) << d_shift_q;
  assign term_d = (term_wide >> ScanW) != '0 ? '1 : ScanW'(term_wide);

  always_ff @(posedge clk_i) begin
    if (d_valid_q) begin
      e_bin_q    <= d_bin_q;
      e_want_q   <= d_want_q;
      e_weight_q <= d_weight_q;
      e_term_q   <= term_d;
    end
  end

  // Stage F keep the highest bin whose level sum fits
  assign level_sum = (ScanW + 1)'(e_want_q) + (ScanW + 1)'(e_term_q);
  assign fits      = level_sum <= (ScanW + 1)'(cap_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_q  <= 1'b0;
      index_q  <= '0;
      want_q   <= '0;
      weight_q <= '0;
      done_q   <= 1'b0;
    end else begin
      done_q <= e_valid_q & (e_bin_q == BinW'(NumBins - 1));
      if (start_i) begin
        found_q  <= 1'b0;
        index_q  <= '0;
        want_q   <= '0;
        weight_q <= '0;
      end else if (e_valid_q && fits) begin
        found_q  <= 1'b1;
        index_q  <= e_bin_q;
        want_q   <= CapW'(e_want_q);
        weight_q <= e_weight_q;
      end
    end
  end

  assign done_o   = done_q;
  assign found_o  = found_q;
  assign index_o  = index_q;
  assign want_o   = want_q;
  assign weight_o = weight_q;
  assign busy_o   = issue_q | a_valid_q | b_valid_q | c_valid_q | d_valid_q | e_valid_q;

  // Scan checks
  `GD_ASSERT_KNOWN(a_start_known, start_i, clk_i, rst_ni)
  `GD_ASSERT(a_start_idle, start_i |-> !busy_o, clk_i, rst_ni)
  `GD_ASSERT(a_read_ahead, read_o |=> issue_q && (issue_bin_q == $past(read_bin_o)), clk_i, rst_ni)
  `GD_ASSERT(a_weight_no_underflow, b_valid_q |-> (b_weight_q <= acc_weight_q), clk_i, rst_ni)
  `GD_ASSERT(a_fit_exact, e_valid_q && fits |-> (e_want_q <= ScanW'(cap_q)), clk_i, rst_ni)
  `GD_ASSERT(a_sub_base, start_i && sub_mode_i |-> (32'(base_bin_i) >= MinRefineBin), clk_i, rst_ni)

endmodule
