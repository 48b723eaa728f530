# Burst assembly map layout of the dynamic region at a short frame, 4 ONUs and 8 allocs

[options]
mode bmc
depth 34

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D GD_FORMAL --top fv_burst gd_pkg.sv gd_macro_pkg.sv gd_ram_1rw_macro.sv gd_ram_1r1w_macro.sv gd_ram_1rw.sv gd_ram_1r1w.sv gd_fifo.sv gd_burst_pkg.sv gd_burst_wire.sv gd_burst_map.sv gd_burst_dyn.sv gd_burst_rep.sv gd_burst_tag.sv gd_burst_asm.sv gd_fv_pkg.sv gd_map_sva.sv gd_asm_in_sva.sv gd_burst_bind.sv fv_burst.sv
setundef -undriven -anyseq w:fv_pick*
prep -top fv_burst

[files]
rtl/lib/gd_assert.svh
rtl/gd_pkg.sv
rtl/lib/gd_macro_pkg.sv
rtl/lib/gd_ram_1rw_macro.sv
rtl/lib/gd_ram_1r1w_macro.sv
rtl/lib/gd_ram_1rw.sv
rtl/lib/gd_ram_1r1w.sv
rtl/lib/gd_fifo.sv
rtl/burst/gd_burst_pkg.sv
rtl/burst/gd_burst_wire.sv
rtl/burst/gd_burst_map.sv
rtl/burst/gd_burst_dyn.sv
rtl/burst/gd_burst_rep.sv
rtl/burst/gd_burst_tag.sv
rtl/burst/gd_burst_asm.sv
dv/formal/gd_fv.svh
dv/formal/gd_fv_pkg.sv
dv/formal/gd_map_sva.sv
dv/formal/gd_asm_in_sva.sv
dv/formal/gd_burst_bind.sv
dv/formal/fv_burst.sv
