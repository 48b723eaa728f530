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
