// Model of fakeram_64x20

module fakeram_64x20 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 5:0] addr_in,
  input  logic [19:0] wd_in,
  output logic [19:0] rd_out
);

  gd_sim_fakeram #(
    .DEPTH(64),
    .WIDTH(20)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );

endmodule
