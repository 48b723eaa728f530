`verilator_config

// Assertion macros read the reset in disable iff, which Verilator counts as a synchronous use of an asynchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"

// The synchronized reset is read the same way, and Verilator names it after the synchronizer flop
lint_off -rule SYNCASYNCNET -file "*rtl/lib/gd_rst_sync.sv"

// AXI4-Lite protection bits carry no meaning for this slave
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/gd_top.sv" -match "*s_axil_*prot_i*"

