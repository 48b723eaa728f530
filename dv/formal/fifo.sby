# gd_fifo order, integrity and occupancy, both forms

[tasks]
flops
ram

[options]
mode prove

[engines]
abc pdr

[script]
flops: read_slang -D SYNTHESIS -D GD_FORMAL -D GD_FV_FIFO_OPAQUE -G WIDTH=8 -G DEPTH=4 --top fv_fifo gd_macro_pkg.sv gd_ram_1r1w_macro.sv gd_ram_1r1w.sv gd_fifo.sv gd_fifo_sva.sv gd_fifo_bind.sv fv_fifo.sv
ram: read_slang -D SYNTHESIS -D GD_FORMAL -D GD_FV_FIFO_OPAQUE -G WIDTH=129 -G DEPTH=4 --top fv_fifo gd_macro_pkg.sv gd_ram_1r1w_macro.sv gd_ram_1r1w.sv gd_fifo.sv gd_fifo_sva.sv gd_fifo_bind.sv fv_fifo.sv
setundef -undriven -anyseq w:fv_pick*
prep -top fv_fifo

[files]
rtl/lib/gd_assert.svh
rtl/lib/gd_macro_pkg.sv
rtl/lib/gd_ram_1r1w_macro.sv
rtl/lib/gd_ram_1r1w.sv
rtl/lib/gd_fifo.sv
dv/formal/gd_fv.svh
dv/formal/gd_fifo_sva.sv
dv/formal/gd_fifo_bind.sv
dv/formal/fv_fifo.sv
