`verilator_config

// Every output of a unit wrapper depends on every input of it as Verilator sees it, so the
// paths between units through the cells of gd_top look circular. Verilator settles them by
// evaluating again.
lint_off -rule UNOPTFLAT -file "*/gl-top/*"
lint_off -rule UNOPTFLAT -file "*/gl/cells/*"
