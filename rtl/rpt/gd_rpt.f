rtl/rpt/gd_rpt.sv
