`verilator_config

// Coverage counters split the allocator's take logic into blocks that Verilator orders apart, so
// it reports a loop that the build without coverage does not have
lint_off -rule UNOPTFLAT -file "*rtl/*"
