# Calendar unit benches

CAL_TB_DIR := build/cal-tb
CAL_TB_VLT := dv/cal/tb_cal.vlt
CAL_RTL_FILES := rtl/gd_pkg.sv rtl/gd_reg_pkg.sv $(LINT_WAIVERS) $(LIB_FLIST) \
	$(wildcard rtl/cal/*.sv rtl/cal/*.f rtl/cfg/*.sv rtl/cfg/*.f rtl/alloc/gd_alloc_wire.sv \
	rtl/lib/*.sv rtl/lib/*.svh)
CAL_VERILATOR_FLAGS := --cc --exe --build -Wall --assert --x-initial unique --x-assign unique -j 2 \
	-CFLAGS "-O2 -std=c++17" $(LINT_WAIVERS) $(CAL_TB_VLT) -f $(LIB_FLIST) rtl/gd_pkg.sv \
	rtl/alloc/gd_alloc_wire.sv

TESTS += test-cal

.PHONY: test-cal

# The calendar of one port, from its copy to the grant lists of each frame
$(CAL_TB_DIR)/cal/Vgd_cal: $(CAL_RTL_FILES) dv/cal/tb_cal.cpp $(CAL_TB_VLT)
	@mkdir -p $(CAL_TB_DIR)/cal
	@echo "cal: building the gd_cal bench in $(CAL_TB_DIR)/cal"
	$(VERILATOR) $(CAL_VERILATOR_FLAGS) --top-module gd_cal -o Vgd_cal -GNUM_ALLOCS=64 \
	  -Mdir $(CAL_TB_DIR)/cal -f rtl/cal/gd_cal.f $(abspath dv/cal/tb_cal.cpp) \
	  > $(CAL_TB_DIR)/cal/build.log 2>&1 || { tail -n 40 $(CAL_TB_DIR)/cal/build.log; exit 1; }

# The commit check and the calendar copy of the configuration unit
$(CAL_TB_DIR)/cfg/Vgd_cfg: $(CAL_RTL_FILES) dv/cal/tb_cfg_cal.cpp $(CAL_TB_VLT)
	@mkdir -p $(CAL_TB_DIR)/cfg
	@echo "cal: building the gd_cfg calendar bench in $(CAL_TB_DIR)/cfg"
	$(VERILATOR) $(CAL_VERILATOR_FLAGS) --top-module gd_cfg -o Vgd_cfg -GNUM_PORTS=1 \
	  -GNUM_ONUS=16 -GNUM_ALLOCS=64 -Mdir $(CAL_TB_DIR)/cfg -f rtl/cfg/gd_cfg.f \
	  $(abspath dv/cal/tb_cfg_cal.cpp) \
	  > $(CAL_TB_DIR)/cfg/build.log 2>&1 || { tail -n 40 $(CAL_TB_DIR)/cfg/build.log; exit 1; }

test-cal: $(CAL_TB_DIR)/cal/Vgd_cal $(CAL_TB_DIR)/cfg/Vgd_cfg
	@echo "cal: running the gd_cal bench"
	$(CAL_TB_DIR)/cal/Vgd_cal +verilator+rand+reset+2 +verilator+seed+3 2>&1 | \
	  tee $(CAL_TB_DIR)/cal/run.log
	@echo "cal: running the gd_cfg calendar bench"
	$(CAL_TB_DIR)/cfg/Vgd_cfg +verilator+rand+reset+2 +verilator+seed+3 2>&1 | \
	  tee $(CAL_TB_DIR)/cfg/run.log
