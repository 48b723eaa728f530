// ASAP7 single-port macro instance

`ifdef GD_ASAP7_MACROS

module gd_ram_1rw_macro #(
  parameter  int unsigned MACRO = 0,
  localparam int unsigned Depth = gd_macro_pkg::RamShapes[MACRO].depth,
  localparam int unsigned Width = gd_macro_pkg::RamShapes[MACRO].width,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  input  logic             ce_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

  import gd_macro_pkg::*;

  // Instantiate the selected macro
  case (MACRO)
    Ram7_64x21: begin : g_fakeram7_64x21
      fakeram7_64x21 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end

    Ram7_64x25: begin : g_fakeram7_64x25
      fakeram7_64x25 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end

    Ram7_64x28: begin : g_fakeram7_64x28
      fakeram7_64x28 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end

    Ram7_64x256: begin : g_fakeram7_64x256
      fakeram7_64x256 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end

    Ram7_128x64: begin : g_fakeram7_128x64
      fakeram7_128x64 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end

    Ram7_256x32: begin : g_fakeram7_256x32
      fakeram7_256x32 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end

    Ram7_256x34: begin : g_fakeram7_256x34
      fakeram7_256x34 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end

    Ram7_256x256: begin : g_fakeram7_256x256
      fakeram7_256x256 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end

    Ram7_2048x39: begin : g_fakeram7_2048x39
      fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end

    Ram_256x64: begin : g_fakeram_256x64
      fakeram_256x64 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end

    Ram_256x128: begin : g_fakeram_256x128
      fakeram_256x128 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end

    Ram_512x8: begin : g_fakeram_512x8
      fakeram_512x8 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end

    Ram_32x46: begin : g_fakeram_32x46
      fakeram_32x46 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end

    Ram_64x20: begin : g_fakeram_64x20
      fakeram_64x20 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end

    Ram_64x22: begin : g_fakeram_64x22
      fakeram_64x22 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end
    default:
    begin : g_unknown
      $error("gd_ram_1rw_macro has no macro %0d", MACRO);
    end
  endcase

endmodule

`endif
