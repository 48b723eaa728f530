// FEC word conversions

`include "gd_assert.svh"

module gd_burst_wire
  import gd_pkg::*;
  import gd_burst_pkg::*;
#(
  parameter int unsigned TAG_W = 1
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    valid_i,
  input  logic                    payload_i,
  input  logic                    fec_i,
  input  wire_words_t             value_i,
  input  logic        [TAG_W-1:0] tag_i,
  output logic                    valid_o,
  output wire_calc_t              value_o,
  output logic        [TAG_W-1:0] tag_o
);

  // With payload_i set the unit gives the wire words W(value) of a payload, and otherwise the
  // payload P(value) that fits in value wire words. The quotient floor(z * M / 2^17) of the
  // constant multiply is exact or one low for z below 2^17, so one correction step follows.
  // W saturates for payloads of 2^16 words and more, which fit in no frame.
  localparam int unsigned ZW = 17;
  localparam int unsigned QW = 12;
  localparam int unsigned ProdW = 29;
  localparam int unsigned Shift = 17;

  typedef logic [ZW-1:0] z_t;
  typedef logic [QW-1:0] quot_t;

  // Fields that ride along every stage
  typedef struct packed {
    logic             valid;
    logic             payload;
    logic             fec;
    logic             big;
    wire_words_t      value;
    logic [TAG_W-1:0] tag;
  } side_t;

  side_t                   s1_q;
  side_t                   s2_q;
  side_t                   s3_q;
  side_t                   s4_q;
  side_t                   s5_q;
  side_t                   s6_q;
  logic                    valid7_q;
  logic        [TAG_W-1:0] tag7_q;
  z_t                      z1_q;
  logic        [      6:0] z2_q;
  logic        [      6:0] z3_q;
  logic        [      6:0] z4_q;
  logic        [     21:0] a2_q;
  logic        [     21:0] b2_q;
  logic        [     17:0] e2_q;
  logic        [     17:0] e3_q;
  logic        [     26:0] c3_q;
  logic        [   QW-1:0] dh4_q;
  logic        [      1:0] borrow4_q;
  quot_t                   q05_q;
  logic        [      6:0] r5_q;
  quot_t                   q6_q;
  wire_calc_t              out7_q;

  side_t                   side_in;
  z_t                      z1_d;
  logic        [     21:0] a2_d;
  logic        [     21:0] b2_d;
  logic        [     17:0] e2_d;
  logic        [     26:0] c3_d;
  logic        [     21:0] z2_wide;
  logic        [ProdW-1:0] d4_full;
  logic        [     18:0] dl4_d;
  logic        [      1:0] borrow5;
  quot_t                   q05_d;
  logic        [      6:0] mul5;
  logic        [      6:0] r5_d;
  logic        [      6:0] divisor6;
  quot_t                   q6_d;
  logic        [   ZW+1:0] wide7;
  logic signed [   ZW+1:0] diff7;
  wire_calc_t              out7_d;

  // Take the input
  always_comb begin
    side_in         = '0;
    side_in.valid   = valid_i;
    side_in.payload = payload_i;
    side_in.fec     = fec_i;
    side_in.big     = (value_i[WireW-1:16] != '0);
    side_in.value   = value_i;
    side_in.tag     = tag_i;
  end

  // Stage 1: bias for the ceiling
  assign z1_d    = ZW'(value_i[15:0]) + (payload_i ? ZW'(FecData - 1) : ZW'(62 - 1));

  // Stage 2: partial products, z * M = (A << 8) + (B << 2) - E
  assign z2_wide = 22'(z1_q);

  always_comb begin
    if (s1_q.payload) begin
      a2_d = (z2_wide << 3) + z2_wide;
      b2_d = (z2_wide << 5) - z2_wide;
      e2_d = 18'(z1_q);
    end else begin
      a2_d = z2_wide << 3;
      b2_d = (z2_wide << 4) + z2_wide;
      e2_d = 18'(z1_q) << 1;
    end
  end

  // Stage 3: combine A and B
  assign c3_d    = 27'({a2_q, 6'b0}) + 27'(b2_q);

  // Stage 4: split the product at the quotient point and start the subtraction of E
  assign d4_full = {c3_q, 2'b0};
  assign dl4_d   = {2'b0, d4_full[Shift-1:0]} - {1'b0, e3_q};

  // Only the borrow of the low part is kept
  logic [Shift-1:0] unused_low;
  assign unused_low = dl4_d[Shift-1:0];

  // Stage 5: estimated quotient and the low bits of its remainder
  assign borrow5    = borrow4_q;
  always_comb begin
    q05_d = dh4_q + {{(QW - 2) {borrow5[1]}}, borrow5};
    if (s4_q.payload) begin
      mul5 = 7'((q05_d[6:0] << 6) - (q05_d[6:0] << 3) - (q05_d[6:0] << 1));
    end else begin
      mul5 = 7'((q05_d[6:0] << 6) - (q05_d[6:0] << 1));
    end
    r5_d = z4_q - mul5;
  end

  // Stage 6: correct the quotient
  assign divisor6 = s5_q.payload ? 7'(FecData) : 7'd62;
  assign q6_d     = q05_q + QW'(r5_q >= divisor6);

  // Stage 7: apply the parity words
  always_comb begin
    wide7  = '0;
    diff7  = '0;
    out7_d = '0;
    if (!s6_q.fec) begin
      out7_d = (s6_q.value > WireW'(wire_calc_t'('1))) ? '1 : wire_calc_t'(s6_q.value);
    end else if (s6_q.payload) begin
      wide7  = (ZW + 2)'(s6_q.value[15:0]) + ((ZW + 2)'(q6_q) << 3);
      out7_d = (s6_q.big || wide7 > (ZW + 2)'(wire_calc_t'('1))) ? '1 : wire_calc_t'(wide7);
    end else begin
      diff7  = signed'((ZW + 2)'(s6_q.value[15:0])) - signed'((ZW + 2)'(q6_q) << 3);
      out7_d = (diff7 < 0) ? '0 : wire_calc_t'(diff7);
    end
  end

  // Advance the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q      <= '0;
      s2_q      <= '0;
      s3_q      <= '0;
      s4_q      <= '0;
      s5_q      <= '0;
      s6_q      <= '0;
      valid7_q  <= 1'b0;
      tag7_q    <= '0;
      z1_q      <= '0;
      z2_q      <= '0;
      z3_q      <= '0;
      z4_q      <= '0;
      a2_q      <= '0;
      b2_q      <= '0;
      e2_q      <= '0;
      e3_q      <= '0;
      c3_q      <= '0;
      dh4_q     <= '0;
      borrow4_q <= '0;
      q05_q     <= '0;
      r5_q      <= '0;
      q6_q      <= '0;
      out7_q    <= '0;
    end else begin
      s1_q      <= side_in;
      s2_q      <= s1_q;
      s3_q      <= s2_q;
      s4_q      <= s3_q;
      s5_q      <= s4_q;
      s6_q      <= s5_q;
      valid7_q  <= s6_q.valid;
      tag7_q    <= s6_q.tag;
      z1_q      <= z1_d;
      z2_q      <= z1_q[6:0];
      z3_q      <= z2_q;
      z4_q      <= z3_q;
      a2_q      <= a2_d;
      b2_q      <= b2_d;
      e2_q      <= e2_d;
      e3_q      <= e2_q;
      c3_q      <= c3_d;
      dh4_q     <= d4_full[ProdW-1:Shift];
      borrow4_q <= dl4_d[18:17];
      q05_q     <= q05_d;
      r5_q      <= r5_d;
      q6_q      <= q6_d;
      out7_q    <= out7_d;
    end
  end

  assign valid_o = valid7_q;
  assign value_o = out7_q;
  assign tag_o   = tag7_q;

  // Interface checks
  `GD_ASSERT_KNOWN(a_valid_known, valid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_value_known, value_i, valid_i, clk_i, rst_ni)
  `GD_ASSERT(a_price_range, (valid_i && fec_i && !payload_i) |-> (value_i[WireW-1:16] == '0),
             clk_i, rst_ni)

endmodule
