# Calendar unit benches

CAL_TB_DIR := build/cal-tb
CAL_TB_VLT := dv/cal/tb_cal.vlt
CAL_RTL_FILES := $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.vlt')
CAL_TB_DEPS := $(CAL_RTL_FILES) dv/cal/cal_bench.h $(CAL_TB_VLT)
CAL_VERILATOR_FLAGS := --cc --exe --build -Wall --assert --x-initial unique --x-assign unique -j 2 \
	$(BENCH_CXX_FLAGS) -CFLAGS "-std=c++17 -I$(CURDIR)/dv/cal" $(LINT_WAIVERS) $(CAL_TB_VLT)
CAL_UNIT_FILES := -f $(LIB_FLIST) rtl/gd_pkg.sv rtl/alloc/gd_alloc_wire.sv

TESTS += test-cal
TEST_MODELS += cal-tb

.PHONY: test-cal cal-tb test-cal-cal test-cal-cfg test-cal-top

# The calendar of one port, from its copy to the grant lists of each frame
$(CAL_TB_DIR)/cal/Vgd_cal: $(CAL_TB_DEPS) dv/cal/tb_cal.cpp
	@mkdir -p $(CAL_TB_DIR)/cal
	@echo "cal: building the gd_cal bench in $(CAL_TB_DIR)/cal"
	$(VERILATOR) $(CAL_VERILATOR_FLAGS) --top-module gd_cal -o Vgd_cal -GNUM_ALLOCS=64 \
	  -Mdir $(CAL_TB_DIR)/cal $(CAL_UNIT_FILES) -f rtl/cal/gd_cal.f $(SIM_COVERAGE_FLAGS) $(abspath dv/cal/tb_cal.cpp) \
	  > $(CAL_TB_DIR)/cal/build.log 2>&1 || { tail -n 40 $(CAL_TB_DIR)/cal/build.log; exit 1; }

# The commit check and the calendar copy of the configuration unit
$(CAL_TB_DIR)/cfg/Vgd_cfg: $(CAL_TB_DEPS) dv/cal/tb_cfg_cal.cpp
	@mkdir -p $(CAL_TB_DIR)/cfg
	@echo "cal: building the gd_cfg calendar bench in $(CAL_TB_DIR)/cfg"
	$(VERILATOR) $(CAL_VERILATOR_FLAGS) --top-module gd_cfg -o Vgd_cfg -GNUM_PORTS=1 \
	  -GNUM_ONUS=16 -GNUM_ALLOCS=64 -Mdir $(CAL_TB_DIR)/cfg $(CAL_UNIT_FILES) -f rtl/cfg/gd_cfg.f $(SIM_COVERAGE_FLAGS) \
	  $(abspath dv/cal/tb_cfg_cal.cpp) \
	  > $(CAL_TB_DIR)/cfg/build.log 2>&1 || { tail -n 40 $(CAL_TB_DIR)/cfg/build.log; exit 1; }

# Calendar grants of a one-port top level on its map stream
$(CAL_TB_DIR)/top/Vgd_top: $(CAL_TB_DEPS) dv/cal/tb_top_cal.cpp
	@mkdir -p $(CAL_TB_DIR)/top
	@echo "cal: building the one-port gd_top calendar bench in $(CAL_TB_DIR)/top"
	$(VERILATOR) $(CAL_VERILATOR_FLAGS) --top-module gd_top -o Vgd_top -GNUM_PORTS=1 \
	  -GNUM_ONUS=16 -GNUM_ALLOCS=64 -Mdir $(CAL_TB_DIR)/top -f $(RTL_FLIST) $(SIM_COVERAGE_FLAGS) \
	  $(abspath dv/cal/tb_top_cal.cpp) \
	  > $(CAL_TB_DIR)/top/build.log 2>&1 || { tail -n 40 $(CAL_TB_DIR)/top/build.log; exit 1; }

# Build the three calendar benches
cal-tb: $(CAL_TB_DIR)/cal/Vgd_cal $(CAL_TB_DIR)/cfg/Vgd_cfg $(CAL_TB_DIR)/top/Vgd_top

# Run the three calendar benches side by side
CAL_TB_TITLE_cal := the gd_cal bench
CAL_TB_TITLE_cfg := the gd_cfg calendar bench
CAL_TB_TITLE_top := the one-port gd_top calendar bench

test-cal-cal: $(CAL_TB_DIR)/cal/Vgd_cal
test-cal-cfg: $(CAL_TB_DIR)/cfg/Vgd_cfg
test-cal-top: $(CAL_TB_DIR)/top/Vgd_top

test-cal-cal test-cal-top: test-cal-%:
	@echo "cal: running $(CAL_TB_TITLE_$*)"
	$< +verilator+rand+reset+2 +verilator+seed+3 +verilator+coverage+file+$(COV_DIR)/cal-$*.dat 2>&1 | tee $(CAL_TB_DIR)/$*/run.log

# Cases of the gd_cfg calendar bench that run after its rounds, each in a process of its own
# without a coverage file, so that the coverage of the bench stays that of its rounds
CAL_TB_CASES := owed_done profile_behind_store frame_pending calendar_rule

# Run the named cases of the gd_cfg calendar bench and fail on any that fails: cases, kind
cal_run_cases = @failed=""; for name in $(1); do \
	  echo "cal: running the gd_cfg $(2) $$name"; \
	  $< +verilator+rand+reset+2 +verilator+seed+3 +case=$$name 2>&1 | tee $(CAL_TB_DIR)/cfg/$$name.log \
	    || failed="$$failed $$name"; \
	done; \
	if [ -n "$$failed" ]; then echo "cal: $(2)s failed:$$failed"; exit 1; fi; \
	echo "cal: every $(2) passed, $(words $(1)) run"

test-cal-cfg:
	@echo "cal: running $(CAL_TB_TITLE_cfg)"
	$< +verilator+rand+reset+2 +verilator+seed+3 +verilator+coverage+file+$(COV_DIR)/cal-cfg.dat 2>&1 | tee $(CAL_TB_DIR)/cfg/run.log
	$(call cal_run_cases,$(CAL_TB_CASES),case)

test-cal: test-cal-cal test-cal-cfg test-cal-top
	@echo "cal: every bench passed"

# Hazard cases of the gd_cfg calendar bench that do not pass yet, not run by make test, and
# moved into CAL_TB_CASES once they pass
CAL_TB_HAZARD :=

.PHONY: test-cal-hazard

test-cal-hazard: $(CAL_TB_DIR)/cfg/Vgd_cfg
	$(call cal_run_cases,$(CAL_TB_HAZARD),hazard case)
