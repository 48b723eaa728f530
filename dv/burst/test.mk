# Burst builder unit testbench

BURST_TB_DIR := build/burst-tb
BURST_TB_SRCS := dv/burst/tb_burst.cpp dv/burst/burst_tests.cpp dv/model/gd_job.cpp dv/model/gd_model.cpp dv/model/gd_cal.cpp \
	dv/model/gd_pwr.cpp dv/model/gd_qwin.cpp
BURST_TB_HDRS := dv/burst/burst_bench.h dv/model/gd_model.h dv/burst/tb_burst.vlt
BURST_RTL_FLIST := rtl/burst/gd_burst.f
BURST_RTL_FILES := rtl/gd_pkg.sv $(LINT_WAIVERS) $(LIB_FLIST) \
	$(wildcard rtl/burst/*.sv rtl/lib/*.sv rtl/lib/*.svh)

# Parameter sets of the bench
BURST_TB_BUILDS := full small
BURST_TB_PARAMS_full := PORT=1 NUM_ONUS=256 NUM_ALLOCS=1024
BURST_TB_PARAMS_small := PORT=2 NUM_ONUS=16 NUM_ALLOCS=64
burst_tb_defines = $(foreach p,$(BURST_TB_PARAMS_$(1)),-DTB_$(p)) -DTB_CREDIT_W=$(BURST_CREDIT_W)

# The bench lays out the credit fields with the width that the package gives them
BURST_CREDIT_W = $(shell sed -n 's/^ *localparam int unsigned CreditW = \([0-9]*\);.*/\1/p' rtl/gd_pkg.sv)

BURST_VERILATOR_FLAGS := --cc --exe --build -Wall --assert --x-initial unique --x-assign unique -j 2 \
	--top-module gd_burst -o Vgd_burst

TESTS += test-burst
TEST_MODELS += burst-tb

.PHONY: test-burst burst-tb $(addprefix test-burst-,$(BURST_TB_BUILDS))

# A bench that cannot be built fails
$(BURST_RTL_FLIST):
	@echo "error: $(BURST_RTL_FLIST) is missing, so gd_burst cannot be tested" >&2
	@exit 1

$(BURST_TB_DIR)/%/Vgd_burst: $(BURST_RTL_FLIST) $(BURST_RTL_FILES) $(BURST_TB_SRCS) $(BURST_TB_HDRS) \
		$(SVA_SOURCES)
	@mkdir -p $(BURST_TB_DIR)/$*
	@test -n "$(BURST_CREDIT_W)" || { echo "error: CreditW is not found in rtl/gd_pkg.sv" >&2; exit 1; }
	@echo "burst: building the $* bench in $(BURST_TB_DIR)/$* (CreditW $(BURST_CREDIT_W))"
	$(VERILATOR) $(BURST_VERILATOR_FLAGS) -Mdir $(BURST_TB_DIR)/$* \
	  $(addprefix -G,$(BURST_TB_PARAMS_$*)) \
	  $(BENCH_CXX_FLAGS) -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/burst $(call burst_tb_defines,$*)" \
	  $(LINT_WAIVERS) dv/burst/tb_burst.vlt -f $(LIB_FLIST) rtl/gd_pkg.sv -f $(BURST_RTL_FLIST) $(SVA_FLAGS) $(SIM_COVERAGE_FLAGS) \
	  $(abspath $(BURST_TB_SRCS)) \
	  > $(BURST_TB_DIR)/$*/build.log 2>&1 || { tail -n 40 $(BURST_TB_DIR)/$*/build.log; exit 1; }

burst-tb: $(foreach b,$(BURST_TB_BUILDS),$(BURST_TB_DIR)/$(b)/Vgd_burst)

$(addprefix test-burst-,$(BURST_TB_BUILDS)): test-burst-%: $(BURST_TB_DIR)/%/Vgd_burst
	@echo "burst: running the $* bench"
	$(BURST_TB_DIR)/$*/Vgd_burst +verilator+rand+reset+2 +verilator+seed+5 +verilator+coverage+file+$(COV_DIR)/burst-$*.dat 2>&1 | tee $(BURST_TB_DIR)/$*/run.log

test-burst: $(addprefix test-burst-,$(BURST_TB_BUILDS))
	@echo "burst: every bench passed"
