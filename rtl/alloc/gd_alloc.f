rtl/alloc/gd_alloc_pkg.sv
rtl/alloc/gd_alloc_wire.sv
rtl/alloc/gd_alloc_mul.sv
rtl/alloc/gd_alloc_acc.sv
rtl/alloc/gd_alloc_item.sv
rtl/alloc/gd_alloc_hist.sv
rtl/alloc/gd_alloc_gather.sv
rtl/alloc/gd_alloc_scan.sv
rtl/alloc/gd_alloc_cap.sv
rtl/alloc/gd_alloc_level.sv
rtl/alloc/gd_alloc_share.sv
rtl/alloc/gd_alloc_budget.sv
rtl/alloc/gd_alloc_pass.sv
rtl/alloc/gd_alloc_jobq.sv
rtl/alloc/gd_alloc.sv
