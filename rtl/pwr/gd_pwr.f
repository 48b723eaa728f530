rtl/pwr/gd_pwr_pick.sv
rtl/pwr/gd_pwr_slot.sv
rtl/pwr/gd_pwr_rep.sv
rtl/pwr/gd_pwr.sv
rtl/pwr/gd_pwr_wake.sv
