// Formal property macros

`ifndef GD_FV_SVH
`define GD_FV_SVH

// Write each property as one implication. The formal build reads it as one expression,
// because read_slang takes no sequence operators, and Verilator reads the same implication.
`ifdef GD_FORMAL

`define GD_FV_ASSERT(name, cond, prop, clk, rst_n) \
  name : assert property (@(posedge (clk)) disable iff (!(rst_n)) (!(cond) || (prop)));

`define GD_FV_ASSUME(name, cond, prop, clk, rst_n) \
  name : assume property (@(posedge (clk)) disable iff (!(rst_n)) (!(cond) || (prop)));

`else

`define GD_FV_ASSERT(name, cond, prop, clk, rst_n) \
  name : assert property (@(posedge (clk)) disable iff (!(rst_n)) (cond) |-> (prop)) \
    else $error(`"name failed`");

`define GD_FV_ASSUME(name, cond, prop, clk, rst_n) \
  name : assert property (@(posedge (clk)) disable iff (!(rst_n)) (cond) |-> (prop)) \
    else $error(`"name failed`");

`endif

// Check a contract of an input. The formal build of the receiving unit assumes it, and
// simulation asserts it on what the driving unit sends.
`define GD_FV_CONTRACT(name, cond, prop, clk, rst_n) \
  if (ASSUME) begin : name \
    `GD_FV_ASSUME(a_contract, cond, prop, clk, rst_n) \
  end else begin : name \
    `GD_FV_ASSERT(a_contract, cond, prop, clk, rst_n) \
  end

`endif
