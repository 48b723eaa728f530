# M045 proof on gd_alloc_item, the product module that holds the line, at full-build parameters
# The fault sets the read data hold of the park register file of the allocator item pipeline.
# The pipeline takes the parked entry only in the cycle after its read, when a held and an
# unheld read register give the same data. The designs are flattened because the changed
# parameter renames the register file's module. The proof keeps the read register, the
# nets it drives up to the stage-16 registers and the stage-15 valid bit unmatched, so
# that each stage-16 partition holds the read, and SAT proves them at depth 3. Only the
# flip-flop build of the register file is read. The macro build is not proved, and its
# hold stage passes the macro output through in the cycle after a read.

[gold]
read_slang -D SYNTHESIS --top gd_alloc_item -I @GOLD@/rtl/lib @GOLD@/rtl/gd_pkg.sv @GOLD@/rtl/lib/gd_macro_pkg.sv @GOLD@/rtl/lib/gd_ram_hold.sv @GOLD@/rtl/lib/gd_ram_1r1w.sv @GOLD@/rtl/alloc/gd_alloc_pkg.sv @GOLD@/rtl/alloc/gd_alloc_wire.sv @GOLD@/rtl/alloc/gd_alloc_mul.sv @GOLD@/rtl/alloc/gd_alloc_item.sv
prep -top gd_alloc_item
flatten
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --top gd_alloc_item -I @GATE@/rtl/lib @GATE@/rtl/gd_pkg.sv @GATE@/rtl/lib/gd_macro_pkg.sv @GATE@/rtl/lib/gd_ram_hold.sv @GATE@/rtl/lib/gd_ram_1r1w.sv @GATE@/rtl/alloc/gd_alloc_pkg.sv @GATE@/rtl/alloc/gd_alloc_wire.sv @GATE@/rtl/alloc/gd_alloc_mul.sv @GATE@/rtl/alloc/gd_alloc_item.sv
prep -top gd_alloc_item
flatten
memory_map
opt_clean

# Keep the read and the valid bit of its stage in one partition
[match gd_alloc_item]
gold-nomatch u_park.g_flops.rdata_q
gate-nomatch u_park.g_flops.rdata_q
gold-nomatch u_park.rdata_o
gate-nomatch u_park.rdata_o
gold-nomatch park_rdata
gate-nomatch park_rdata
gold-nomatch entry16_d
gate-nomatch entry16_d
gold-nomatch valid15_q
gate-nomatch valid15_q

[strategy sat]
use sat
depth 3

# Merge the bit partitions of the wide buses, which saves a solver run per bit. The
# multiplier's buses stay apart, because one SAT run over all of its bits takes longer than
# one run per bit.
[partition gd_alloc_item]
merge entry16_q,entry_o,item3_q
merge park_d,u_park.wdata_i
merge item1_q,item2_q
merge u_wire_*
merge side4_d,wire_*
