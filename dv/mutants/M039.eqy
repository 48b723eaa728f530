# M039 proof on gd_qwin_place, the product module that holds the line, at full-build parameters
# The fault sets the frame count of the discovery countdown to all ones at reset.
# The count is loaded with 0 in the cycle that leaves the wait state, and only the count
# state reads it, which is entered from the wait state alone. The placement state is
# decoded into named nets, so the proof keeps the count, the placement state and the
# nets decoded from them unmatched. Each partition then holds the whole state machine,
# and PDR proves it, which needs no bound on the wait for a report plan. The same script
# fails on the count's load in the wait state stepped the same way, which is no
# equivalent.

[gold]
read_slang -D SYNTHESIS --top gd_qwin_place -I @GOLD@/rtl/lib @GOLD@/rtl/gd_pkg.sv @GOLD@/rtl/pwr/gd_pwr_slot.sv @GOLD@/rtl/qwin/gd_qwin_place.sv
prep -top gd_qwin_place
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --top gd_qwin_place -I @GATE@/rtl/lib @GATE@/rtl/gd_pkg.sv @GATE@/rtl/pwr/gd_pwr_slot.sv @GATE@/rtl/qwin/gd_qwin_place.sv
prep -top gd_qwin_place
memory_map
opt_clean

# Keep the placement control in every partition
[match gd_qwin_place]
gold-nomatch count_k_q
gate-nomatch count_k_q
gold-nomatch state_q
gate-nomatch state_q
gold-nomatch prep_q
gate-nomatch prep_q
gold-nomatch search_q
gate-nomatch search_q
gold-nomatch cand_q
gate-nomatch cand_q
gold-nomatch take
gate-nomatch take
gold-nomatch prep
gate-nomatch prep
gold-nomatch searching
gate-nomatch searching
gold-nomatch place
gate-nomatch place
gold-nomatch skip
gate-nomatch skip
gold-nomatch cand*
gate-nomatch cand*
gold-nomatch discover_any
gate-nomatch discover_any
gold-nomatch due_frame
gate-nomatch due_frame
gold-nomatch range_due
gate-nomatch range_due

# Merge the nets of gold and gate that induction proves equal (signal correspondence, scorr)
# before PDR. Each partition holds both copies of the placement state, and PDR otherwise
# proves their equality again in every partition.
[strategy pdr]
use sby
engine abc scorr; pdr

# Keep the bits of each bus in one partition. Each partition holds both copies of the
# placement state, so PDR then proves that state once per bus rather than once per bit.
[collect gd_qwin_place]
join win_plan_o
join planned_q
join w_q
join spill_ok_q
join rep_start_o
join over_q
join next_start_q
join next_end_q
join grant_end_ok_q
join fit_q
join end_q
join dyn_start_o
join due_next_q
join due_clear_q

# Merge the partitions that PDR proved at once in an earlier run, which saves the
# start-up of a solver run for each of them
[partition gd_qwin_place]
merge codewords,commit_sample_q,discover_on,dyn_ready_o,evt_refused_o,first_frame_q,g_judge*,grant_parity,grant_slot,grant_wire,head_asleep,head_calendar,overhead0,plan_ready_o,plan_start_o,request_hold_q,spill_words,win_spill_o,window_len
merge window_len_q,start_taken_q,spill_q,spill_ok_q,spill_new_q,ready_q,ranged_o,period_q,overhead_q,head_judged,head_busy_o,grant_end_ok_q,fit_q,evt_moved_o,due_clear_q,discover_due_q,windows_on_q,place_done_o,next_free,head_pop_o,grant_words_q,grant_slot_q,frames_q,frame_len_q,evt_skip_o,evt_open_o,done_q
