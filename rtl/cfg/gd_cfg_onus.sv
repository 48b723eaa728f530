// Calendar ONUs of one port

`include "gd_assert.svh"

module gd_cfg_onus
  import gd_pkg::*;
#(
  parameter  int unsigned NUM_ONUS = 256,
  localparam int unsigned OnuAddrW = $clog2(NUM_ONUS)
) (
  input logic clk_i,
  input logic rst_ni,

  // Calendar copy of an applied commit
  input logic      copy_start_i,
  input cal_copy_t copy_beat_i,
  input logic      copy_take_i,
  input logic      copy_done_i,

  // ONUs with a used entry in the active calendar
  output logic [NUM_ONUS-1:0] onus_o,
  output logic                valid_o
);

  logic [NUM_ONUS-1:0] onus_q;
  logic                copying_q;

  // Rebuild the set from the beats of each copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      onus_q    <= '0;
      copying_q <= 1'b0;
    end else begin
      if (copy_start_i) begin
        onus_q    <= '0;
        copying_q <= 1'b1;
      end else if (copy_take_i && copy_beat_i.used) begin
        onus_q[OnuAddrW'(copy_beat_i.onu)] <= 1'b1;
      end
      if (copy_done_i) begin
        copying_q <= 1'b0;
      end
    end
  end

  assign onus_o  = onus_q;
  // Give the set as valid from the done pulse, which follows the last beat
  assign valid_o = (~copying_q | copy_done_i) & ~copy_start_i;

  // Copy checks
  `GD_ASSERT(a_beat_in_copy, copy_take_i |-> copying_q, clk_i, rst_ni)
  `GD_ASSERT(a_no_start_in_copy, copy_start_i |-> !copying_q, clk_i, rst_ni)
  `GD_ASSERT(a_done_in_copy, copy_done_i |-> copying_q, clk_i, rst_ni)
  `GD_ASSERT(a_used_onu, copy_take_i && copy_beat_i.used |-> (32'(copy_beat_i.onu) < NUM_ONUS),
             clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_take_known, copy_take_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_beat_known, copy_beat_i, copy_take_i, clk_i, rst_ni)

endmodule
