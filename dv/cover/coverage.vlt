`verilator_config

// Coverage counters split the allocator's take logic into blocks that Verilator orders apart, so
// it reports a loop that the build without coverage does not have
lint_off -rule UNOPTFLAT -file "*rtl/*"

// Count no lines or branches of the bound checks and cover modules, which the report leaves out
coverage_off -file "*dv/formal/*"
coverage_off -file "*dv/cover/*"
