# M006: the payload flag of the cut size unit while it takes no request
# The flag enters the unit's pipeline only beside an invalid request, and the packer reads a
# result only with its valid bit, seven cycles after a request it made itself. The cut unit
# and every net that carries its result are left unmatched and proved as one partition by
# induction deeper than the pipeline, with four allocs.

[gold]
read_slang -D SYNTHESIS --top gd_burst_pack -G NUM_ALLOCS=4 -I @GOLD@/rtl/lib @GOLD@/rtl/gd_pkg.sv @GOLD@/rtl/lib/gd_macro_pkg.sv @GOLD@/rtl/lib/gd_ram_1rw.sv @GOLD@/rtl/lib/gd_ram_1rw_macro.sv @GOLD@/rtl/lib/gd_fifo.sv @GOLD@/rtl/burst/gd_burst_pkg.sv @GOLD@/rtl/burst/gd_burst_wire.sv @GOLD@/rtl/burst/gd_burst_pack.sv
prep -top gd_burst_pack
flatten
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --top gd_burst_pack -G NUM_ALLOCS=4 -I @GATE@/rtl/lib @GATE@/rtl/gd_pkg.sv @GATE@/rtl/lib/gd_macro_pkg.sv @GATE@/rtl/lib/gd_ram_1rw.sv @GATE@/rtl/lib/gd_ram_1rw_macro.sv @GATE@/rtl/lib/gd_fifo.sv @GATE@/rtl/burst/gd_burst_pkg.sv @GATE@/rtl/burst/gd_burst_wire.sv @GATE@/rtl/burst/gd_burst_pack.sv
prep -top gd_burst_pack
flatten
memory_map
opt_clean

# Leave the cut unit and the nets behind it unmatched
[match gd_burst_pack]
gold-nomatch u_cut_wire.*
gate-nomatch u_cut_wire.*
gold-nomatch calc_*
gate-nomatch calc_*
gold-nomatch piece
gate-nomatch piece
gold-nomatch packed_add
gate-nomatch packed_add
gold-nomatch wb_*
gate-nomatch wb_*
gold-nomatch u_wb.in_*
gate-nomatch u_wb.in_*

[collect gd_burst_pack]
group *

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
