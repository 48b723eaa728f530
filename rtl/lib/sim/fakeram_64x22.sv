// Model of fakeram_64x22

module fakeram_64x22 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 5:0] addr_in,
  input  logic [21:0] wd_in,
  output logic [21:0] rd_out
);

  gd_sim_fakeram #(
    .DEPTH(64),
    .WIDTH(22)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );

endmodule
