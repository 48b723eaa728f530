// Flip-flop cells of the netlist for Verilator

// Used in place of the ASAP7 models, whose table primitives let data pass more than one
// flip-flop on one clock edge in Verilator. The function is that of the cell tables.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(posedge CLK) Q <= D;
endmodule

// SETN wins over RESETN when both are low, as in the cell table
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= !D;
  end
endmodule
