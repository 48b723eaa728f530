`verilator_config

// The cell models carry timing checks and path delays, which a cycle-based simulation does not use
lint_off -rule SPECIFYIGN -file "*/gl/cells/*"

// The cell models set a timescale and the netlist and the macro models do not, and no delay is simulated
lint_off -rule TIMESCALEMOD -file "*"
