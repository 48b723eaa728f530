// Register file fakeregfile model

module gd_sim_fakeregfile #(
  parameter  int unsigned DEPTH = 64,
  parameter  int unsigned WIDTH = 64,
  localparam int unsigned AddrW = $clog2(DEPTH)
) (
  input  logic             rclk,
  input  logic             ren_in,
  input  logic [AddrW-1:0] raddr_in,
  output logic [WIDTH-1:0] rdata_out,
  input  logic             wclk,
  input  logic             wen_in,
  input  logic [AddrW-1:0] waddr_in,
  input  logic [WIDTH-1:0] wdata_in,
  input  logic [WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write the masked bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read the entry before a write in the same cycle, and leave the output unknown after a cycle
  // without a read, as the single-port vendor model does
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
