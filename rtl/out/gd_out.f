rtl/out/gd_out_timing.sv
rtl/out/gd_out_emit.sv
rtl/out/gd_out.sv
