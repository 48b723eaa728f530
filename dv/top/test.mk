# Top-level harness and tests

TOP_TB_DIR := build/top-tb
TOP_TB_BIN := $(TOP_TB_DIR)/Vgd_top
TOP_TB_SRCS := $(wildcard dv/top/*.cpp)
TOP_MODEL_SRCS := $(filter-out dv/model/test_%.cpp,$(wildcard dv/model/*.cpp))
TOP_TB_PROBES := $(TOP_TB_DIR)/probes.vlt
TOP_RTL_FILES := $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.vlt')
TOP_TB_EXTRA_FLAGS ?=

# Continuous integration runs, a test name with an optional frame-count scale
TOP_TB_CI_A := harness_selftest axil_access main_small:0.42 frame_timing:0.6 dr1_snapshot_rule:0.67 \
	late_demand:0.5 dr7_aligned_drain:0.67 truncation_markers
TOP_TB_CI_B := main_full:0.67 error_records:0.6 big_onu:0.67 overload_short dr12_fec_packed:0.8 \
	dr3_idle_poll:0.4 calendar_check

# Acceptance runs, each a separate target so that make -j2 runs two at a time
TOP_TB_ACCEPT := overload_long fairness_a fairness_b dr3_idle_poll dr12_fec_packed_long \
	main_full_long activity

TOP_VERILATOR_FLAGS := --cc --exe --build -Wall --assert --x-initial unique --x-assign unique \
	--top-module gd_top -Mdir $(TOP_TB_DIR) -o Vgd_top -j 4 \
	-MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1" \
	-CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/top -I$(CURDIR)/dv/model"

TESTS += test-top

.PHONY: test-top top-tb accept accept-top $(addprefix accept-top-,$(TOP_TB_ACCEPT))

# Mark the probed signals public, from the probe table of the harness
$(TOP_TB_PROBES): dv/top/tb_probes.h
	@mkdir -p $(TOP_TB_DIR)
	@echo '`verilator_config' > $@
	@sed -n '/PROBE-TABLE-BEGIN/,/PROBE-TABLE-END/p' $< | \
	  sed -n 's/^ *{"[^"]*", *ProbeKind::[A-Za-z]*, *"\([^"]*\)", *"\([^"]*\)".*/public_flat_rd -module "\1" -var "\2"/p' >> $@

$(TOP_TB_BIN): $(TOP_TB_SRCS) $(wildcard dv/top/*.h) $(TOP_MODEL_SRCS) dv/model/gd_model.h \
		$(TOP_TB_PROBES) $(TOP_RTL_FILES)
	@echo "top: building the gd_top harness in $(TOP_TB_DIR)"
	$(VERILATOR) $(TOP_VERILATOR_FLAGS) $(TOP_TB_EXTRA_FLAGS) -f $(RTL_FLIST) $(LINT_WAIVERS) \
		$(TOP_TB_PROBES) $(abspath $(TOP_TB_SRCS) $(TOP_MODEL_SRCS))

top-tb: $(TOP_TB_BIN)

test-top: $(TOP_TB_BIN)
	@echo "top: running the top-level tests in two groups"
	@dv/top/run_tests.sh $(TOP_TB_BIN) "$(TOP_TB_CI_A)" "$(TOP_TB_CI_B)"

accept: accept-top

accept-top: $(addprefix accept-top-,$(TOP_TB_ACCEPT))
	@echo "top: $(words $(TOP_TB_ACCEPT)) acceptance runs passed"

$(addprefix accept-top-,$(TOP_TB_ACCEPT)): accept-top-%: $(TOP_TB_BIN)
	@mkdir -p $(TOP_TB_DIR)/accept
	@echo "top: acceptance run $*, log in $(TOP_TB_DIR)/accept/$*.log"
	@$(TOP_TB_BIN) $* 2>&1 | tee $(TOP_TB_DIR)/accept/$*.log
