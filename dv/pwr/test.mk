# Power unit testbench

PWR_TB_DIR := build/pwr-tb
PWR_TB_SRCS := dv/pwr/tb_pwr.cpp
PWR_RTL_FLIST := rtl/pwr/gd_pwr.f
PWR_RTL_FILES := rtl/gd_pkg.sv $(LINT_WAIVERS) dv/pwr/tb_pwr.vlt dv/pwr/tb_pwr_top.sv \
	$(wildcard rtl/pwr/*.sv rtl/lib/*.sv rtl/lib/*.svh)

PWR_VERILATOR_FLAGS := --cc --exe --build -Wall --assert --x-initial unique --x-assign unique -j 2 \
	--top-module tb_pwr_top -o Vtb_pwr

TESTS += test-pwr
TEST_MODELS += pwr-tb

.PHONY: test-pwr pwr-tb

# A bench that cannot be built fails
$(PWR_RTL_FLIST):
	@echo "error: $(PWR_RTL_FLIST) is missing, so gd_pwr cannot be tested" >&2
	@exit 1

$(PWR_TB_DIR)/Vtb_pwr: $(PWR_RTL_FLIST) $(PWR_RTL_FILES) $(PWR_TB_SRCS) $(SVA_SOURCES)
	@mkdir -p $(PWR_TB_DIR)
	@echo "pwr: building the bench in $(PWR_TB_DIR)"
	$(VERILATOR) $(PWR_VERILATOR_FLAGS) -Mdir $(PWR_TB_DIR) $(BENCH_CXX_FLAGS) -CFLAGS "-std=c++17" \
	  $(LINT_WAIVERS) dv/pwr/tb_pwr.vlt +incdir+rtl/lib -f $(LIB_FLIST) rtl/gd_pkg.sv -f $(PWR_RTL_FLIST) \
	  dv/pwr/tb_pwr_top.sv $(SVA_FLAGS) $(SIM_COVERAGE_FLAGS) $(abspath $(PWR_TB_SRCS)) \
	  > $(PWR_TB_DIR)/build.log 2>&1 || { tail -n 40 $(PWR_TB_DIR)/build.log; exit 1; }

pwr-tb: $(PWR_TB_DIR)/Vtb_pwr

test-pwr: $(PWR_TB_DIR)/Vtb_pwr
	@echo "pwr: running the bench"
	$(PWR_TB_DIR)/Vtb_pwr +verilator+rand+reset+2 +verilator+seed+5 +verilator+coverage+file+$(COV_DIR)/pwr.dat 2>&1 | tee $(PWR_TB_DIR)/run.log
