+incdir+rtl/lib
rtl/lib/gd_macro_pkg.sv
rtl/lib/gd_sync.sv
rtl/lib/gd_rst_sync.sv
rtl/lib/gd_ram_hold.sv
rtl/lib/gd_ram_1rw_macro.sv
rtl/lib/gd_ram_1r1w_macro.sv
rtl/lib/gd_ram_1rw.sv
rtl/lib/gd_ram_1r1w.sv
rtl/lib/gd_init_sweep.sv
rtl/lib/gd_fifo.sv
rtl/lib/gd_skid.sv
