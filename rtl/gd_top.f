-f rtl/lib/gd_lib.f
rtl/gd_pkg.sv
-f rtl/cfg/gd_cfg.f
-f rtl/out/gd_out.f
-f rtl/rpt/gd_rpt.f
-f rtl/est/gd_est.f
-f rtl/alloc/gd_alloc.f
-f rtl/burst/gd_burst.f
-f rtl/cal/gd_cal.f
-f rtl/hint/gd_hint.f
-f rtl/pwr/gd_pwr.f
-f rtl/qwin/gd_qwin.f
rtl/top/gd_top.sv
