// Model of fakeram_32x46

module fakeram_32x46 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 4:0] addr_in,
  input  logic [45:0] wd_in,
  output logic [45:0] rd_out
);

  gd_sim_fakeram #(
    .DEPTH(32),
    .WIDTH(46)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );

endmodule
