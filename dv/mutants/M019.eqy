# M019 proof on gd_est_apply, the product module that holds the line, at full-build parameters
# The fault steps the default value of the slot frame of the est record apply stage.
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

# Merge the bit partitions of the wide buses, which saves a solver run per bit
[partition gd_est_apply]
merge write_data_o,a3_result
merge *_entry_q
merge *_pos_o
