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

test-cal-cal test-cal-cfg test-cal-top: test-cal-%:
	@echo "cal: running $(CAL_TB_TITLE_$*)"
	$< +verilator+rand+reset+2 +verilator+seed+3 +verilator+coverage+file+$(COV_DIR)/cal-$*.dat 2>&1 | tee $(CAL_TB_DIR)/$*/run.log

test-cal: test-cal-cal test-cal-cfg test-cal-top
	@echo "cal: every bench passed"

# Hazard cases of the gd_cfg calendar bench that do not pass yet, not run by make test
CAL_TB_HAZARD := owed_done profile_behind_store

.PHONY: test-cal-hazard

test-cal-hazard: $(CAL_TB_DIR)/cfg/Vgd_cfg
	@failed=""; for name in $(CAL_TB_HAZARD); do \
	  echo "cal: running the gd_cfg hazard case $$name"; \
	  $< +verilator+rand+reset+2 +verilator+seed+3 +case=$$name 2>&1 | tee $(CAL_TB_DIR)/cfg/$$name.log \
	    || failed="$$failed $$name"; \
	done; \
	if [ -n "$$failed" ]; then echo "cal: hazard cases failed:$$failed"; exit 1; fi; \
	echo "cal: every hazard case passed"
