`verilator_config

// Count lines and branches in the top-level harness only for the units without a bench of
// their own. The units below reach their figures on their benches, which count every line.
// Cover points stay in, since coverage_off drops only line and branch points.
coverage_off -file "*rtl/alloc/*"
coverage_off -file "*rtl/burst/*"
coverage_off -file "*rtl/cal/*"
coverage_off -file "*rtl/hint/*"
coverage_off -file "*rtl/pwr/*"
