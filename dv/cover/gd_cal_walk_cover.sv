// Cover points of the calendar

`include "gd_assert.svh"

module gd_cal_walk_cover (
  input logic clk_i,
  input logic rst_ni,
  input logic hint_used_i,
  input logic hint_refused_i
);

  // A stored hint sizes a low-latency grant
  `GD_COVER(c_hint_used, hint_used_i, clk_i, rst_ni)

  // A stored hint fails the check at use
  `GD_COVER(c_hint_stale_at_use, hint_refused_i, clk_i, rst_ni)

endmodule

bind gd_cal_walk gd_cal_walk_cover u_cover (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .hint_used_i   (w1_valid_q && hint_good && grant),
  .hint_refused_i(w1_valid_q && hint_here && !hint_good)
);
