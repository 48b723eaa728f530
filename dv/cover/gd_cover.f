dv/cover/coverage.vlt
dv/cover/gd_burst_asm_cover.sv
dv/cover/gd_burst_pack_cover.sv
dv/cover/gd_cal_walk_cover.sv
dv/cover/gd_cfg_port_cover.sv
dv/cover/gd_est_apply_cover.sv
dv/cover/gd_pwr_wake_cover.sv
dv/cover/gd_qwin_place_cover.sv
