# Burst builder cycle contexts keep one version of the port settings and of the regions, 4 ONUs and 8 allocs

[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D GD_FORMAL --top fv_ctx gd_pkg.sv gd_macro_pkg.sv gd_ram_1rw_macro.sv gd_ram_1r1w_macro.sv gd_ram_1rw.sv gd_ram_1r1w.sv gd_fifo.sv gd_burst_pkg.sv gd_burst_wire.sv gd_burst_lane.sv gd_burst_link.sv gd_burst_pack.sv gd_burst_map.sv gd_burst_dyn.sv gd_burst_rep.sv gd_burst_tag.sv gd_burst_asm.sv gd_burst.sv gd_ctx_sva.sv gd_ctx_bind.sv fv_ctx.sv
prep -top fv_ctx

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
rtl/burst/gd_burst_lane.sv
rtl/burst/gd_burst_link.sv
rtl/burst/gd_burst_pack.sv
rtl/burst/gd_burst_map.sv
rtl/burst/gd_burst_dyn.sv
rtl/burst/gd_burst_rep.sv
rtl/burst/gd_burst_tag.sv
rtl/burst/gd_burst_asm.sv
rtl/burst/gd_burst.sv
dv/formal/gd_fv.svh
dv/formal/gd_ctx_sva.sv
dv/formal/gd_ctx_bind.sv
dv/formal/fv_ctx.sv
