// Allocator wire word conversion

`include "gd_assert.svh"

module gd_alloc_wire
  import gd_pkg::*;
#(
  parameter bit TO_WIRE = 1'b1,
  parameter int unsigned SIDE_W = 1
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     valid_i,
  input  logic                     fec_i,
  input  wire_words_t              words_i,
  input  logic        [SIDE_W-1:0] side_i,
  output logic                     valid_o,
  output wire_words_t              words_o,
  output logic        [SIDE_W-1:0] side_o,
  output logic                     busy_o
);

  // Codeword payload of the conversion
  localparam int unsigned Divisor = TO_WIRE ? FecData : FecData + FecParity;

  // Quotient estimate width, two guard bits and the remainder window
  localparam int unsigned GuardW = 2;
  localparam int unsigned TermW = WireW - 4 + GuardW;
  localparam int unsigned QuotW = WireW - 4;
  localparam int unsigned RemW = 8;
  localparam int unsigned ResultW = WireW + 2;

  logic        [        3:0] valid_q;
  logic        [ SIDE_W-1:0] side_q             [4];
  wire_words_t               words_q            [3];
  logic                      fec_q              [3];

  logic        [  TermW-1:0] plus_d;
  logic        [  TermW-1:0] minus_d;
  logic        [  TermW-1:0] plus_q;
  logic        [  TermW-1:0] minus_q;
  logic        [  TermW-1:0] estimate;
  logic        [  QuotW-1:0] quot_d;
  logic        [  QuotW-1:0] quot_q;
  logic        [   RemW-1:0] quot_times_divisor;
  logic        [   RemW-1:0] rem;
  logic signed [     RemW:0] rem_signed;
  logic signed [        2:0] adjust_d;
  logic signed [        2:0] adjust_q;
  logic        [ResultW-1:0] partial_d;
  logic        [ResultW-1:0] partial_q;
  logic        [ResultW-1:0] result;
  wire_words_t               words_d;

  // Estimate the quotient from the constant reciprocal in signed digits
  if (TO_WIRE) begin : g_div54
    // 2^19 / 54 rounds down to 9709 = 2^13 + 2^11 - 2^9 - 2^4 - 2^2 + 2^0
    assign plus_d  = TermW'(words_i >> 4) + TermW'(words_i >> 6) + TermW'(words_i >> 17);
    assign minus_d = TermW'(words_i >> 8) + TermW'(words_i >> 13) + TermW'(words_i >> 15);
  end else begin : g_div62
    // 2^19 / 62 rounds down to 8456 = 2^13 + 2^8 + 2^3
    assign plus_d  = TermW'(words_i >> 4) + TermW'(words_i >> 9) + TermW'(words_i >> 14);
    assign minus_d = '0;
  end

  // Stage 1 partial sums
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      plus_q     <= plus_d;
      minus_q    <= minus_d;
      words_q[0] <= words_i;
      fec_q[0]   <= fec_i;
      side_q[0]  <= side_i;
    end
  end

  // Stage 2 quotient estimate, within one of the true quotient
  assign estimate = plus_q - minus_q;
  assign quot_d   = fec_q[0] ? QuotW'(estimate >> GuardW) : '0;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      quot_q     <= quot_d;
      words_q[1] <= words_q[0];
      fec_q[1]   <= fec_q[0];
      side_q[1]  <= side_q[0];
    end
  end

  // Stage 3 remainder of the estimate, taken modulo 256
  assign quot_times_divisor = RemW'(quot_q) * RemW'(Divisor);
  assign rem = RemW'(words_q[1]) - quot_times_divisor;
  assign rem_signed = (RemW + 1)'($signed(rem));

  // Correct the estimate and round the quotient up
  always_comb begin
    adjust_d = 3'sd0;
    if (fec_q[1]) begin
      if (rem_signed < 0) begin
        adjust_d = (rem_signed == -$signed((RemW + 1)'(Divisor))) ? -3'sd1 : 3'sd0;
      end else if (rem >= RemW'(Divisor)) begin
        adjust_d = (rem == RemW'(Divisor)) ? 3'sd1 : 3'sd2;
      end else begin
        adjust_d = (rem != '0) ? 3'sd1 : 3'sd0;
      end
    end
  end

  if (TO_WIRE) begin : g_partial_add
    assign partial_d = ResultW'(words_q[1]) + ResultW'({quot_q, 3'b000});
  end else begin : g_partial_sub
    assign partial_d = ResultW'(words_q[1]) - ResultW'({quot_q, 3'b000});
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      adjust_q   <= adjust_d;
      partial_q  <= partial_d;
      words_q[2] <= words_q[1];
      fec_q[2]   <= fec_q[1];
      side_q[2]  <= side_q[1];
    end
  end

  // Stage 4 apply the correction, clamping the payload at zero
  if (TO_WIRE) begin : g_result_add
    assign result  = partial_q + ResultW'({{(ResultW - 6) {adjust_q[2]}}, adjust_q, 3'b000});
    assign words_d = WireW'(result);
  end else begin : g_result_sub
    assign result  = partial_q - ResultW'({{(ResultW - 6) {adjust_q[2]}}, adjust_q, 3'b000});
    assign words_d = result[ResultW-1] ? '0 : WireW'(result);
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      words_o   <= words_d;
      side_q[3] <= side_q[2];
    end
  end

  assign valid_o = valid_q[3];
  assign side_o  = side_q[3];
  assign busy_o  = valid_i | (|valid_q);

  // Conversion checks
  `GD_ASSERT_KNOWN(a_valid_known, valid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_words_known, words_i, valid_i, clk_i, rst_ni)
  `GD_ASSERT(a_rem_window, valid_q[1] && fec_q[1] |-> (rem_signed >= -$signed((RemW + 1)'(Divisor))
                           ) && (rem_signed < $signed((RemW + 1)'(2 * Divisor))), clk_i, rst_ni)
  `GD_ASSERT(a_wire_fits, valid_q[2] && TO_WIRE |-> !result[ResultW-1] && (result < (1 << WireW)),
             clk_i, rst_ni)
  `GD_ASSERT(a_identity, valid_q[2] && !fec_q[2] |-> (words_d == words_q[2]), clk_i, rst_ni)

endmodule
