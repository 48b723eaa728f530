// Register file with one read and one write port

`include "gd_assert.svh"

module gd_ram_1r1w #(
  parameter  int unsigned DEPTH     = 64,
  parameter  int unsigned WIDTH     = 64,
  parameter  bit          HOLD_DATA = 1'b1,
  localparam int unsigned AddrW     = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             read_i,
  input  logic [AddrW-1:0] raddr_i,
  output logic [WIDTH-1:0] rdata_o,
  input  logic             write_i,
  input  logic [AddrW-1:0] waddr_i,
  input  logic [WIDTH-1:0] wdata_i
);

  import gd_macro_pkg::*;

  // A read of an entry written in the same cycle returns the old data.

  logic read_en;

  assign read_en = read_i;

  // Map large arrays to macros
  localparam bit UseMacros = MacrosEnabled && (DEPTH * WIDTH > FlopMaxBits);

  if (UseMacros) begin : g_macros
`ifdef GD_ASAP7_MACROS
    localparam int unsigned Macro = regfile_macro_pick(DEPTH, WIDTH);
    localparam int unsigned MacroDepth = RegfileShapes[Macro].depth;
    localparam int unsigned MacroWidth = RegfileShapes[Macro].width;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * MacroWidth;

    logic [      RowW-1:0] read_row;
    logic [      RowW-1:0] write_row;
    logic [      RowW-1:0] read_row_q;
    logic [MacroAddrW-1:0] macro_raddr;
    logic [MacroAddrW-1:0] macro_waddr;
    logic [      PadW-1:0] wdata_padded;
    logic [      PadW-1:0] row_rdata    [Rows];
    logic [      PadW-1:0] rdata_padded;

    // Split the addresses into row and macro word
    if (Rows > 1) begin : g_row_addr
      assign read_row    = raddr_i[AddrW-1:MacroAddrW];
      assign write_row   = waddr_i[AddrW-1:MacroAddrW];
      assign macro_raddr = raddr_i[MacroAddrW-1:0];
      assign macro_waddr = waddr_i[MacroAddrW-1:0];
    end else begin : g_one_row
      assign read_row    = '0;
      assign write_row   = '0;
      assign macro_raddr = MacroAddrW'(raddr_i);
      assign macro_waddr = MacroAddrW'(waddr_i);
    end

    assign wdata_padded = PadW'(wdata_i);

    // Tile rows in depth and columns in width
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_read;
      logic row_write;

      assign row_read  = read_en & (read_row == RowW'(r));
      assign row_write = write_i & (write_row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        gd_ram_1r1w_macro #(
          .MACRO(Macro)
        ) u_tile (
          .clk_i  (clk_i),
          .read_i (row_read),
          .raddr_i(macro_raddr),
          .rdata_o(row_rdata[r][c*MacroWidth+:MacroWidth]),
          .write_i(row_write),
          .waddr_i(macro_waddr),
          .wdata_i(wdata_padded[c*MacroWidth+:MacroWidth])
        );
      end
    end

    // Hold the row of the last read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else if (read_en) begin
        read_row_q <= read_row;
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
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // Write whole entries
    always_ff @(posedge clk_i) begin
      if (write_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // Read into a register that holds until the next read, or that loads every cycle when the
    // data need not be held
    always_ff @(posedge clk_i) begin
      if (read_en || !HOLD_DATA) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // Interface checks
  `GD_ASSERT_PARAM(a_depth_param, DEPTH > 0)
  `GD_ASSERT_PARAM(a_width_param, WIDTH > 0)
  `GD_ASSERT_KNOWN(a_read_known, read_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN(a_write_known, write_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_raddr_known, raddr_i, read_i, clk_i, rst_ni)
  `GD_ASSERT_KNOWN_IF(a_waddr_known, waddr_i, write_i, clk_i, rst_ni)
  `GD_ASSERT(a_raddr_range, read_i |-> (32'(raddr_i) < DEPTH), clk_i, rst_ni)
  `GD_ASSERT(a_waddr_range, write_i |-> (32'(waddr_i) < DEPTH), clk_i, rst_ni)

endmodule
