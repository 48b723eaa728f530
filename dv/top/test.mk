# Top-level harness and tests

TOP_TB_DIR := build/top-tb
TOP_TB_BIN := $(TOP_TB_DIR)/Vgd_top
TOP_TB_REGS_CHECK := dv/top/check_regs_header.cpp
TOP_TB_REGS_SPEC := dv/top/check_regs_spec.py
TOP_TB_SPEC_RESETS := dv/top/tb_spec_resets.h
TOP_TB_SRCS := $(filter-out $(TOP_TB_REGS_CHECK),$(wildcard dv/top/*.cpp))
TOP_MODEL_SRCS := $(filter-out dv/model/test_%.cpp,$(wildcard dv/model/*.cpp))
TOP_TB_PROBES := $(TOP_TB_DIR)/probes.vlt
TOP_RTL_FILES := $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.vlt')
TOP_TB_EXTRA_FLAGS ?=
TOP_TB_CXX_JOBS ?= 4

# Continuous integration runs, a test name with an optional frame-count scale, longest first
# so that the last runs to start are short ones. The first ones are ordered by their processor
# time in a run of each test alone.
TOP_TB_CI := frame_num_cycle early_edges uc5_windows eqd_overflow reset_asleep backpressure_hold short_period_skip \
	r2_6_calendar_wake status_demand_gaps hint_rate_off_store frame_timing:0.6 ranging_traffic \
	eqd_saturate window_spill_bound:0.5 \
	wake_before_release hint_window_edge \
	pwr_state_walk dr6_calendar_sleep dr13_window_wakes frame_num_history hint_reset dr1_wake_edges \
	hint_deleted_alloc range_cmd_at_boundary rate_switch_mid_cycle dr11_commit_refused:0.5 \
	eqd_read_at_post \
	hint_window r2_2_window_skip placement_end_late frame_num_pending \
	hint_two_same late_demand:0.5 error_records:0.6 \
	hint_snapshot_edges window_kind_field:0.5 wake_latency hint_backpressure:0.5 truncation_markers \
	deleted_alloc_record reset_first_access dr16_hint_horizon ranged_onu_n4:0.5 window_grant_words \
	eqd_back_to_back:0.75 ranging_frame_load:0.5 dr4_wake_all dr14_commit_window dr3_idle_poll:0.4 \
	window_rules ranged_onu_n1:0.5 rate_switch_window commit_during_table_command r2_5_sleepers \
	big_onu:0.67 activity_wakes_short dr7_aligned_drain:0.67 dr1_snapshot_rule:0.67 dr5_hint_stale \
	table_write_held main_full:0.67 reset_window port_off_on:0.5 weight_sweep:0.75 sla_write_held \
	commit_boundary_writes pwr_cmd_held_read wake_all_parked main_small:0.42 dr12_fec_packed:0.8 \
	calendar_check overload_short axil_access \
	window_model_check harness_selftest
TOP_TB_CI += ranged_onu_commit_n1 ranged_onu_commit_n4
TOP_TB_CI += commit_parked_reads:0.75 range_full_edges eqd_read_edges
TOP_TB_CI += range_full_after_boundary
TOP_TB_CI += range_hold_longest boundary_profile_ctrl report_plan_profiles
TOP_TB_CI += range_cmd_empty_boundary calendar_store_profile
TOP_TB_CI += report_plan_overflow
TOP_TB_CI += axil_edges axil_unaligned
TOP_TB_CI += reset_values
TOP_TB_CI += relock_commit deadline_guard_t15
TOP_TB_CI += frame_num_recent
TOP_TB_CI += calendar_bit_order renumber_late_records
TOP_TB_CI += report_ahead_reads sweep_writes renumber_reads sweep_writes_poll8 reset_frame_reads
TOP_TB_CI += snapshot_work snapshot_work_spaced
TOP_TB_CI += short_lock_2000_n1 short_lock_2000_n4 short_lock_200_n1 short_lock_200_n4
TOP_TB_CI += short_period_2000_n1 short_period_2000_n4 short_period_200_n1 short_period_200_n4
TOP_TB_CI += spill_wakes spill_wakes_full
TOP_TB_CI += snapshot_at_deadline snapshot_near_deadline
TOP_TB_CI += snapshot_at_deadline_idle
TOP_TB_CI += relock_early_lead relock_after_snapshot relock_late_commit sync_missing_t_plus_1
TOP_TB_CI += relock_boundary_sweep relock_boundary_n4 relock_boundary_n2 relock_t_plus_1_cycle relock_before_boundary
TOP_TB_CI += late_start_n4 late_start_n2 late_first_frame_n2 truncation_markers_n4

# Runs that count coverage. With the files of the unit benches, these runs hit every line, branch
# and cover point of the report that an earlier and larger set of coverage runs hit. A later test
# counts only once it is listed here. The other runs use a harness without coverage, which runs
# them in a little over half the time.
TOP_TB_COV := axil_access commit_during_table_command deleted_alloc_record
TOP_TB_COV += eqd_back_to_back eqd_overflow error_records frame_num_cycle
TOP_TB_COV += frame_timing hint_deleted_alloc hint_snapshot_edges rate_switch_window reset_asleep
TOP_TB_COV += table_write_held truncation_markers uc5_windows
TOP_TB_COV += early_edges sync_missing_t_plus_1
TOP_TB_COV += relock_boundary_n4

# Runs on the two-port harness, which simulates faster than the four-port ones. A test goes here
# when its code drives ports 0 and 1 only and it does not count coverage. Every other run goes on a
# four-port harness, as do the tests of the shared units' arbitration between more than two ports.
TOP_TB_TWO := weight_sweep late_demand dr1_snapshot_rule
TOP_TB_TWO += dr3_idle_poll r2_5_sleepers r2_6_calendar_wake dr6_calendar_sleep pwr_state_walk
TOP_TB_TWO += hint_backpressure hint_two_same hint_reset dr16_hint_horizon dr5_hint_stale
TOP_TB_TWO += ranging_traffic dr13_window_wakes eqd_saturate window_rules reset_window
TOP_TB_TWO += window_kind_field window_grant_words ranging_frame_load ranged_onu_n4 port_off_on
TOP_TB_TWO += sla_write_held commit_boundary_writes pwr_cmd_held_read
TOP_TB_TWO += rate_switch_mid_cycle dr1_wake_edges hint_window r2_2_window_skip dr4_wake_all
TOP_TB_TWO += dr14_commit_window ranged_onu_n1 calendar_check ranged_onu_commit_n1 ranged_onu_commit_n4
TOP_TB_TWO += commit_parked_reads range_full_edges eqd_read_edges range_full_after_boundary
TOP_TB_TWO += dr11_commit_refused window_spill_bound
TOP_TB_TWO += range_hold_longest boundary_profile_ctrl report_plan_profiles
TOP_TB_TWO += range_cmd_empty_boundary calendar_store_profile eqd_read_at_post
TOP_TB_TWO += range_cmd_at_boundary report_plan_overflow frame_num_history
TOP_TB_TWO += status_demand_gaps
TOP_TB_TWO += hint_rate_off_store frame_num_pending placement_end_late
TOP_TB_TWO += wake_before_release hint_window_edge reset_first_access
TOP_TB_TWO += axil_edges axil_unaligned
TOP_TB_TWO += reset_values
TOP_TB_TWO += relock_commit deadline_guard_t15
TOP_TB_TWO += frame_num_recent
TOP_TB_TWO += calendar_bit_order renumber_late_records
TOP_TB_TWO += report_ahead_reads sweep_writes renumber_reads sweep_writes_poll8 reset_frame_reads
TOP_TB_TWO += spill_wakes spill_wakes_full
TOP_TB_TWO += snapshot_at_deadline snapshot_near_deadline
TOP_TB_TWO += snapshot_at_deadline_idle
TOP_TB_TWO += snapshot_work snapshot_work_spaced
TOP_TB_TWO += short_lock_2000_n1 short_lock_2000_n4 short_lock_200_n1 short_lock_200_n4
TOP_TB_TWO += short_period_2000_n1 short_period_2000_n4 short_period_200_n1 short_period_200_n4
TOP_TB_TWO += relock_early_lead relock_after_snapshot relock_late_commit
TOP_TB_TWO += late_first_frame_n2 truncation_markers_n4
TOP_TB_TWO += relock_boundary_sweep relock_boundary_n2 relock_t_plus_1_cycle relock_before_boundary

# Runs that fail on a known issue of the design, each listed in the README's known issues.
# make test runs them and reports them apart, and fails when one of them passes, so that a
# fixed issue leaves the list.
TOP_TB_KNOWN_FAIL := reset_frame_reads report_ahead_reads sweep_writes_poll8 spill_wakes_full
TOP_TB_KNOWN_FAIL += short_period_2000_n1 short_period_2000_n4 short_period_200_n1 short_period_200_n4

# Runs again on the full-size harness built with the macro models, with the scale of TOP_TB_CI,
# and on the harness of the layout build, at full scale. The four-port runs that count no
# coverage run on the harness with the macro models as well, main_small among them. The 256
# allocs of the layout build let axil_edges write a calendar alloc at or above NUM_ALLOCS, which
# the alloc field of a 1,024-alloc build cannot name.
TOP_TB_MACROS := dr4_wake_all uc5_windows
TOP_TB_PNR_CI := main_full main_small axil_edges

TOP_TB_NAMES = $(foreach entry,$(TOP_TB_CI),$(firstword $(subst :, ,$(entry))))
TOP_TB_TEST_DIR := $(TOP_TB_DIR)/tests
TOP_TB_RUNS = $(addprefix $(TOP_TB_TEST_DIR)/,$(addsuffix .result,$(TOP_TB_NAMES)))
TOP_TB_MACRO_RUNS = $(addprefix $(TOP_TB_TEST_DIR)/macros-,$(addsuffix .result,$(TOP_TB_MACROS)))
TOP_TB_PNR_RUNS = $(addprefix $(TOP_TB_TEST_DIR)/pnr-,$(addsuffix .result,$(TOP_TB_PNR_CI)))
TOP_TB_RESULT_NAMES = $(TOP_TB_NAMES) $(addprefix macros-,$(TOP_TB_MACROS)) $(addprefix pnr-,$(TOP_TB_PNR_CI))
TOP_TB_COV_NAMES = $(filter $(TOP_TB_COV),$(TOP_TB_NAMES))
ifneq ($(filter $(TOP_TB_COV),$(TOP_TB_TWO)),)
$(error TOP_TB_TWO names coverage runs, which count on the four-port harness: $(filter $(TOP_TB_COV),$(TOP_TB_TWO)))
endif
ifneq ($(filter-out $(TOP_TB_NAMES),$(TOP_TB_COV) $(TOP_TB_TWO) $(TOP_TB_MACROS) $(TOP_TB_KNOWN_FAIL)),)
$(error TOP_TB_COV, TOP_TB_TWO, TOP_TB_MACROS or TOP_TB_KNOWN_FAIL names runs that are not in TOP_TB_CI: \
  $(filter-out $(TOP_TB_NAMES),$(TOP_TB_COV) $(TOP_TB_TWO) $(TOP_TB_MACROS) $(TOP_TB_KNOWN_FAIL)))
endif
# Harness of the other runs, the one of make test when it does not count coverage
TOP_TB_RUN_PLAIN_BIN = $(if $(strip $(SIM_COVERAGE_FLAGS)),$(TOP_TB_MACROS_BIN),$(TOP_TB_BIN))
TOP_TB_TWO_BINS = $(if $(strip $(TOP_TB_TWO)),$(TOP_TB_TWO_BIN))

# Harness of one run
top_run_harness = $(if $(filter $(1),$(TOP_TB_COV)),$(TOP_TB_BIN),$(if $(filter $(1),$(TOP_TB_TWO)),$(TOP_TB_TWO_BIN),$(TOP_TB_RUN_PLAIN_BIN)))
TOP_TB_FAIL_LINES := 40

# Hazard tests that do not pass yet, run by make test-top-hazard on the two-port harness and
# moved into the lists above once they pass. Each drives ports 0 and 1 only.
TOP_TB_HAZARD :=
TOP_TB_HAZARD_RUNS = $(addprefix $(TOP_TB_TEST_DIR)/hazard-,$(addsuffix .result,$(TOP_TB_HAZARD)))

# Acceptance runs, each a separate target so that make -j2 runs two at a time. The epoch
# wrap runs need the harness built with EPOCH_BITS = 9. epoch_wrap takes about an hour, and
# hint_rate_off_store, which make test runs without its wrap, a few minutes.
TOP_TB_ACCEPT := overload_long fairness_a fairness_b dr3_idle_poll dr12_fec_packed_long \
	main_full_long activity activity_asleep activity_wakes activity_calendar uc4_fronthaul wake_latency_long uc6_reprovision \
	uc5_windows_long
TOP_TB_ACCEPT_EPOCH9 := epoch_wrap hint_rate_off_store

# Tests that make test ran until their run time moved them here, with the scale and on the
# harness that make test gave them: the two-port harness for those of TOP_TB_ACCEPT_CI_TWO,
# and the four-port harness with the macro models for the others. Each runs as accept-ci-NAME,
# so that uc6_reprovision runs both at its make test scale and as the long run above.
TOP_TB_ACCEPT_CI := uc6_reprovision:0.08 power_states uc4_fronthaul_short record_history_window:0.5
TOP_TB_ACCEPT_CI_TWO := record_history_window
TOP_TB_ACCEPT_CI_NAMES = $(foreach entry,$(TOP_TB_ACCEPT_CI),$(firstword $(subst :, ,$(entry))))
ifneq ($(filter $(TOP_TB_ACCEPT_CI_NAMES),$(TOP_TB_NAMES)),)
$(error TOP_TB_ACCEPT_CI names tests that make test runs: $(filter $(TOP_TB_ACCEPT_CI_NAMES),$(TOP_TB_NAMES)))
endif
ifneq ($(filter-out $(TOP_TB_ACCEPT_CI_NAMES),$(TOP_TB_ACCEPT_CI_TWO)),)
$(error TOP_TB_ACCEPT_CI_TWO names tests that are not in TOP_TB_ACCEPT_CI: $(filter-out $(TOP_TB_ACCEPT_CI_NAMES),$(TOP_TB_ACCEPT_CI_TWO)))
endif
accept_ci_harness = $(if $(filter $(1),$(TOP_TB_ACCEPT_CI_TWO)),$(TOP_TB_TWO_BIN),$(TOP_TB_MACROS_BIN))

# Compile the code that runs once at -O0. The coverage table of a coverage build is one
# function of about 16,000 calls, which took 889 s at -O1 and 13 s at -O0. Leave -O out of
# CFLAGS, which would come after OPT_SLOW and override it. The options of the code that
# runs in every cycle, and of the harness and the model, are in dv/top/harness_cxx.mk. Split
# the functions of the model, because the clock-edge function with its coverage counters
# otherwise takes one compiler process 12 minutes or more.
# make mutants sets TOP_TB_LTO empty, because a link-time optimized build compiles the whole
# model again at its link, where the compiler cache gives a mutant copy the objects of every
# file that its fault left unchanged. The two-port harness, which ran no faster with it, is
# built the same way, so that the mutant rows of make mutants reuse its objects.
TOP_TB_LTO ?= 1
TOP_CXX_MAKEFILE := $(CURDIR)/dv/top/harness_cxx.mk
TOP_CXX_MAKEFLAGS = $(if $(TOP_TB_LTO),TOP_LTO_JOBS=$(TOP_TB_CXX_JOBS) -f $(TOP_CXX_MAKEFILE),OPT_FAST=-O2)
# Build the harnesses without link-time optimization without vectorizing. GCC vectorized the
# sampling of the concurrent assertions in the two-port harness into aligned 16-byte loads
# of members that lie 8 bytes off that alignment, and the harness stopped with a segmentation
# fault in its first evaluation. The cause of the wrong alignment was not found.
TOP_CXX_CFLAGS = $(if $(TOP_TB_LTO),,-fno-tree-vectorize)
TOP_VERILATOR_FLAGS = --cc --exe --build -Wall --assert --x-initial unique --x-assign unique \
	--top-module gd_top -Mdir $(1) -o Vgd_top -j $(TOP_TB_CXX_JOBS) --output-split-cfuncs 3000 \
	-MAKEFLAGS "OPT_SLOW=-O0 $(TOP_CXX_MAKEFLAGS)" \
	-CFLAGS "-std=c++17 -I$(CURDIR)/dv/top -I$(CURDIR)/dv/model $(TOP_CXX_CFLAGS) $(2)"

# Harness without coverage for the acceptance runs
TOP_TB_PLAIN_DIR := build/top-tb-plain
TOP_TB_PLAIN_BIN := $(TOP_TB_PLAIN_DIR)/Vgd_top

# Second harness build whose stored epochs wrap after 512 frames
TOP_TB_EPOCH9_DIR := build/top-tb-epoch9
TOP_TB_EPOCH9_BIN := $(TOP_TB_EPOCH9_DIR)/Vgd_top

# Harness of two ports at full size without coverage, for the tests that drive ports 0 and 1 only
TOP_TB_TWO_DIR := build/top-tb-two
TOP_TB_TWO_BIN := $(TOP_TB_TWO_DIR)/Vgd_top

# Full-size harness with the macro models of the RAMs and register files
TOP_TB_MACROS_DIR := build/top-tb-macros
TOP_TB_MACROS_BIN := $(TOP_TB_MACROS_DIR)/Vgd_top

# Harness of the layout build: one port, 64 ONUs and 256 allocs with the macro models, and no
# probes, so that the same harness also builds against the netlist. Its test fills every ONU and
# alloc entry of the build and checks every grant against the model.
TOP_TB_PNR_DIR := build/top-tb-pnr
TOP_TB_PNR_BIN := $(TOP_TB_PNR_DIR)/Vgd_top
TOP_TB_PNR_SIZES := -DGD_TB_PORTS=1 -DGD_TB_ONUS=64 -DGD_TB_ALLOCS=256 -DGD_TB_PROBES=0
TOP_TB_PNR_TEST ?= main_full

TESTS += test-top
TEST_MODELS += top-tb $(TOP_TB_TWO_BINS) top-tb-macros $(if $(strip $(TOP_TB_PNR_CI)),top-tb-pnr)

.PHONY: test-top $(TOP_TB_RUNS) $(TOP_TB_MACRO_RUNS) $(TOP_TB_PNR_RUNS) top-tb top-tb-plain top-tb-two top-tb-macros \
	top-tb-epoch9 top-tb-pnr test-top-pnr test-top-hazard accept \
	accept-top \
	$(addprefix accept-top-,$(TOP_TB_ACCEPT) $(TOP_TB_ACCEPT_EPOCH9)) $(addprefix accept-ci-,$(TOP_TB_ACCEPT_CI_NAMES))

# Mark the probed signals public, from the probe table of the harness
$(TOP_TB_PROBES): dv/top/tb_probes.h
	@mkdir -p $(TOP_TB_DIR)
	@echo '`verilator_config' > $@
	@sed -n '/PROBE-TABLE-BEGIN/,/PROBE-TABLE-END/p' $< | \
	  sed -n 's/^ *{"[^"]*", *ProbeKind::[A-Za-z]*, *"\([^"]*\)", *"\([^"]*\)".*/public_flat_rd -module "\1" -var "\2"/p' >> $@

TOP_TB_DEPS = $(TOP_TB_SRCS) $(wildcard dv/top/*.h) $(TOP_MODEL_SRCS) dv/model/gd_model.h $(TOP_TB_PROBES) \
	$(TOP_CXX_MAKEFILE) $(TOP_RTL_FILES) $(SVA_SOURCES)

# Verilate and compile one harness: folder, C++ defines, Verilator options, options ahead of the RTL
top_harness = $(VERILATOR) $(call TOP_VERILATOR_FLAGS,$(1),$(2)) $(TOP_TB_EXTRA_FLAGS) $(4) -f $(RTL_FLIST) \
	$(LINT_WAIVERS) $(SVA_FLAGS) $(3) $(TOP_TB_PROBES) $(abspath $(TOP_TB_SRCS) $(TOP_MODEL_SRCS))

# The four-port harness of make test counts coverage with the flags of dv/cover, and the others do not
$(TOP_TB_BIN): $(TOP_TB_DEPS)
	@echo "top: building the gd_top harness in $(TOP_TB_DIR)$(if $(strip $(SIM_COVERAGE_FLAGS)), with coverage)"
	$(call top_harness,$(TOP_TB_DIR),,$(SIM_COVERAGE_FLAGS) $(if $(strip $(SIM_COVERAGE_FLAGS)),$(COV_TOP_FLAGS)))

$(TOP_TB_PLAIN_BIN): $(TOP_TB_DEPS)
	@echo "top: building the gd_top harness without coverage in $(TOP_TB_PLAIN_DIR)"
	$(call top_harness,$(TOP_TB_PLAIN_DIR),,)

$(TOP_TB_TWO_BIN): TOP_TB_LTO :=
$(TOP_TB_TWO_BIN): $(TOP_TB_DEPS)
	@echo "top: building the gd_top harness of two ports without coverage in $(TOP_TB_TWO_DIR)"
	$(call top_harness,$(TOP_TB_TWO_DIR),-DGD_TB_PORTS=2,-GNUM_PORTS=2)

$(TOP_TB_MACROS_BIN): $(TOP_TB_DEPS)
	@echo "top: building the gd_top harness with the macro models without coverage in $(TOP_TB_MACROS_DIR)"
	$(call top_harness,$(TOP_TB_MACROS_DIR),,,$(addprefix -D,$(BUILD_DEFINES_pnr)) $(BUILD_FILES_pnr))

$(TOP_TB_EPOCH9_BIN): $(TOP_TB_DEPS)
	@echo "top: building the gd_top harness with EPOCH_BITS = 9 in $(TOP_TB_EPOCH9_DIR)"
	$(call top_harness,$(TOP_TB_EPOCH9_DIR),-DGD_TB_EPOCH_BITS=9,-GEPOCH_BITS=9)

$(TOP_TB_PNR_BIN): $(TOP_TB_SRCS) $(wildcard dv/top/*.h) $(TOP_MODEL_SRCS) dv/model/gd_model.h \
		$(TOP_CXX_MAKEFILE) $(TOP_RTL_FILES) $(SVA_SOURCES)
	@echo "top: building the gd_top harness of the layout build in $(TOP_TB_PNR_DIR)"
	$(VERILATOR) $(call TOP_VERILATOR_FLAGS,$(TOP_TB_PNR_DIR),$(TOP_TB_PNR_SIZES)) $(call verilator_args,pnr) \
		$(BUILD_FILES_pnr) -f $(RTL_FLIST) $(LINT_WAIVERS) $(SVA_FLAGS) $(abspath $(TOP_TB_SRCS) $(TOP_MODEL_SRCS))

top-tb: $(TOP_TB_BIN)

top-tb-plain: $(TOP_TB_PLAIN_BIN)

top-tb-two: $(TOP_TB_TWO_BIN)

top-tb-macros: $(TOP_TB_MACROS_BIN)

top-tb-pnr: $(TOP_TB_PNR_BIN)

top-tb-epoch9: $(TOP_TB_EPOCH9_BIN)

# Run each hazard test in its own process, and fail when any failed
.PHONY: $(TOP_TB_HAZARD_RUNS)
$(TOP_TB_HAZARD_RUNS): $(TOP_TB_TEST_DIR)/hazard-%.result: $(TOP_TB_TWO_BIN)
	$(call top_run,$(TOP_TB_TWO_BIN),$*,$(TOP_TB_TEST_DIR)/hazard-$*.log,$@,)

test-top-hazard: $(TOP_TB_HAZARD_RUNS)
	@echo "top: ran the hazard tests: $(or $(strip $(TOP_TB_HAZARD)),none are listed)"
	@failed=0; for name in $(TOP_TB_HAZARD); do \
	  if [ "$$(cat $(TOP_TB_TEST_DIR)/hazard-$$name.result 2>/dev/null)" != PASS ]; then failed=$$((failed + 1)); fi; \
	done; \
	echo "top: $$failed of $(words $(TOP_TB_HAZARD)) hazard tests failed"; \
	test $$failed -eq 0

# Run one top-level test in its own process with its own log and result: harness, entry, log,
# result, coverage file
define top_run
@mkdir -p $(TOP_TB_TEST_DIR)
@rm -f $(4)
@name=$(firstword $(subst :, ,$(2))); \
echo "top: $(2) started on $(1), log in $(3)"; start=$$(date +%s); \
if $(1) $(if $(5),+verilator+coverage+file+$(5)) $(2) > $(3) 2>&1 && grep -q "^PASS $$name " $(3); then \
  echo "top: $$(grep "^PASS $$name " $(3)) on $(1) in $$(( $$(date +%s) - start )) s"; echo PASS > $(4); \
else \
  tail -n $(TOP_TB_FAIL_LINES) $(3) | sed "s/^/top: $$name: /"; \
  echo "top: $$name FAILED on $(1)$(if $(filter $(firstword $(subst :, ,$(2))),$(TOP_TB_KNOWN_FAIL)), as a known failure of TOP_TB_KNOWN_FAIL), log in $(3)"; \
  echo FAIL > $(4); \
fi
endef

# Differences between the register header and the specification, each listed in the README's
# known issues. The check reports them apart and fails when one of them no longer occurs.
TOP_TB_REGS_KNOWN := IRQ_GLB.fields

# Check the register header against the harness constants, then against the register tables of
# the specification, and check that the reset table of the harness matches those tables
TESTS += test-regs-header
.PHONY: test-regs-header
test-regs-header: $(TOP_TB_REGS_CHECK) $(TOP_TB_REGS_SPEC) $(TOP_TB_SPEC_RESETS) doc/interface.rst include/gd_regs.h \
		dv/top/tb_common.h dv/top/tb_tables.h dv/model/gd_model.h
	@echo "regs: checking include/gd_regs.h against the harness constants"
	g++ -std=c++17 -Wall -Wextra -Werror -fsyntax-only -Iinclude -Idv/top -Idv/model $(TOP_TB_REGS_CHECK)
	@echo "regs: checking include/gd_regs.h against the register tables of the interface specification"
	$(PYTHON) $(TOP_TB_REGS_SPEC) --spec doc/interface.rst --header include/gd_regs.h --table $(TOP_TB_SPEC_RESETS) \
		$(addprefix --known ,$(TOP_TB_REGS_KNOWN))
	@echo "regs: header check passed"

# Run every top-level test of make test on its harness
$(TOP_TB_RUNS): $(TOP_TB_TEST_DIR)/%.result: $(TOP_TB_BIN) $(TOP_TB_RUN_PLAIN_BIN) $(TOP_TB_TWO_BINS)
	$(call top_run,$(call top_run_harness,$*),$(filter $* $*:%,$(TOP_TB_CI)),$(TOP_TB_TEST_DIR)/$*.log,$@,$(if $(filter $*,$(TOP_TB_COV)),$(COV_DIR)/top-$*.dat))

$(TOP_TB_MACRO_RUNS): $(TOP_TB_TEST_DIR)/macros-%.result: $(TOP_TB_MACROS_BIN)
	$(call top_run,$(TOP_TB_MACROS_BIN),$(filter $* $*:%,$(TOP_TB_CI)),$(TOP_TB_TEST_DIR)/macros-$*.log,$@,)

$(TOP_TB_PNR_RUNS): $(TOP_TB_TEST_DIR)/pnr-%.result: $(TOP_TB_PNR_BIN)
	$(call top_run,$(TOP_TB_PNR_BIN),$*,$(TOP_TB_TEST_DIR)/pnr-$*.log,$@,)

# Run the layout build's test on its RTL
test-top-pnr: $(TOP_TB_PNR_BIN)
	@echo "top: $(TOP_TB_PNR_TEST) on the RTL of the layout build, log in $(TOP_TB_PNR_DIR)/$(TOP_TB_PNR_TEST).log"
	@$(TOP_TB_PNR_BIN) $(TOP_TB_PNR_TEST) 2>&1 | tee $(TOP_TB_PNR_DIR)/$(TOP_TB_PNR_TEST).log
	@grep -q "^PASS $(firstword $(subst :, ,$(TOP_TB_PNR_TEST))) " $(TOP_TB_PNR_DIR)/$(TOP_TB_PNR_TEST).log

# Count the results of every test, and fail when any test failed or left no result, or when a
# known failure passed or ended without the FAIL line that the harness prints, as in a crash
test-top: $(TOP_TB_RUNS) $(TOP_TB_MACRO_RUNS) $(TOP_TB_PNR_RUNS)
	@passed=0; failed=0; known=0; failures=""; \
	for name in $(TOP_TB_RESULT_NAMES); do \
	  result=$$(cat $(TOP_TB_TEST_DIR)/$$name.result 2>/dev/null); \
	  case " $(TOP_TB_KNOWN_FAIL) " in \
	    *" $$name "*) \
	      if [ "$$result" = FAIL ] && grep -q "^FAIL $$name (" $(TOP_TB_TEST_DIR)/$$name.log; then \
	        known=$$((known + 1)); echo "top: $$name: known failure, listed in TOP_TB_KNOWN_FAIL"; \
	      elif [ "$$result" = PASS ]; then failed=$$((failed + 1)); failures="$$failures $$name"; \
	        echo "top: $$name: PASSED but is listed in TOP_TB_KNOWN_FAIL, take it off the list and the known issues"; \
	      else failed=$$((failed + 1)); failures="$$failures $$name"; \
	        echo "top: $$name: listed in TOP_TB_KNOWN_FAIL but ended without its FAIL line"; fi ;; \
	    *) \
	      if [ "$$result" = PASS ]; then passed=$$((passed + 1)); \
	      else failed=$$((failed + 1)); failures="$$failures $$name"; fi ;; \
	  esac; \
	done; \
	if [ $$failed -ne 0 ]; then echo "top: failed:$$failures"; fi; \
	echo "top: $$passed passed, $$failed failed, $$known known failures"; \
	test $$failed -eq 0

accept: accept-top

accept-top: $(addprefix accept-top-,$(TOP_TB_ACCEPT) $(TOP_TB_ACCEPT_EPOCH9)) $(addprefix accept-ci-,$(TOP_TB_ACCEPT_CI_NAMES))
	@echo "top: $(words $(TOP_TB_ACCEPT) $(TOP_TB_ACCEPT_EPOCH9) $(TOP_TB_ACCEPT_CI_NAMES)) acceptance runs passed"

$(addprefix accept-top-,$(TOP_TB_ACCEPT)): accept-top-%: $(TOP_TB_PLAIN_BIN)
	@mkdir -p $(TOP_TB_PLAIN_DIR)/accept
	@echo "top: acceptance run $*, log in $(TOP_TB_PLAIN_DIR)/accept/$*.log"
	@$(TOP_TB_PLAIN_BIN) $* 2>&1 | tee $(TOP_TB_PLAIN_DIR)/accept/$*.log

$(addprefix accept-top-,$(TOP_TB_ACCEPT_EPOCH9)): accept-top-%: $(TOP_TB_EPOCH9_BIN)
	@mkdir -p $(TOP_TB_EPOCH9_DIR)/accept
	@echo "top: acceptance run $* on the EPOCH_BITS = 9 build, log in $(TOP_TB_EPOCH9_DIR)/accept/$*.log"
	@$(TOP_TB_EPOCH9_BIN) $* 2>&1 | tee $(TOP_TB_EPOCH9_DIR)/accept/$*.log

$(addprefix accept-ci-,$(TOP_TB_ACCEPT_CI_NAMES)): accept-ci-%: $(TOP_TB_TWO_BIN) $(TOP_TB_MACROS_BIN)
	@mkdir -p $(TOP_TB_DIR)/accept
	@echo "top: acceptance run $(filter $* $*:%,$(TOP_TB_ACCEPT_CI)) on $(call accept_ci_harness,$*), log in $(TOP_TB_DIR)/accept/$*.log"
	@$(call accept_ci_harness,$*) $(filter $* $*:%,$(TOP_TB_ACCEPT_CI)) 2>&1 | tee $(TOP_TB_DIR)/accept/$*.log
