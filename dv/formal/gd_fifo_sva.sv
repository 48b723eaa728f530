// FIFO order and occupancy checks

`include "gd_fv.svh"

module gd_fifo_sva #(
  parameter  int unsigned WIDTH  = 32,
  parameter  int unsigned DEPTH  = 4,
  localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
  input logic              clk_i,
  input logic              rst_ni,
  input logic              in_valid_i,
  input logic              in_ready_o,
  input logic [ WIDTH-1:0] in_data_i,
  input logic              out_valid_o,
  input logic              out_ready_i,
  input logic [ WIDTH-1:0] out_data_o,
  input logic [CountW-1:0] count_o
);

  // Pick the tracked word. The formal build leaves the pick free, so that every push may be
  // the tracked one, and simulation tracks the next push whenever no word is tracked.
  logic fv_pick;

`ifndef GD_FORMAL
  assign fv_pick = 1'b1;
`endif

  logic push;
  logic pop;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // Count the words held
  logic [CountW:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + (CountW + 1)'(push) - (CountW + 1)'(pop);
    end
  end

  // Track one word and the words ahead of it
  logic              tracked_q;
  logic [CountW:0]   ahead_q;
  logic [WIDTH-1:0]  word_q;
  logic              take;

  assign take = push && fv_pick && !tracked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
      ahead_q   <= '0;
      word_q    <= '0;
    end else if (take) begin
      tracked_q <= 1'b1;
      ahead_q   <= held_q - (CountW + 1)'(pop);
      word_q    <= in_data_i;
    end else if (tracked_q && pop) begin
      if (ahead_q == '0) begin
        tracked_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // Let the words that are not tracked carry zero in the proof of the FIFO alone. The FIFO never
  // looks at its data, so the tracked word stands for every word. Proofs of the units around
  // a FIFO leave its data as their unit drives it.
`ifdef GD_FV_FIFO_OPAQUE
  `GD_FV_ASSUME(m_fv_opaque, push && !take, in_data_i == '0, clk_i, rst_ni)
`endif

  // Order and integrity
  `GD_FV_ASSERT(a_fv_order, tracked_q && pop && (ahead_q == '0), out_data_o == word_q, clk_i,
                rst_ni)
  `GD_FV_ASSERT(a_fv_tracked_held, tracked_q, ahead_q < held_q, clk_i, rst_ni)

  // Occupancy
  `GD_FV_ASSERT(a_fv_count, 1'b1, (CountW + 1)'(count_o) == held_q, clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_bound, 1'b1, held_q <= (CountW + 1)'(DEPTH), clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_ready, 1'b1, in_ready_o == (held_q != (CountW + 1)'(DEPTH)), clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_valid, 1'b1, out_valid_o == (held_q != '0), clk_i, rst_ni)

endmodule
