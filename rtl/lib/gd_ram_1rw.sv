// Single-port RAM

`include "gd_assert.svh"

module gd_ram_1rw #(
  parameter  int unsigned DEPTH     = 256,
  parameter  int unsigned WIDTH     = 32,
  parameter  bit          HOLD_DATA = 1'b1,
  localparam int unsigned AddrW     = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             req_i,
  input  logic             write_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [WIDTH-1:0] wdata_i,
  output logic [WIDTH-1:0] rdata_o
);

  import gd_macro_pkg::*;

  // Split the request
  logic read_en;

  assign read_en = req_i & ~write_i;

  // Map large arrays to macros
  localparam bit UseMacros = MacrosEnabled && (DEPTH * WIDTH > FlopMaxBits);

  if (UseMacros) begin : g_macros
`ifdef GD_ASAP7_MACROS
    localparam int unsigned Macro = ram_macro_pick(DEPTH, WIDTH);
    localparam int unsigned MacroDepth = RamShapes[Macro].depth;
    localparam int unsigned MacroWidth = RamShapes[Macro].width;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * MacroWidth;

    logic [      RowW-1:0] row;
    logic [      RowW-1:0] read_row_q;
    logic [MacroAddrW-1:0] macro_addr;
    logic [      PadW-1:0] wdata_padded;
    logic [      PadW-1:0] row_rdata    [Rows];
    logic [      PadW-1:0] rdata_padded;

    // Split the address into row and macro word
    if (Rows > 1) begin : g_row_addr
      assign row        = addr_i[AddrW-1:MacroAddrW];
      assign macro_addr = addr_i[MacroAddrW-1:0];
    end else begin : g_one_row
      assign row        = '0;
      assign macro_addr = MacroAddrW'(addr_i);
    end

    assign wdata_padded = PadW'(wdata_i);

    // Tile rows in depth and columns in width
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_ce;

      assign row_ce = req_i & (row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        gd_ram_1rw_macro #(
          .MACRO(Macro)
        ) u_tile (
          .clk_i  (clk_i),
          .ce_i   (row_ce),
          .we_i   (write_i),
          .addr_i (macro_addr),
          .wdata_i(wdata_padded[c*MacroWidth+:MacroWidth]),
          .rdata_o(row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    // Hold the row of the last read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else if (read_en) begin
        read_row_q <= row;
      end
    end

    // Select the read row
    assign rdata_padded = row_rdata[read_row_q];

    // Hold the read data until the next read, since the macro output is not defined after a
    // cycle without a read. A reader that takes the data in the cycle after its read clears
    // HOLD_DATA and saves the register.
    if (HOLD_DATA) begin : g_hold
      gd_ram_hold #(
        .WIDTH(WIDTH)
      ) u_hold (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .read_i (read_en),
        .rdata_i(rdata_padded[WIDTH-1:0]),
        .rdata_o(rdata_o)
      );
    end else begin : g_no_hold
      assign rdata_o = rdata_padded[WIDTH-1:0];
    end

    if (PadW > WIDTH) begin : g_pad
      logic [PadW-WIDTH-1:0] rdata_pad_unused;

      assign rdata_pad_unused = rdata_padded[PadW-1:WIDTH];
    end
`endif

  end else begin : g_flops
    logic             write_en;
    logic [WIDTH-1:0] mem_q    [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    assign write_en = req_i & write_i;

    // Write whole entries
    always_ff @(posedge clk_i) begin
      if (write_en) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    // Read into a register that holds until the next read, or that loads every cycle when the
    // data need not be held
    always_ff @(posedge clk_i) begin
      if (read_en || !HOLD_DATA) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // Interface checks
  `GD_ASSERT_PARAM(a_depth_param, DEPTH > 0)
  `GD_ASSERT_PARAM(a_width_param, WIDTH > 0)
  `GD_ASSERT_KNOWN(a_req_known, req_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_write_known, write_i, req_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_addr_known, addr_i, req_i, clk_i, rst_ni)
  `GD_ASSERT(a_addr_range, req_i |-> (32'(addr_i) < DEPTH), clk_i, rst_ni)

endmodule
