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

# Give the sort control, the run heads, the due flags and the read register to PDR
# alone, because SAT cannot prove the partitions that hold the sort state and takes
# longer than PDR on the read register. Signal correspondence (scorr) first merges the
# nets of gold and gate that induction proves equal.
[strategy pdr]
use sby
engine abc scorr; pdr
pin gd_cal_order.sort_control
pin gd_cal_order.cal_due_q
pin gd_cal_order.left_head_q
pin gd_cal_order.right_head_q
pin gd_cal_order.u_slots.g_flops.rdata_q

# Keep the bits of each bus in one partition, which saves a solver run per bit
[collect gd_cal_order]
join u_slots.rdata_o
join left_key
join right_key
join region_o
join slot_raddr
join slot_waddr
join cal_due_q
join left_head_q
join right_head_q

# Merge the wide buses and the small partitions of the sort control, each of which
# holds the whole sort state, so that PDR proves that state once for all of them
[partition gd_cal_order]
merge cal_due_o,place_side,placed
merge slot_wdata,slot_rdata,slot_o
merge u_wire.*
merge wire_side,wire_words,load_slot
name sort_control anchor_q,any_q,base_q,busy_o,cursor_q,due_found_q,fill_left_q,last_onu_q,left_q,order_raddr,order_read,out_q,pass_q,place_issue,place_last_q,place_pos_q,region_q,right_head,right_q,slot_write,u_slots.waddr_i,u_slots.wdata_i

# Prove the register file in groups of up to four words (by the last digit of the word
# index: 0-3, 4-7 and 8-9). The SAT time of a group grows faster than its size, so
# groups of eight were no faster than groups of four, and one partition of all 128 words
# took longer still.
merge /u_slots\.g_flops\.mem_q\[(\d*)[0-3]\]/ /u_slots\.g_flops\.mem_q\[\1[0-3]\]/
merge /u_slots\.g_flops\.mem_q\[(\d*)[4-7]\]/ /u_slots\.g_flops\.mem_q\[\1[4-7]\]/
merge /u_slots\.g_flops\.mem_q\[(\d*)[89]\]/ /u_slots\.g_flops\.mem_q\[\1[89]\]/
