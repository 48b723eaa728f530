`verilator_config

// Verilate each unit that synthesis kept as a module of its own apart, because inlining every
// cell of the netlist into one module did not finish in 45 minutes
hier_block -module "gd_*$gd_top.*"

// The cell models carry timing checks and path delays, which a cycle-based simulation does not use
lint_off -rule SPECIFYIGN -file "*/gl/cells/*"

// The cell models set a timescale and the netlist and the macro models do not, and no delay is simulated
lint_off -rule TIMESCALEMOD -file "*"
