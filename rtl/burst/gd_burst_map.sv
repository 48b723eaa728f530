// Burst builder map RAM

`include "gd_assert.svh"

module gd_burst_map
  import gd_pkg::*;
  import gd_burst_pkg::*;
#(
  parameter  int unsigned NUM_ALLOCS  = 1024,
  localparam int unsigned PieceCountW = $clog2(NUM_ALLOCS + MaxCycleFrames + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // Placed pieces in placement order
  input  logic       write_i,
  input  map_entry_t entry_i,
  output logic       room_o,

  // Pieces in the same order for assembly, read ahead without taking them while scan_i is set
  input  logic       rewind_i,
  input  logic       scan_i,
  input  logic       read_i,
  output logic       read_grant_o,
  output logic       read_valid_o,
  output map_entry_t entry_o,

  // Drop the pieces of a map that is not sent
  input logic                   skip_i,
  input logic [PieceCountW-1:0] skip_count_i
);

  localparam int unsigned Depth = 2 * NUM_ALLOCS;
  localparam int unsigned AddrW = $clog2(Depth);

  logic                   write_q;
  map_entry_t             entry_q;
  logic       [AddrW-1:0] write_ptr_q;
  logic       [AddrW-1:0] read_ptr_q;
  logic       [AddrW-1:0] scan_ptr_q;
  logic                   take;
  logic       [AddrW-1:0] scan_ahead;
  logic       [  AddrW:0] used_q;
  logic                   read_valid_q;
  logic       [  AddrW:0] used_drop;

  // Register writes so that the port owner is known at the start of each cycle
  assign read_grant_o = read_i & ~write_q;
  assign room_o       = (used_q != (AddrW + 1)'(Depth));
  assign take         = read_grant_o & ~scan_i;
  assign scan_ahead   = scan_ptr_q - read_ptr_q;
  assign used_drop    = take ? (AddrW + 1)'(1) : skip_i ? (AddrW + 1)'(skip_count_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q      <= 1'b0;
      entry_q      <= '0;
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      scan_ptr_q   <= '0;
      used_q       <= '0;
      read_valid_q <= 1'b0;
    end else begin
      write_q <= write_i;
      if (write_i) begin
        entry_q <= entry_i;
      end
      if (write_q) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (take) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end else if (skip_i) begin
        read_ptr_q <= read_ptr_q + AddrW'(skip_count_i);
      end
      if (rewind_i) begin
        scan_ptr_q <= read_ptr_q;
      end else if (read_grant_o && scan_i) begin
        scan_ptr_q <= scan_ptr_q + 1'b1;
      end
      used_q       <= used_q + (AddrW + 1)'(write_i) - used_drop;
      read_valid_q <= read_grant_o;
    end
  end

  gd_ram_1rw #(
    .DEPTH(Depth),
    .WIDTH($bits(map_entry_t))
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (write_q | read_grant_o),
    .write_i(write_q),
    .addr_i (write_q ? write_ptr_q : scan_i ? scan_ptr_q : read_ptr_q),
    .wdata_i(entry_q),
    .rdata_o(entry_o)
  );

  assign read_valid_o = read_valid_q;

  // Occupancy checks
  `GD_ASSERT(a_no_overflow, write_i |-> room_o, clk_i, rst_ni)
  `GD_ASSERT(a_used_bound, 32'(used_q) <= Depth, clk_i, rst_ni)
  `GD_ASSERT(a_read_held, read_grant_o |-> (used_q != '0), clk_i, rst_ni)
  `GD_ASSERT(a_skip_held, skip_i |-> (32'(used_q) >= 32'(skip_count_i)), clk_i, rst_ni)
  `GD_ASSERT(a_skip_alone, skip_i |-> !read_i, clk_i, rst_ni)
  `GD_ASSERT(a_rewind_alone, rewind_i |-> !(read_i || skip_i), clk_i, rst_ni)
  `GD_ASSERT(a_scan_held, (read_grant_o && scan_i) |-> ((AddrW + 1)'(scan_ahead) < used_q), clk_i,
             rst_ni)

endmodule
