# Hint intake unit testbench

HINT_TB_DIR := build/hint-tb
HINT_TB_SRCS := dv/hint/tb_hint.cpp
HINT_RTL_FLIST := rtl/hint/gd_hint.f
HINT_RTL_FILES := rtl/gd_pkg.sv $(LINT_WAIVERS) dv/hint/tb_hint.vlt \
	$(wildcard rtl/hint/*.sv rtl/lib/*.svh)

# Parameter sets of the bench
HINT_TB_BUILDS := four two
HINT_TB_PARAMS_four := NUM_PORTS=4
HINT_TB_PARAMS_two := NUM_PORTS=2

HINT_VERILATOR_FLAGS := --cc --exe --build -Wall --assert --x-initial unique --x-assign unique -j 2 \
	--top-module gd_hint -o Vgd_hint

TESTS += test-hint
TEST_MODELS += hint-tb

.PHONY: test-hint hint-tb $(addprefix test-hint-,$(HINT_TB_BUILDS))

# A bench that cannot be built fails
$(HINT_RTL_FLIST):
	@echo "error: $(HINT_RTL_FLIST) is missing, so gd_hint cannot be tested" >&2
	@exit 1

$(HINT_TB_DIR)/%/Vgd_hint: $(HINT_RTL_FLIST) $(HINT_RTL_FILES) $(HINT_TB_SRCS) $(SVA_SOURCES)
	@mkdir -p $(HINT_TB_DIR)/$*
	@echo "hint: building the $* bench in $(HINT_TB_DIR)/$*"
	$(VERILATOR) $(HINT_VERILATOR_FLAGS) -Mdir $(HINT_TB_DIR)/$* \
	  $(addprefix -G,$(HINT_TB_PARAMS_$*)) \
	  $(BENCH_CXX_FLAGS) -CFLAGS "-std=c++17 $(addprefix -DTB_,$(HINT_TB_PARAMS_$*))" \
	  $(LINT_WAIVERS) dv/hint/tb_hint.vlt +incdir+rtl/lib rtl/gd_pkg.sv -f $(HINT_RTL_FLIST) $(SVA_FLAGS) $(SIM_COVERAGE_FLAGS) \
	  $(abspath $(HINT_TB_SRCS)) \
	  > $(HINT_TB_DIR)/$*/build.log 2>&1 || { tail -n 40 $(HINT_TB_DIR)/$*/build.log; exit 1; }

hint-tb: $(foreach b,$(HINT_TB_BUILDS),$(HINT_TB_DIR)/$(b)/Vgd_hint)

$(addprefix test-hint-,$(HINT_TB_BUILDS)): test-hint-%: $(HINT_TB_DIR)/%/Vgd_hint
	@echo "hint: running the $* bench"
	$(HINT_TB_DIR)/$*/Vgd_hint +verilator+rand+reset+2 +verilator+seed+11 +verilator+coverage+file+$(COV_DIR)/hint-$*.dat 2>&1 | tee $(HINT_TB_DIR)/$*/run.log

test-hint: $(addprefix test-hint-,$(HINT_TB_BUILDS))
	@echo "hint: every bench passed"
