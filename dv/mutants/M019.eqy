# M019: the default value of the slot frame in the est record apply stage
# The slot frame is a temporary that is assigned before every read, in the write-back
# branch only, so its default value is never used.

[gold]
read_slang -D SYNTHESIS --top gd_est_apply -I @GOLD@/rtl/lib @GOLD@/rtl/gd_pkg.sv @GOLD@/rtl/est/gd_est_pkg.sv @GOLD@/rtl/est/gd_est_apply.sv
prep -top gd_est_apply
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --top gd_est_apply -I @GATE@/rtl/lib @GATE@/rtl/gd_pkg.sv @GATE@/rtl/est/gd_est_pkg.sv @GATE@/rtl/est/gd_est_apply.sv
prep -top gd_est_apply
memory_map
opt_clean

[strategy sat]
use sat
depth 2
