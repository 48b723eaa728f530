# M024 proof on gd_cal_order, the product module that holds the line, at full-build parameters
# The fault sets the run start flag of the calendar sort at reset.
# The proof keeps the flag, the right-run freshness flag and the sort state unmatched, so
# that one partition holds the flag and the control that reads it, and proves that
# partition with PDR, which needs no bound on the wait for the first copy.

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
gold-nomatch run_start_q*
gate-nomatch run_start_q*
gold-nomatch right_fresh_q*
gate-nomatch right_fresh_q*
gold-nomatch state_q*
gate-nomatch state_q*

[strategy sat]
use sat
depth 5

# Give the partitions that hold the sort state to PDR alone, because SAT cannot prove
# them and each failed SAT run takes longer than the PDR run
[strategy pdr]
use sby
engine abc pdr
pin gd_cal_order.anchor_q
pin gd_cal_order.any_q
pin gd_cal_order.base_q
pin gd_cal_order.busy_o
pin gd_cal_order.cal_due_q.0
pin gd_cal_order.cal_due_q.100
pin gd_cal_order.cal_due_q.112
pin gd_cal_order.cal_due_q.128
pin gd_cal_order.cal_due_q.144
pin gd_cal_order.cal_due_q.16
pin gd_cal_order.cal_due_q.160
pin gd_cal_order.cal_due_q.176
pin gd_cal_order.cal_due_q.192
pin gd_cal_order.cal_due_q.208
pin gd_cal_order.cal_due_q.224
pin gd_cal_order.cal_due_q.240
pin gd_cal_order.cal_due_q.32
pin gd_cal_order.cal_due_q.48
pin gd_cal_order.cal_due_q.64
pin gd_cal_order.cal_due_q.80
pin gd_cal_order.cursor_q
pin gd_cal_order.due_found_q
pin gd_cal_order.fill_left_q
pin gd_cal_order.last_onu_q
pin gd_cal_order.left_head_q.0
pin gd_cal_order.left_head_q.16
pin gd_cal_order.left_head_q.17
pin gd_cal_order.left_head_q.33
pin gd_cal_order.left_head_q.37
pin gd_cal_order.left_head_q.39
pin gd_cal_order.left_head_q.45
pin gd_cal_order.left_head_q.48
pin gd_cal_order.left_head_q.50
pin gd_cal_order.left_head_q.58
pin gd_cal_order.left_q
pin gd_cal_order.order_raddr
pin gd_cal_order.order_read
pin gd_cal_order.out_q
pin gd_cal_order.pass_q
pin gd_cal_order.place_issue
pin gd_cal_order.place_last_q
pin gd_cal_order.place_pos_q
pin gd_cal_order.region_q
pin gd_cal_order.right_head
pin gd_cal_order.right_head_q.0
pin gd_cal_order.right_head_q.16
pin gd_cal_order.right_head_q.17
pin gd_cal_order.right_head_q.33
pin gd_cal_order.right_head_q.37
pin gd_cal_order.right_head_q.39
pin gd_cal_order.right_head_q.45
pin gd_cal_order.right_head_q.48
pin gd_cal_order.right_head_q.50
pin gd_cal_order.right_head_q.58
pin gd_cal_order.right_q
pin gd_cal_order.slot_write
pin gd_cal_order.u_slots.waddr_i
pin gd_cal_order.u_slots.wdata_i

# Merge the bit partitions of the wide buses, which saves a solver run per bit. The
# register file stays apart, because one SAT run over all of its words takes minutes.
[partition gd_cal_order]
merge cal_due_o,place_side,placed
merge slot_wdata,slot_rdata,slot_o
merge u_wire.*
merge wire_side,wire_words,load_slot
