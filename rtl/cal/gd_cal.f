rtl/cal/gd_cal_order.sv
rtl/cal/gd_cal_walk.sv
rtl/cal/gd_cal.sv
