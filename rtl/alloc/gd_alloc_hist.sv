// Allocator level histogram

`include "gd_assert.svh"

module gd_alloc_hist
  import gd_pkg::*;
  import gd_alloc_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         clear_i,
  input  logic                         add_valid_i,
  input  logic        [      BinW-1:0] add_bin_i,
  input  wire_words_t                  add_want_i,
  input  weight_t                      add_weight_i,
  input  logic        [      BinW-1:0] read_bin_i,
  output logic        [  BinWantW-1:0] read_want_o,
  output logic        [BinWeightW-1:0] read_weight_o,
  output logic                         busy_o
);

  // Want sums keep a low part that takes every add and a high part that counts its carries
  localparam int unsigned LowW = WireW + 1;
  localparam int unsigned HighW = BinWantW - LowW;

  logic        [      LowW-1:0] low_q         [NumBins];
  logic        [     HighW-1:0] high_q        [NumBins];
  logic        [BinWeightW-1:0] weight_q      [NumBins];

  // Input register, so the read select comes straight from a flop
  logic                         in_valid_q;
  logic        [      BinW-1:0] in_bin_q;
  wire_words_t                  in_want_q;
  weight_t                      in_weight_q;

  // One read port serves the updates and, while they rest, the scan
  logic        [      BinW-1:0] read_index;
  logic        [      LowW-1:0] read_low;
  logic        [BinWeightW-1:0] read_weight;

  // Stage A bin read
  logic                         add_valid_q;
  logic        [      BinW-1:0] add_bin_q;
  wire_words_t                  add_want_q;
  weight_t                      add_weight_q;
  logic        [      LowW-1:0] base_low_d;
  logic        [BinWeightW-1:0] base_weight_d;
  logic        [      LowW-1:0] base_low_q;
  logic        [BinWeightW-1:0] base_weight_q;
  logic                         forward;

  // Stage B add
  logic        [        LowW:0] sum_low;
  logic        [BinWeightW-1:0] sum_weight;

  // Stage C carry into the high part
  logic                         carry_q;
  logic        [      BinW-1:0] carry_bin_q;

  // Register the update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= add_valid_i & ~clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (add_valid_i) begin
      in_bin_q    <= add_bin_i;
      in_want_q   <= add_want_i;
      in_weight_q <= add_weight_i;
    end
  end

  // Read the bin, forwarding the update that lands in this cycle
  assign read_index    = in_valid_q ? in_bin_q : read_bin_i;
  assign read_low      = low_q[read_index];
  assign read_weight   = weight_q[read_index];
  assign forward       = add_valid_q & (add_bin_q == in_bin_q);
  assign base_low_d    = forward ? sum_low[LowW-1:0] : read_low;
  assign base_weight_d = forward ? sum_weight : read_weight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_valid_q <= 1'b0;
      carry_q     <= 1'b0;
    end else begin
      add_valid_q <= in_valid_q & ~clear_i;
      carry_q     <= add_valid_q & sum_low[LowW];
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      add_bin_q     <= in_bin_q;
      add_want_q    <= in_want_q;
      add_weight_q  <= in_weight_q;
      base_low_q    <= base_low_d;
      base_weight_q <= base_weight_d;
    end
    if (add_valid_q) begin
      carry_bin_q <= add_bin_q;
    end
  end

  // Add and write back
  assign sum_low    = (LowW + 1)'(base_low_q) + (LowW + 1)'(add_want_q);
  assign sum_weight = base_weight_q + BinWeightW'(add_weight_q);

  for (genvar b = 0; b < NumBins; b++) begin : g_bin
    always_ff @(posedge clk_i) begin
      if (clear_i) begin
        low_q[b]    <= '0;
        weight_q[b] <= '0;
      end else if (add_valid_q && (add_bin_q == BinW'(b))) begin
        low_q[b]    <= sum_low[LowW-1:0];
        weight_q[b] <= sum_weight;
      end
    end

    always_ff @(posedge clk_i) begin
      if (clear_i) begin
        high_q[b] <= '0;
      end else if (carry_q && (carry_bin_q == BinW'(b))) begin
        high_q[b] <= high_q[b] + 1'b1;
      end
    end
  end

  // Read for the scan
  assign read_want_o   = {high_q[read_bin_i], read_low};
  assign read_weight_o = read_weight;
  assign busy_o        = in_valid_q | add_valid_q | carry_q;

  // Update checks
  `GD_ASSERT_PARAM(a_width_param, BinWantW > LowW)
  `GD_ASSERT_PARAM(a_want_width, 64'(MaxAllocs / 2) * WantMax < (64'd1 << BinWantW))
  `GD_ASSERT_PARAM(a_weight_width, 64'(MaxAllocs / 2) * 255 < (64'd1 << BinWeightW))
  `GD_ASSERT_KNOWN(a_clear_known, clear_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_add_known, add_valid_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_add_data_known, {add_bin_i, add_want_i, add_weight_i}, add_valid_i, clk_i,
                      rst_ni)
  `GD_ASSERT(a_no_add_at_clear, clear_i |-> !add_valid_i && !busy_o, clk_i, rst_ni)
  `GD_ASSERT(a_high_no_wrap, carry_q |-> (high_q[carry_bin_q] != '1), clk_i, rst_ni)
  `GD_ASSERT(a_weight_no_wrap, add_valid_q |-> (sum_weight >= base_weight_q), clk_i, rst_ni)

endmodule
