// Cover points of the window unit

`include "gd_assert.svh"

module gd_qwin_place_cover (
  input logic clk_i,
  input logic rst_ni,
  input logic moved_i,
  input logic skipped_i,
  input logic spill_i
);

  logic spill_q;

  // Find the first cycle of a window that runs into the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_q <= 1'b0;
    end else begin
      spill_q <= spill_i;
    end
  end

  // A window moves to a later frame of its cycle
  `GD_COVER(c_window_moved, moved_i, clk_i, rst_ni)

  // A window finds no frame and is skipped
  `GD_COVER(c_window_skipped, skipped_i, clk_i, rst_ni)

  // A window runs into the first frame of the next cycle
  `GD_COVER(c_window_into_next_cycle, spill_i && !spill_q, clk_i, rst_ni)

endmodule

bind gd_qwin_place gd_qwin_place_cover u_cover (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .moved_i  (evt_moved_o),
  .skipped_i(evt_skip_o),
  .spill_i  (win_spill_o)
);
