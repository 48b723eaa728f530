`verilator_config

// A checker takes whole ports and structs and reads only the fields that its properties need
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/*_sva.sv"
lint_off -rule UNUSEDPARAM -file "*dv/formal/*_sva.sv"

// The overhead of a profile reads its guard and preamble only
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/gd_fv_pkg.sv" -match "*profile*"

// A bench without FIFOs finds gd_fifo on its include path once the FIFO checks are bound to it
lint_off -rule UNUSEDPARAM -file "*rtl/lib/gd_macro_pkg.sv"
