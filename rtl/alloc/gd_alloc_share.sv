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
  input  logic                          all_fit_i,
  input  logic        [     LevelW-1:0] level_i,
  input  logic        [LevelShiftW-1:0] shift_i,
  input  logic                          valid_i,
  input  logic                          member_i,
  input  work_t                         entry_i,
  input  logic        [     SIDE_W-1:0] side_i,
  output logic                          valid_o,
  output logic                          member_o,
  output logic                          open_o,
  output wire_words_t                   grant_o,
  output credit_t                       credit_o,
  output work_t                         entry_o,
  output logic        [     SIDE_W-1:0] side_o,
  output logic                          busy_o,

  // Spare word request of an open member, answered in the same cycle
  input  logic  late_clear_i,
  output logic  request_o,
  output rank_e rank_o,
  output logic  late_o,
  input  logic  take_i
);

  localparam int unsigned ShiftedW = ShareProductW + MaxLevelShift;
  localparam int unsigned FloorW = WireW + 1;
  localparam int unsigned SumW = CreditW + 2;

  typedef logic signed [SumW-1:0] credit_sum_t;

  localparam credit_sum_t WordFraction = credit_sum_t'(1 << FractionW);
  localparam credit_sum_t TopRankOwed = credit_sum_t'(TopRankQuarters << QuarterShift);
  localparam credit_sum_t LowRankOwed = credit_sum_t'(LowRankQuarters << QuarterShift);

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

  // Stage 5 floor, fraction and rank of the share
  logic                            split_valid_q;
  logic                            split_fits_q;
  wire_words_t                     split_floor_q;
  wire_words_t                     split_floor_up_q;
  credit_sum_t                     split_sum_q;
  rank_e                           split_rank_q;
  share_side_t                     split_side_q;
  logic        [     ShiftedW-1:0] shifted;
  logic        [       FloorW-1:0] floor_sat;
  logic        [    FractionW-1:0] fraction;
  credit_sum_t                     credit;
  credit_sum_t                     credit_sum;
  logic        [        RankW-1:0] owed_quarters;
  rank_e                           rank_d;

  // Highest position of the pass's open members so far
  logic                            late_seen_q;
  alloc_idx_t                      late_highest_q;
  logic                            late_position;

  // Stage 6 grant and credit
  logic                            out_valid_q;
  logic                            out_member_q;
  logic                            out_open_q;
  wire_words_t                     out_grant_q;
  credit_t                         out_credit_q;
  work_t                           out_entry_q;
  logic        [       SIDE_W-1:0] out_side_q;
  logic                            fits;
  credit_sum_t                     charged;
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
  assign fraction = shifted[LevelFracW-FractionW+:FractionW];

  // Rank the member by the quarter words it is owed, the most owed first
  assign credit = credit_sum_t'($signed(mul_side.entry.credit));
  assign credit_sum = credit + credit_sum_t'({1'b0, fraction});
  assign owed_quarters = credit_sum[QuarterShift+:RankW];

  always_comb begin
    rank_d = RankAhead;
    if (credit_sum >= TopRankOwed) begin
      rank_d = RankOwed7Quarters;
    end else if (credit_sum >= LowRankOwed) begin
      rank_d = rank_e'(RankW'(TopRankQuarters) - owed_quarters);
    end else if (credit_sum >= 0) begin
      rank_d = RankNear;
    end
  end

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
      split_sum_q      <= credit_sum;
      split_rank_q     <= rank_d;
      split_side_q     <= mul_side;
    end
  end

  // Ask for a spare word for every open member
  assign fits          = all_fit_i | split_fits_q;
  assign request_o     = split_valid_q & split_side_q.member & ~fits;
  assign rank_o        = split_rank_q;

  // Mark a member late once an open member at a higher position has passed in this pipeline
  assign late_position = late_seen_q & (split_side_q.entry.index < late_highest_q);

  // Deal the last rank in step order, since a fixed order there would run one member's credit
  // down to its clamp
  assign late_o        = late_position & (split_rank_q != RankAhead);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_seen_q    <= 1'b0;
      late_highest_q <= '0;
    end else if (late_clear_i) begin
      late_seen_q    <= 1'b0;
      late_highest_q <= '0;
    end else if (request_o && !late_position) begin
      late_seen_q    <= 1'b1;
      late_highest_q <= split_side_q.entry.index;
    end
  end

  // Grant the floor, one word more when the budget gives one, and charge the credit for it
  assign charged = take_i ? split_sum_q - WordFraction : split_sum_q;

  always_comb begin
    grant_d  = split_side_q.entry.want;
    credit_d = '0;
    if (!fits) begin
      grant_d = take_i ? split_floor_up_q : split_floor_q;
      if (charged > credit_sum_t'(CreditMax)) begin
        credit_d = credit_t'(CreditMax);
      end else if (charged < credit_sum_t'(CreditMin)) begin
        credit_d = credit_t'(CreditMin);
      end else begin
        credit_d = credit_t'(charged);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= split_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (split_valid_q) begin
      out_member_q <= split_side_q.member;
      out_open_q   <= split_side_q.member & ~fits;
      out_grant_q  <= split_side_q.member ? grant_d : '0;
      out_credit_q <= split_side_q.member ? credit_d : split_side_q.entry.credit;
      out_entry_q  <= split_side_q.entry;
      out_side_q   <= split_side_q.side;
    end
  end

  assign valid_o  = out_valid_q;
  assign member_o = out_member_q;
  assign open_o   = out_open_q;
  assign grant_o  = out_grant_q;
  assign credit_o = out_credit_q;
  assign entry_o  = out_entry_q;
  assign side_o   = out_side_q;
  assign busy_o   = mul_busy | mul_valid | split_valid_q | out_valid_q;

  // Share checks
  `GD_ASSERT_PARAM(a_sum_width, CreditMax + (1 << FractionW) < (1 << (SumW - 1)))
  `GD_ASSERT_PARAM(a_quarter_ranks, TopRankQuarters - LowRankQuarters + 3 == NumRanks)
  `GD_ASSERT_PARAM(a_quarter_width, TopRankQuarters < (1 << RankW))
  `GD_ASSERT_KNOWN(a_valid_known, valid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_take_known, take_i, clk_i, rst_ni)
  `GD_ASSERT(a_late_clear_idle, late_clear_i |-> !split_valid_q, clk_i, rst_ni)
  `GD_ASSERT(a_shift_range, valid_i |-> (32'(shift_i) <= MaxLevelShift), clk_i, rst_ni)
  `GD_ASSERT(a_take_on_request, take_i |-> request_o, clk_i, rst_ni)
  `GD_ASSERT(a_rank_ahead, request_o |-> ((rank_o == RankAhead) == (split_sum_q < 0)), clk_i,
             rst_ni)
  `GD_ASSERT(a_rank_top,
             request_o |-> ((rank_o == RankOwed7Quarters) == (split_sum_q >= TopRankOwed)), clk_i,
             rst_ni)
  `GD_ASSERT(a_open_below_want, request_o |-> (split_floor_q < split_side_q.entry.want), clk_i,
             rst_ni)
  `GD_ASSERT(a_grant_within_want,
             out_valid_q && out_member_q |-> (out_grant_q <= out_entry_q.want), clk_i, rst_ni)

endmodule
