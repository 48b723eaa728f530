// Frame tag check of the calendar lists

`include "gd_assert.svh"

module gd_burst_tag
  import gd_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Map in assembly, and the cycles in which it takes calendar lists
  input logic       map_start_i,
  input frame_tag_t map_tag_i,
  input logic       taking_i,

  // Calendar list beats and the tag of the awake bits
  input logic       cal_valid_i,
  input logic       cal_take_i,
  input frame_tag_t cal_tag_i,
  input logic       cal_last_i,
  input frame_tag_t awake_tag_i,

  // Judgement of the beat on the input and of the map's own list
  output logic cal_new_o,
  output logic cal_discard_o,
  output logic awake_match_o,
  output logic awake_bad_o
);

  frame_tag_t step;
  logic       first_q;
  logic       stale_q;
  logic       old_list;
  logic       awake_bad_q;

  // Place the first beat of a list behind or ahead of the map, by half the tag range
  assign step          = cal_tag_i - map_tag_i;
  assign old_list      = first_q && step[FrameTagW-1];
  assign cal_new_o     = first_q && (step != '0) && !step[FrameTagW-1];
  assign cal_discard_o = first_q ? old_list : stale_q;
  assign awake_match_o = (awake_tag_i == map_tag_i);
  assign awake_bad_o   = awake_bad_q;

  // Follow the list boundaries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
      stale_q <= 1'b0;
    end else if (cal_take_i) begin
      first_q <= cal_last_i;
      if (first_q) begin
        stale_q <= old_list;
      end
    end
  end

  // Mark a map whose own list met awake bits of another frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_bad_q <= 1'b0;
    end else if (map_start_i) begin
      awake_bad_q <= 1'b0;
    end else if (cal_take_i && !cal_discard_o && !awake_match_o) begin
      awake_bad_q <= 1'b1;
    end
  end

  // Frame tag checks
  `GD_ASSERT(a_cal_tag, (taking_i && cal_valid_i) |-> (cal_tag_i == map_tag_i), clk_i, rst_ni)
  `GD_ASSERT(a_awake_tag, taking_i |-> awake_match_o, clk_i, rst_ni)
  `GD_ASSERT(a_new_not_taken, (cal_valid_i && cal_new_o) |-> !cal_take_i, clk_i, rst_ni)
  `GD_ASSERT(a_take_in_list, cal_take_i |-> taking_i, clk_i, rst_ni)

endmodule
