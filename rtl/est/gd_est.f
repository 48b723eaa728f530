rtl/est/gd_est_pkg.sv
rtl/est/gd_est_bitmap.sv
rtl/est/gd_est_demand.sv
rtl/est/gd_est_apply.sv
rtl/est/gd_est_gather.sv
rtl/est/gd_est_park.sv
rtl/est/gd_est.sv
