rtl/hint/gd_hint.sv
