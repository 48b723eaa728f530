// Cover points of the estimation unit

`include "gd_assert.svh"

module gd_est_apply_cover (
  input logic clk_i,
  input logic rst_ni,
  input logic record_i,
  input logic entry_valid_i,
  input logic gen_match_i
);

  // A record names an alloc that a commit deleted
  `GD_COVER(c_record_deleted_alloc, record_i && !entry_valid_i, clk_i, rst_ni)

  // A record carries an old generation of a valid entry
  `GD_COVER(c_record_old_generation, record_i && entry_valid_i && !gen_match_i, clk_i, rst_ni)

endmodule

bind gd_est_apply gd_est_apply_cover u_cover (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .record_i     (a2_valid_q && a2_op_q.kind == gd_est_pkg::OpRecord && a2_op_q.access),
  .entry_valid_i(entry.sla.valid),
  .gen_match_i  (entry.gen == a2_op_q.data.rec.op.gen)
);
