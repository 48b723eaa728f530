rtl/gd_reg_pkg.sv
rtl/cfg/gd_cfg_pkg.sv
rtl/cfg/gd_recip_rom.sv
rtl/cfg/gd_cfg_axil.sv
rtl/cfg/gd_cfg_marks.sv
rtl/cfg/gd_cfg_cal.sv
rtl/cfg/gd_cfg_onus.sv
rtl/cfg/gd_cfg_count.sv
rtl/cfg/gd_cfg_shadow.sv
rtl/cfg/gd_cfg_tables.sv
rtl/cfg/gd_cfg_check.sv
rtl/cfg/gd_cfg_port.sv
rtl/cfg/gd_cfg_regs.sv
rtl/cfg/gd_cfg.sv
