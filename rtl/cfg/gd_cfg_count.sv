// Valid SLA entries per ONU of one port

`include "gd_assert.svh"

module gd_cfg_count #(
  parameter  int unsigned NUM_ONUS   = 256,
  parameter  int unsigned NUM_ALLOCS = 1024,
  localparam int unsigned OnuAddrW   = $clog2(NUM_ONUS),
  localparam int unsigned SlaCountW  = $clog2(NUM_ALLOCS + 1)
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic init_done_o,

  input  logic                 req_i,
  input  logic                 write_i,
  input  logic [ OnuAddrW-1:0] addr_i,
  input  logic [SlaCountW-1:0] wdata_i,
  output logic [SlaCountW-1:0] rdata_o
);

  // Clear the counts after reset
  logic                init_active;
  logic [OnuAddrW-1:0] init_index;

  gd_init_sweep #(
    .DEPTH(NUM_ONUS)
  ) u_init (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .active_o(init_active),
    .index_o (init_index)
  );

  assign init_done_o = ~init_active;

  gd_ram_1rw #(
    .DEPTH(NUM_ONUS),
    .WIDTH(SlaCountW)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (init_active | req_i),
    .write_i(init_active | write_i),
    .addr_i (init_active ? init_index : addr_i),
    .wdata_i(init_active ? '0 : wdata_i),
    .rdata_o(rdata_o)
  );

  // Interface checks
  `GD_ASSERT(a_no_access_in_init, req_i |-> !init_active, clk_i, rst_ni)
  `GD_ASSERT(a_count_range, req_i && write_i |-> (32'(wdata_i) <= NUM_ALLOCS), clk_i, rst_ni)

endmodule
