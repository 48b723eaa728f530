# Wake intake order, integrity and latency, 2 ports and 4 ONUs

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D GD_FORMAL --top fv_wake gd_pkg.sv gd_pwr_wake.sv gd_wake_sva.sv gd_wake_bind.sv fv_wake.sv
setundef -undriven -anyseq w:fv_pick*
prep -top fv_wake

[files]
rtl/lib/gd_assert.svh
rtl/gd_pkg.sv
rtl/pwr/gd_pwr_wake.sv
dv/formal/gd_fv.svh
dv/formal/gd_wake_sva.sv
dv/formal/gd_wake_bind.sv
dv/formal/fv_wake.sv
