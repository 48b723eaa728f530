// Shadow calendar of one port

`include "gd_assert.svh"

module gd_cfg_cal
  import gd_pkg::*;
  import gd_cfg_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,
  output logic init_done_o,

  input logic       write_i,
  input cal_idx_t   write_index_i,
  input cal_entry_t write_entry_i,

  input  logic       check_read_i,
  input  cal_idx_t   check_index_i,
  input  cal_idx_t   table_index_i,
  output cal_entry_t entry_o,

  output logic any_valid_o
);

  // Clear the entries after reset
  logic     init_active_q;
  cal_idx_t init_index_q;

  gd_init_sweep #(
    .DEPTH(CalEntries)
  ) u_init (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .active_o(init_active_q),
    .index_o (init_index_q)
  );

  assign init_done_o = ~init_active_q;

  // Read for the region check or the copy, and otherwise for the table command. The table
  // command reads while it holds the port's tables, when the check reads nothing.
  gd_ram_1r1w #(
    .DEPTH(CalEntries),
    .WIDTH($bits(cal_entry_t))
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .read_i (1'b1),
    .raddr_i(check_read_i ? check_index_i : table_index_i),
    .rdata_o(entry_o),
    .write_i(init_active_q | write_i),
    .waddr_i(init_active_q ? init_index_q : write_index_i),
    .wdata_i(init_active_q ? cal_entry_t'('0) : write_entry_i)
  );

  // Keep the valid bits in flops
  logic [CalEntries-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (write_i) begin
      valid_q[write_index_i] <= write_entry_i.valid;
    end
  end

  assign any_valid_o = |valid_q;

  // Interface checks
  `GD_ASSERT_KNOWN(a_write_known, write_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_index_known, write_index_i, write_i, clk_i, rst_ni)
  `GD_ASSERT(a_no_write_in_init, write_i |-> !init_active_q, clk_i, rst_ni)
  `GD_ASSERT(a_no_check_in_init, check_read_i |-> !init_active_q, clk_i, rst_ni)

endmodule
