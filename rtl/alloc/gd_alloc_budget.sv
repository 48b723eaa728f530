// Allocator spare word budget

`include "gd_assert.svh"

module gd_alloc_budget
  import gd_pkg::*;
  import gd_alloc_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Floor pass counts of the open members by rank
  input logic count_clear_i,
  input logic count_i,

  // Spare words of the fill once the floor pass is done
  input  logic                load_i,
  input  cap_t                cap_i,
  input  logic [WantSumW-1:0] floor_i,
  output logic                ready_o,

  // Grant pass, lane 0 ahead of lane 1
  input  logic        deal_i,
  input  logic  [1:0] request_i,
  input  rank_e [1:0] rank_i,
  input  logic  [1:0] late_i,
  output logic  [1:0] take_o,
  output logic        busy_o
);

  // The last rank takes what the others leave, so it needs no count
  localparam int unsigned CountedRanks = NumRanks - 1;

  logic [MemberCountW-1:0] count_q      [CountedRanks];
  logic [MemberCountW-1:0] late_count_q [CountedRanks];
  logic                    split_q;
  logic [       RankW-1:0] split_rank_q;
  logic                    ready_q;
  cap_t                    spare_q;
  cap_t                    left_q       [    NumRanks];
  cap_t                    early_left_q [    NumRanks];
  cap_t                    count_cap;
  cap_t                    deal_d;
  cap_t                    rest_d;
  cap_t                    early_d;
  logic [             1:0] rank_hit     [    NumRanks];
  logic [             1:0] taken        [    NumRanks];
  logic [             1:0] early_taken  [    NumRanks];
  logic                    same_rank;
  logic                    same_early;
  logic [             1:0] early_take;

  for (genvar r = 0; r < NumRanks; r++) begin : g_rank
    for (genvar h = 0; h < 2; h++) begin : g_lane
      assign rank_hit[r][h] = request_i[h] & (rank_i[h] == rank_e'(r));
    end
  end

  // Count the open members of every rank but the last
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < CountedRanks; r++) begin
        count_q[r] <= '0;
      end
    end else if (count_clear_i) begin
      for (int unsigned r = 0; r < CountedRanks; r++) begin
        count_q[r] <= '0;
      end
    end else if (count_i) begin
      for (int unsigned r = 0; r < CountedRanks; r++) begin
        count_q[r] <= count_q[r] + MemberCountW'(rank_hit[r][0]) + MemberCountW'(rank_hit[r][1]);
      end
    end
  end

  // Count the late members of every rank but the last, which has none
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < CountedRanks; r++) begin
        late_count_q[r] <= '0;
      end
    end else if (count_clear_i) begin
      for (int unsigned r = 0; r < CountedRanks; r++) begin
        late_count_q[r] <= '0;
      end
    end else if (count_i) begin
      for (int unsigned r = 0; r < CountedRanks; r++) begin
        late_count_q[r] <= late_count_q[r] + MemberCountW'(rank_hit[r][0] & late_i[0]) +
                           MemberCountW'(rank_hit[r][1] & late_i[1]);
      end
    end
  end

  // Deal the spare words to the ranks in order, one rank per cycle
  assign count_cap = CapW'(count_q[split_rank_q]);
  assign deal_d    = (count_cap < spare_q) ? count_cap : spare_q;
  assign rest_d    = spare_q - deal_d;

  // Hold back from the early members the words that the rank's late members can take
  always_comb begin
    early_d = '0;
    if (deal_d > CapW'(late_count_q[split_rank_q])) begin
      early_d = deal_d - CapW'(late_count_q[split_rank_q]);
    end
  end

  // Take lane 0's word before lane 1 asks the same rank
  assign same_rank  = take_o[0] & (rank_i[1] == rank_i[0]);
  assign same_early = same_rank & ~late_i[0];

  always_comb begin
    take_o = '0;
    for (int unsigned r = 0; r < NumRanks; r++) begin
      if (rank_i[0] == rank_e'(r)) begin
        take_o[0] = deal_i & request_i[0] &
                    (late_i[0] ? (left_q[r] != '0) : (early_left_q[r] != '0));
      end
      if (rank_i[1] == rank_e'(r)) begin
        take_o[1] = deal_i & request_i[1] &
                    (late_i[1] ? (left_q[r] > CapW'(same_rank)) :
                                 (early_left_q[r] > CapW'(same_early)));
      end
    end
  end

  assign early_take = take_o & ~late_i;

  for (genvar r = 0; r < NumRanks; r++) begin : g_taken
    assign taken[r] = 2'(take_o[0] & rank_hit[r][0]) + 2'(take_o[1] & rank_hit[r][1]);
    assign early_taken[r] = 2'(early_take[0] & rank_hit[r][0]) + 2'(early_take[1] & rank_hit[r][1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_q      <= 1'b0;
      split_rank_q <= '0;
      ready_q      <= 1'b0;
      spare_q      <= '0;
      for (int unsigned r = 0; r < NumRanks; r++) begin
        left_q[r]       <= '0;
        early_left_q[r] <= '0;
      end
    end else if (load_i) begin
      split_q      <= 1'b1;
      split_rank_q <= '0;
      ready_q      <= 1'b0;
      spare_q      <= cap_i - CapW'(floor_i);
    end else if (split_q) begin
      left_q[split_rank_q]       <= deal_d;
      early_left_q[split_rank_q] <= early_d;
      spare_q                    <= rest_d;
      split_rank_q               <= split_rank_q + 1'b1;
      if (32'(split_rank_q) == CountedRanks - 1) begin
        left_q[NumRanks-1]       <= rest_d;
        early_left_q[NumRanks-1] <= rest_d;
        split_rank_q             <= '0;
        split_q                  <= 1'b0;
        ready_q                  <= 1'b1;
      end
    end else begin
      if (count_clear_i) begin
        ready_q <= 1'b0;
      end
      for (int unsigned r = 0; r < NumRanks; r++) begin
        left_q[r]       <= left_q[r] - CapW'(taken[r]);
        early_left_q[r] <= early_left_q[r] - CapW'(early_taken[r]);
      end
    end
  end

  assign ready_o = ready_q;
  assign busy_o  = split_q;

  // Budget checks
  `GD_ASSERT_PARAM(a_count_width, 64'(MaxAllocs) < (64'd1 << MemberCountW))
  `GD_ASSERT_PARAM(a_rank_width, NumRanks == (1 << RankW))
  `GD_ASSERT_KNOWN(a_load_known, load_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_rank_known, rank_i, |request_i, clk_i, rst_ni)
  `GD_ASSERT(a_spare_not_negative, load_i |-> (floor_i <= WantSumW'(cap_i)), clk_i, rst_ni)
  `GD_ASSERT(a_load_alone, load_i |-> !(|request_i) && !deal_i && !count_clear_i, clk_i, rst_ni)
  `GD_ASSERT(a_deal_after_split, deal_i && (|request_i) |-> ready_q, clk_i, rst_ni)
  for (genvar r = 0; r < CountedRanks; r++) begin : g_check_count
    `GD_ASSERT(a_count_no_wrap, count_i |-> (32'(count_q[r]) + 2 < (1 << MemberCountW)), clk_i,
               rst_ni)
    `GD_ASSERT(a_late_count_no_wrap, count_i |-> (32'(late_count_q[r]) + 2 < (1 << MemberCountW)),
               clk_i, rst_ni)
  end
  for (genvar h = 0; h < 2; h++) begin : g_check_late
    `GD_ASSERT(a_no_late_ahead, request_i[h] && late_i[h] |-> (rank_i[h] != RankAhead), clk_i,
               rst_ni)
  end
  for (genvar r = 0; r < NumRanks; r++) begin : g_check
    `GD_ASSERT(a_budget_not_negative, CapW'(taken[r]) <= left_q[r], clk_i, rst_ni)
    `GD_ASSERT(a_early_not_negative, CapW'(early_taken[r]) <= early_left_q[r], clk_i, rst_ni)
    `GD_ASSERT(a_early_within_rank, !split_q |-> (early_left_q[r] <= left_q[r]), clk_i, rst_ni)
  end

endmodule
