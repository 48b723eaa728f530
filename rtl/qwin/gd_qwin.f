rtl/qwin/gd_qwin_place.sv
rtl/qwin/gd_qwin_eqd.sv
rtl/qwin/gd_qwin.sv
