// Allocator weighted share and credit

`include "gd_assert.svh"

module gd_alloc_share
  import gd_pkg::*;
  import gd_alloc_pkg::*;
#(
  parameter int unsigned SIDE_W = 1
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          pool_load_i,
  input  logic        [  FractionW-1:0] pool_init_i,
  input  logic                          all_fit_i,
  input  logic        [     LevelW-1:0] level_i,
  input  logic        [LevelShiftW-1:0] shift_i,
  input  logic                          valid_i,
  input  logic                          member_i,
  input  work_t                         entry_i,
  input  logic        [     SIDE_W-1:0] side_i,
  output logic                          valid_o,
  output logic                          member_o,
  output wire_words_t                   grant_o,
  output credit_t                       credit_o,
  output work_t                         entry_o,
  output logic        [     SIDE_W-1:0] side_o,
  output logic        [      PoolW-1:0] pool_o,
  output logic                          busy_o
);

  localparam int unsigned ShiftedW = ShareProductW + MaxLevelShift;
  localparam int unsigned FloorW = WireW + 1;
  localparam logic [CreditW:0] CreditMax = {1'b0, {CreditW{1'b1}}};
  localparam logic [CreditW:0] WordFraction = (CreditW + 1)'(1 << FractionW);

  // Words carried beside the multiply
  typedef struct packed {
    logic              member;
    work_t             entry;
    logic [SIDE_W-1:0] side;
  } share_side_t;

  logic                            mul_valid;
  logic                            mul_busy;
  logic        [ShareProductW-1:0] product;
  share_side_t                     mul_side;

  // Stage 5 floor and fraction of the share
  logic                            split_valid_q;
  logic                            split_fits_q;
  wire_words_t                     split_floor_q;
  wire_words_t                     split_floor_up_q;
  logic        [    FractionW-1:0] split_fraction_q;
  share_side_t                     split_side_q;
  logic        [     ShiftedW-1:0] shifted;
  logic        [       FloorW-1:0] floor_sat;

  // Stage 6 pool and credit
  logic                            out_valid_q;
  logic                            out_member_q;
  wire_words_t                     out_grant_q;
  credit_t                         out_credit_q;
  work_t                           out_entry_q;
  logic        [       SIDE_W-1:0] out_side_q;
  logic        [        PoolW-1:0] pool_q;
  logic        [          PoolW:0] pool_sum;
  logic        [        CreditW:0] credit_sum;
  logic                            carry_word;
  logic                            fits;
  wire_words_t                     grant_d;
  credit_t                         credit_d;

  // Multiply the level by the weight
  gd_alloc_mul #(
    .A_W    (LevelW),
    .B_W    (LevelW),
    .SLICE_W(4),
    .SIDE_W ($bits(share_side_t))
  ) u_mul (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (valid_i),
    .a_i      (level_i),
    .b_i      (LevelW'(entry_i.weight)),
    .side_i   ({member_i, entry_i, side_i}),
    .valid_o  (mul_valid),
    .product_o(product),
    .side_o   (mul_side),
    .busy_o   (mul_busy)
  );

  // Restore the level scale, take the whole words and the top eight fraction bits
  assign shifted = ShiftedW'(product) << shift_i;
  assign floor_sat = ((shifted >> (FloorW + LevelFracW)) != '0) ? '1 :
                     FloorW'(shifted >> LevelFracW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q <= 1'b0;
    end else begin
      split_valid_q <= mul_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mul_valid) begin
      split_fits_q     <= FloorW'(mul_side.entry.want) <= floor_sat;
      split_floor_q    <= WireW'(floor_sat);
      split_floor_up_q <= WireW'(floor_sat) + 1'b1;
      split_fraction_q <= shifted[LevelFracW-FractionW+:FractionW];
      split_side_q     <= mul_side;
    end
  end

  // Grant the floor and carry the fraction through the pool and the credit
  assign pool_sum   = (PoolW + 1)'(pool_q) + (PoolW + 1)'(split_fraction_q);
  assign credit_sum = (CreditW + 1)'(split_side_q.entry.credit) + (CreditW + 1)'(split_fraction_q);
  assign fits       = all_fit_i | split_fits_q;
  assign carry_word = (credit_sum >= WordFraction) & (pool_sum >= (PoolW + 1)'(WordFraction));

  always_comb begin
    grant_d  = split_side_q.entry.want;
    credit_d = '0;
    if (!fits) begin
      if (carry_word) begin
        grant_d  = split_floor_up_q;
        credit_d = CreditW'(credit_sum - WordFraction);
      end else begin
        grant_d  = split_floor_q;
        credit_d = (credit_sum > CreditMax) ? '1 : CreditW'(credit_sum);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      pool_q      <= '0;
    end else begin
      out_valid_q <= split_valid_q;
      if (pool_load_i) begin
        pool_q <= PoolW'(pool_init_i);
      end else if (split_valid_q && split_side_q.member && !fits) begin
        pool_q <= carry_word ? PoolW'(pool_sum - (PoolW + 1)'(WordFraction)) : PoolW'(pool_sum);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (split_valid_q) begin
      out_member_q <= split_side_q.member;
      out_grant_q  <= split_side_q.member ? grant_d : '0;
      out_credit_q <= split_side_q.member ? credit_d : split_side_q.entry.credit;
      out_entry_q  <= split_side_q.entry;
      out_side_q   <= split_side_q.side;
    end
  end

  assign valid_o  = out_valid_q;
  assign member_o = out_member_q;
  assign grant_o  = out_grant_q;
  assign credit_o = out_credit_q;
  assign entry_o  = out_entry_q;
  assign side_o   = out_side_q;
  assign pool_o   = pool_q;
  assign busy_o   = mul_busy | mul_valid | split_valid_q | out_valid_q;

  // Share checks
  `GD_ASSERT_PARAM(a_pool_width, (64'(MaxAllocs) / 2 + 1) * 255 < (64'd1 << PoolW))
  `GD_ASSERT_KNOWN(a_valid_known, valid_i, clk_i, rst_ni)
  `GD_ASSERT(a_shift_range, valid_i |-> (32'(shift_i) <= MaxLevelShift), clk_i, rst_ni)
  `GD_ASSERT(a_load_idle, pool_load_i |-> !split_valid_q, clk_i, rst_ni)
  `GD_ASSERT(a_pool_no_wrap, split_valid_q && split_side_q.member && !fits |-> !pool_sum[PoolW],
             clk_i, rst_ni)
  `GD_ASSERT(a_grant_within_want,
             out_valid_q && out_member_q |-> (out_grant_q <= out_entry_q.want), clk_i, rst_ni)

endmodule
