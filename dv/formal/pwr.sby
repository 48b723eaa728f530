# gd_pwr power state transitions and grants, 4 ONUs

[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D GD_FORMAL --top fv_pwr gd_pkg.sv gd_macro_pkg.sv gd_ram_1r1w_macro.sv gd_ram_1r1w.sv gd_fifo.sv gd_pwr_pick.sv gd_pwr_slot.sv gd_pwr_rep.sv gd_pwr.sv gd_fifo_sva.sv gd_fifo_bind.sv gd_pwr_sva.sv gd_pwr_bind.sv fv_pwr.sv
setundef -undriven -anyseq w:fv_pick*
prep -top fv_pwr

[files]
rtl/lib/gd_assert.svh
rtl/gd_pkg.sv
rtl/lib/gd_macro_pkg.sv
rtl/lib/gd_ram_1r1w_macro.sv
rtl/lib/gd_ram_1r1w.sv
rtl/lib/gd_fifo.sv
rtl/pwr/gd_pwr_pick.sv
rtl/pwr/gd_pwr_slot.sv
rtl/pwr/gd_pwr_rep.sv
rtl/pwr/gd_pwr.sv
dv/formal/gd_fv.svh
dv/formal/gd_fifo_sva.sv
dv/formal/gd_fifo_bind.sv
dv/formal/gd_pwr_sva.sv
dv/formal/gd_pwr_bind.sv
dv/formal/fv_pwr.sv
