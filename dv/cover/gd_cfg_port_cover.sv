// Cover points of the configuration unit

`include "gd_assert.svh"

module gd_cfg_port_cover (
  input logic clk_i,
  input logic rst_ni,
  input logic port_on_i,
  input logic boundary_i,
  input logic rate_store_i,
  input logic rate_apply_i
);

  // A PORT_CTRL write changes the shadow rate of a running port inside its cycle
  `GD_COVER(c_rate_write_mid_cycle, rate_store_i && port_on_i && !boundary_i, clk_i, rst_ni)

  // A commit applies the new rate of a running port at its boundary
  `GD_COVER(c_rate_commit, rate_apply_i && port_on_i, clk_i, rst_ni)

endmodule

bind gd_cfg_port gd_cfg_port_cover u_cover (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .port_on_i   (active_q.rate != gd_pkg::RateOff),
  .boundary_i  (boundary_i),
  .rate_store_i(store && pend_offset_q == OffPortCtrl && shadow_written.rate != shadow_q.rate),
  .rate_apply_i(apply && shadow_q.rate != active_q.rate && shadow_q.rate != gd_pkg::RateOff)
);
