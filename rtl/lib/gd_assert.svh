// Assertion macros

`ifndef GD_ASSERT_SVH
`define GD_ASSERT_SVH

// Keep assertions out of synthesis
`ifdef SYNTHESIS
`ifndef GD_NO_ASSERT
`define GD_NO_ASSERT
`endif
`endif

// Call each macro without a trailing semicolon. The expansion ends the statement itself, and
// expands to nothing when GD_NO_ASSERT is defined.

`ifndef GD_NO_ASSERT

// Concurrent properties
`define GD_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge (clk)) disable iff (!(rst_n)) (prop)) \
    else $error(`"name failed`");

`define GD_ASSUME(name, prop, clk, rst_n) \
  name : assume property (@(posedge (clk)) disable iff (!(rst_n)) (prop)) \
    else $error(`"name failed`");

`define GD_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge (clk)) disable iff (!(rst_n)) (prop));

// Signal checks
`define GD_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `GD_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define GD_ASSERT_KNOWN_IF(name, sig, enable, clk, rst_n) \
  `GD_ASSERT(name, (enable) |-> !$isunknown(sig), clk, rst_n)

`define GD_ASSERT_ONEHOT0(name, sig, clk, rst_n) \
  `GD_ASSERT(name, $onehot0(sig), clk, rst_n)

`define GD_ASSERT_ONEHOT(name, sig, clk, rst_n) \
  `GD_ASSERT(name, $onehot(sig), clk, rst_n)

// Handshake holds valid and payload until ready
`define GD_ASSERT_STABLE_HS(name, valid, ready, payload, clk, rst_n) \
  `GD_ASSERT(name, ((valid) && !(ready)) |=> ((valid) && $stable(payload)), clk, rst_n)

// Elaboration-time parameter check
`define GD_ASSERT_PARAM(name, cond) \
  if (!(cond)) begin : name \
    $error(`"name failed`"); \
  end

`else

`define GD_ASSERT(name, prop, clk, rst_n)
`define GD_ASSUME(name, prop, clk, rst_n)
`define GD_COVER(name, prop, clk, rst_n)
`define GD_ASSERT_KNOWN(name, sig, clk, rst_n)
`define GD_ASSERT_KNOWN_IF(name, sig, enable, clk, rst_n)
`define GD_ASSERT_ONEHOT0(name, sig, clk, rst_n)
`define GD_ASSERT_ONEHOT(name, sig, clk, rst_n)
`define GD_ASSERT_STABLE_HS(name, valid, ready, payload, clk, rst_n)
`define GD_ASSERT_PARAM(name, cond)

`endif

`endif
