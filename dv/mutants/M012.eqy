# M012: the reset value of the running weight sum of the level scan
# The sum is loaded at the start of every scan, and the scan valid chain that adds to it
# stays low from reset until a start. The proof keeps the sum, the issue flag and the
# first two valid stages unmatched, so that one partition holds the sum and the chain,
# and proves that partition with PDR, which needs no bound on the wait for a start.

[gold]
read_slang -D SYNTHESIS --top gd_alloc_scan -I @GOLD@/rtl/lib @GOLD@/rtl/gd_pkg.sv @GOLD@/rtl/alloc/gd_alloc_pkg.sv @GOLD@/rtl/alloc/gd_alloc_wire.sv @GOLD@/rtl/alloc/gd_alloc_mul.sv @GOLD@/rtl/alloc/gd_alloc_scan.sv
prep -top gd_alloc_scan
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --top gd_alloc_scan -I @GATE@/rtl/lib @GATE@/rtl/gd_pkg.sv @GATE@/rtl/alloc/gd_alloc_pkg.sv @GATE@/rtl/alloc/gd_alloc_wire.sv @GATE@/rtl/alloc/gd_alloc_mul.sv @GATE@/rtl/alloc/gd_alloc_scan.sv
prep -top gd_alloc_scan
memory_map
opt_clean

# Keep the sum and the chain that reads it in one partition
[match gd_alloc_scan]
gold-nomatch acc_weight_*
gate-nomatch acc_weight_*
gold-nomatch issue_q
gate-nomatch issue_q
gold-nomatch a_valid_q
gate-nomatch a_valid_q
gold-nomatch b_valid_q
gate-nomatch b_valid_q

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
