// Cover points of the burst packer

`include "gd_assert.svh"

module gd_burst_pack_cover (
  input logic clk_i,
  input logic rst_ni,
  input logic cut_i,
  input logic shortened_i
);

  // One ONU's records run past a frame end and go on in the next frame
  `GD_COVER(c_burst_cut_at_frame_end, cut_i, clk_i, rst_ni)

  // A record is cut at the end of the cycle's last frame
  `GD_COVER(c_burst_cut_at_cycle_end, shortened_i, clk_i, rst_ni)

endmodule

bind gd_burst_pack gd_burst_pack_cover u_cover (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .cut_i      (state_q == StPiece && calc_done && piece != '0 && !last_frame),
  .shortened_i(shortened_q)
);
