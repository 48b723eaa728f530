// ASAP7 register file macro instance

`ifdef GD_ASAP7_MACROS

module gd_ram_1r1w_macro #(
  parameter  int unsigned MACRO = 0,
  localparam int unsigned Depth = gd_macro_pkg::RegfileShapes[MACRO].depth,
  localparam int unsigned Width = gd_macro_pkg::RegfileShapes[MACRO].width,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  input  logic             read_i,
  input  logic [AddrW-1:0] raddr_i,
  output logic [Width-1:0] rdata_o,
  input  logic             write_i,
  input  logic [AddrW-1:0] waddr_i,
  input  logic [Width-1:0] wdata_i
);

  import gd_macro_pkg::*;

  // Write whole entries only
  logic [Width-1:0] write_mask;

  assign write_mask = '1;

  // Instantiate the selected macro
  case (MACRO)
    Regfile_32x46: begin : g_fakeregfile_32x46
      fakeregfile_32x46 u_macro (
        .rclk     (clk_i),
        .ren_in   (read_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o),
        .wclk     (clk_i),
        .wen_in   (write_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in (write_mask)
      );
    end

    Regfile_64x64: begin : g_fakeregfile_64x64
      fakeregfile_64x64 u_macro (
        .rclk     (clk_i),
        .ren_in   (read_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o),
        .wclk     (clk_i),
        .wen_in   (write_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in (write_mask)
      );
    end

    Regfile_128x64: begin : g_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
        .rclk     (clk_i),
        .ren_in   (read_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o),
        .wclk     (clk_i),
        .wen_in   (write_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in (write_mask)
      );
    end
    default:
    begin : g_unknown
      $error("gd_ram_1r1w_macro has no macro %0d", MACRO);
    end
  endcase

endmodule

`endif
