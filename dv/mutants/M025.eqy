# M025: the reset value of the fill side flag of the calendar sort
# The proof keeps the flag, the two run heads and the sort state unmatched, so that one
# partition holds the flag and the control that reads it, and proves that partition with
# PDR, which needs no bound on the wait for the first copy.

[gold]
read_slang -D SYNTHESIS --top gd_cal_order -I @GOLD@/rtl/lib @GOLD@/rtl/gd_pkg.sv @GOLD@/rtl/lib/gd_macro_pkg.sv @GOLD@/rtl/lib/gd_ram_1rw.sv @GOLD@/rtl/lib/gd_ram_1rw_macro.sv @GOLD@/rtl/lib/gd_ram_1r1w.sv @GOLD@/rtl/lib/gd_ram_1r1w_macro.sv @GOLD@/rtl/lib/gd_ram_hold.sv @GOLD@/rtl/lib/gd_fifo.sv @GOLD@/rtl/alloc/gd_alloc_pkg.sv @GOLD@/rtl/alloc/gd_alloc_wire.sv @GOLD@/rtl/cal/gd_cal_order.sv
prep -top gd_cal_order
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --top gd_cal_order -I @GATE@/rtl/lib @GATE@/rtl/gd_pkg.sv @GATE@/rtl/lib/gd_macro_pkg.sv @GATE@/rtl/lib/gd_ram_1rw.sv @GATE@/rtl/lib/gd_ram_1rw_macro.sv @GATE@/rtl/lib/gd_ram_1r1w.sv @GATE@/rtl/lib/gd_ram_1r1w_macro.sv @GATE@/rtl/lib/gd_ram_hold.sv @GATE@/rtl/lib/gd_fifo.sv @GATE@/rtl/alloc/gd_alloc_pkg.sv @GATE@/rtl/alloc/gd_alloc_wire.sv @GATE@/rtl/cal/gd_cal_order.sv
prep -top gd_cal_order
memory_map
opt_clean

# Keep the flag and the sort control in one partition
[match gd_cal_order]
gold-nomatch fill_left_q*
gate-nomatch fill_left_q*
gold-nomatch left_head_q*
gate-nomatch left_head_q*
gold-nomatch right_head_q*
gate-nomatch right_head_q*
gold-nomatch state_q*
gate-nomatch state_q*

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
