# gd_rpt ingest order, integrity and markers

[options]
mode bmc
depth 10

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D GD_FORMAL --top fv_rpt gd_pkg.sv gd_macro_pkg.sv gd_ram_1r1w_macro.sv gd_ram_1r1w.sv gd_fifo.sv gd_rpt.sv gd_rpt_sva.sv gd_rpt_bind.sv fv_rpt.sv
setundef -undriven -anyseq w:fv_pick*
prep -top fv_rpt

[files]
rtl/lib/gd_assert.svh
rtl/gd_pkg.sv
rtl/lib/gd_macro_pkg.sv
rtl/lib/gd_ram_1r1w_macro.sv
rtl/lib/gd_ram_1r1w.sv
rtl/lib/gd_fifo.sv
rtl/rpt/gd_rpt.sv
dv/formal/gd_fv.svh
dv/formal/gd_rpt_sva.sv
dv/formal/gd_rpt_bind.sv
dv/formal/fv_rpt.sv
