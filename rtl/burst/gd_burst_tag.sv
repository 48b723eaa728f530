// Frame tag check of the calendar lists

`include "gd_assert.svh"

module gd_burst_tag
  import gd_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Map in assembly, the cycles in which it takes calendar lists, and the cycle in which a kept
  // map sends its first output, the burst bits
  input logic       map_start_i,
  input frame_tag_t map_tag_i,
  input logic       taking_i,
  input logic       map_send_i,

  // Snapshots of the port
  input logic       snapshot_i,
  input frame_tag_t snapshot_tag_i,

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

`ifndef SYNTHESIS
  // Follow the map's own list by the tag of each beat: the awake bits it met, and whether it was
  // taken after the next snapshot. A commit copy or a hint for frame f + 16 can replace the
  // entries of frame f only after the snapshot of frame f + 1, so a list that the calendar walk
  // built late is also taken late.
  frame_tag_t snapshot_tag_q;
  logic       own_beat;
  logic       own_awake_other_q;
  logic       own_late_q;

  assign own_beat = cal_take_i && (cal_tag_i == map_tag_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snapshot_tag_q <= '0;
    end else if (snapshot_i) begin
      snapshot_tag_q <= snapshot_tag_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_awake_other_q <= 1'b0;
      own_late_q        <= 1'b0;
    end else if (map_start_i) begin
      own_awake_other_q <= 1'b0;
      own_late_q        <= 1'b0;
    end else if (own_beat) begin
      if (awake_tag_i != map_tag_i) begin
        own_awake_other_q <= 1'b1;
      end
      if (snapshot_tag_q != map_tag_i) begin
        own_late_q <= 1'b1;
      end
    end
  end

`endif

  // Frame tag checks
  `GD_ASSERT(a_cal_tag, (cal_take_i && !cal_discard_o) |-> (cal_tag_i == map_tag_i), clk_i, rst_ni)
  `GD_ASSERT(a_awake_tag, map_send_i |-> !own_awake_other_q, clk_i, rst_ni)
  `GD_ASSERT(a_late_list, map_send_i |-> !own_late_q, clk_i, rst_ni)
  `GD_ASSERT(a_new_not_taken, (cal_valid_i && cal_new_o) |-> !cal_take_i, clk_i, rst_ni)
  `GD_ASSERT(a_take_in_list, cal_take_i |-> taking_i, clk_i, rst_ni)

endmodule
