// Cover points of the map assembly

`include "gd_assert.svh"

module gd_burst_asm_cover (
  input logic clk_i,
  input logic rst_ni,
  input logic cal_beat_i,
  input logic window_i
);

  // A calendar grant goes out in a map that also carries a window grant
  `GD_COVER(c_calendar_grant_beside_window, cal_beat_i && window_i, clk_i, rst_ni)

endmodule

bind gd_burst_asm gd_burst_asm_cover u_cover (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .cal_beat_i(state_q == StCalOut && room),
  .window_i  (win.present)
);
