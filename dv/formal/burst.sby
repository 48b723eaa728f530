# Burst assembly map layout at a short frame, 4 ONUs and 8 allocs. The dynamic task keeps to
# the dynamic grants of one-frame cycles, with FEC. The lead task has calendar and report
# lists, windows, FEC and cycles of 1, 2 and 4 frames, and no dynamic grants.

[tasks]
dynamic
lead

[options]
mode bmc
dynamic: depth 34
lead: depth 22

[engines]
dynamic: abc bmc3
lead: smtbmc bitwuzla

[script]
dynamic: read_slang -D SYNTHESIS -D GD_FORMAL -G FEC=1 --top fv_burst gd_pkg.sv gd_macro_pkg.sv gd_ram_1rw_macro.sv gd_ram_1r1w_macro.sv gd_ram_1rw.sv gd_ram_1r1w.sv gd_fifo.sv gd_burst_pkg.sv gd_burst_wire.sv gd_burst_map.sv gd_burst_dyn.sv gd_burst_rep.sv gd_burst_tag.sv gd_burst_asm.sv gd_fv_pkg.sv gd_map_sva.sv gd_asm_in_sva.sv gd_burst_bind.sv fv_burst.sv
lead: read_slang -D SYNTHESIS -D GD_FORMAL -G CAL=1 -G REPORTS=1 -G WINDOWS=1 -G FEC=1 -G CYCLES=1 -G PIECES_MAX=0 --top fv_burst gd_pkg.sv gd_macro_pkg.sv gd_ram_1rw_macro.sv gd_ram_1r1w_macro.sv gd_ram_1rw.sv gd_ram_1r1w.sv gd_fifo.sv gd_burst_pkg.sv gd_burst_wire.sv gd_burst_map.sv gd_burst_dyn.sv gd_burst_rep.sv gd_burst_tag.sv gd_burst_asm.sv gd_fv_pkg.sv gd_map_sva.sv gd_asm_in_sva.sv gd_burst_bind.sv fv_burst.sv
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
