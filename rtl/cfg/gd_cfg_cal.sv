// Shadow calendar of one port

`include "gd_assert.svh"

module gd_cfg_cal
  import gd_pkg::*;
  import gd_cfg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic       write_i,
  input cal_idx_t   write_index_i,
  input cal_entry_t write_entry_i,

  input  cal_idx_t   table_index_i,
  output cal_entry_t table_entry_o,
  input  cal_idx_t   check_index_i,
  output cal_entry_t check_entry_o,

  output logic any_valid_o
);

  cal_entry_t [CalEntries-1:0] entry_q;
  logic       [CalEntries-1:0] valid;

  // Hold the entries in flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else if (write_i) begin
      entry_q[write_index_i] <= write_entry_i;
    end
  end

  // Read for the table command and for the region check
  assign table_entry_o = entry_q[table_index_i];
  assign check_entry_o = entry_q[check_index_i];

  for (genvar k = 0; k < CalEntries; k++) begin : g_valid
    assign valid[k] = entry_q[k].valid;
  end

  assign any_valid_o = |valid;

  // Interface checks
  `GD_ASSERT_KNOWN(a_write_known, write_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_index_known, write_index_i, write_i, clk_i, rst_ni)

endmodule
