// RAM read data hold

`include "gd_assert.svh"

module gd_ram_hold #(
  parameter int unsigned WIDTH = 64
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             read_i,
  input  logic [WIDTH-1:0] rdata_i,
  output logic [WIDTH-1:0] rdata_o
);

  logic             landed_q;
  logic [WIDTH-1:0] held_q;

  // Mark the cycle in which the read data lands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q <= 1'b0;
    end else begin
      landed_q <= read_i;
    end
  end

  // Keep the landed data
  always_ff @(posedge clk_i) begin
    if (landed_q) begin
      held_q <= rdata_i;
    end
  end

  assign rdata_o = landed_q ? rdata_i : held_q;

  // Interface checks
  `GD_ASSERT_KNOWN(a_read_known, read_i, clk_i, rst_ni)

endmodule
