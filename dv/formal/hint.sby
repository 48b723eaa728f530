# gd_hint intake order, integrity and latency, 2 ports

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D GD_FORMAL --top fv_hint gd_pkg.sv gd_hint.sv gd_hint_sva.sv gd_hint_bind.sv fv_hint.sv
setundef -undriven -anyseq w:fv_pick*
prep -top fv_hint

[files]
rtl/lib/gd_assert.svh
rtl/gd_pkg.sv
rtl/hint/gd_hint.sv
dv/formal/gd_fv.svh
dv/formal/gd_hint_sva.sv
dv/formal/gd_hint_bind.sv
dv/formal/fv_hint.sv
