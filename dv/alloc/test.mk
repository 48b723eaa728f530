# Allocator unit testbench

ALLOC_TB_DIR := build/alloc-tb
ALLOC_TB_SRCS := dv/alloc/tb_alloc.cpp dv/model/gd_job.cpp dv/model/gd_model.cpp dv/model/gd_cal.cpp \
	dv/model/gd_pwr.cpp dv/model/gd_qwin.cpp
ALLOC_TB_HDRS := dv/alloc/alloc_scenarios.h dv/model/gd_model.h dv/alloc/tb_alloc.vlt
ALLOC_RTL_FLIST := rtl/alloc/gd_alloc.f
ALLOC_RTL_FILES := rtl/gd_pkg.sv $(LINT_WAIVERS) $(wildcard rtl/alloc/*.sv rtl/alloc/*.f rtl/lib/*.sv rtl/lib/*.svh rtl/lib/*.f)

# Parameter sets of the bench
ALLOC_TB_BUILDS := full pnr two
ALLOC_TB_PARAMS_full := NUM_PORTS=4 NUM_ONUS=256 NUM_ALLOCS=1024
ALLOC_TB_PARAMS_pnr := NUM_PORTS=1 NUM_ONUS=64 NUM_ALLOCS=256
ALLOC_TB_PARAMS_two := NUM_PORTS=2 NUM_ONUS=16 NUM_ALLOCS=64
alloc_tb_defines = $(foreach p,$(ALLOC_TB_PARAMS_$(1)),-DTB_$(p)) -DTB_CREDIT_W=$(ALLOC_CREDIT_W)

# Take the credit width from the package, which sets the layout of the gather items and grant records
ALLOC_CREDIT_W := $(shell sed -n 's/^ *localparam int unsigned CreditW = \([0-9][0-9]*\);.*/\1/p' rtl/gd_pkg.sv)

ALLOC_VERILATOR_FLAGS := --cc --exe --build -Wall --assert --x-initial unique --x-assign unique -j 2 \
	--top-module gd_alloc -o Vgd_alloc

TESTS += test-alloc
TEST_MODELS += alloc-tb

.PHONY: test-alloc alloc-tb $(addprefix test-alloc-,$(ALLOC_TB_BUILDS))

# A bench that cannot be built fails
$(ALLOC_RTL_FLIST):
	@echo "error: $(ALLOC_RTL_FLIST) is missing, so gd_alloc cannot be tested" >&2
	@exit 1

$(ALLOC_TB_DIR)/%/Vgd_alloc: $(ALLOC_RTL_FLIST) $(ALLOC_RTL_FILES) $(ALLOC_TB_SRCS) $(ALLOC_TB_HDRS)
	@test -n "$(ALLOC_CREDIT_W)" || { echo "error: no CreditW in rtl/gd_pkg.sv, so the bench cannot pack its items" >&2; exit 1; }
	@mkdir -p $(ALLOC_TB_DIR)/$*
	@echo "alloc: building the $* bench in $(ALLOC_TB_DIR)/$* with $(ALLOC_CREDIT_W)-bit credits"
	verilator $(ALLOC_VERILATOR_FLAGS) -Mdir $(ALLOC_TB_DIR)/$* \
	  $(addprefix -G,$(ALLOC_TB_PARAMS_$*)) \
	  $(BENCH_CXX_FLAGS) -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/alloc $(call alloc_tb_defines,$*)" \
	  $(LINT_WAIVERS) dv/alloc/tb_alloc.vlt -f $(LIB_FLIST) rtl/gd_pkg.sv -f $(ALLOC_RTL_FLIST) $(SIM_COVERAGE_FLAGS) $(abspath $(ALLOC_TB_SRCS)) \
	  > $(ALLOC_TB_DIR)/$*/build.log 2>&1 || { tail -n 40 $(ALLOC_TB_DIR)/$*/build.log; exit 1; }

alloc-tb: $(foreach b,$(ALLOC_TB_BUILDS),$(ALLOC_TB_DIR)/$(b)/Vgd_alloc)

# Run every test of a bench in its own process, so that an assertion stops only its test
$(addprefix test-alloc-,$(ALLOC_TB_BUILDS)): test-alloc-%: $(ALLOC_TB_DIR)/%/Vgd_alloc
	@tests=$$(echo $$($(ALLOC_TB_DIR)/$*/Vgd_alloc +list)); \
	test -n "$$tests" || { echo "error: the $* bench lists no tests" >&2; exit 1; }; \
	echo "alloc $*: running $$(echo $$tests | wc -w) tests side by side"; \
	$(MAKE) --no-print-directory alloc-run ALLOC_RUN_BUILD=$* ALLOC_RUN_TESTS="$$tests"

# Tests of one bench, set by the recipe above
ALLOC_RUN_BUILD :=
ALLOC_RUN_TESTS :=
ALLOC_RUN_DIR = $(ALLOC_TB_DIR)/$(ALLOC_RUN_BUILD)
ALLOC_RUN_RESULTS = $(addprefix $(ALLOC_RUN_DIR)/,$(addsuffix .result,$(ALLOC_RUN_TESTS)))

.PHONY: alloc-run $(ALLOC_RUN_RESULTS)

$(ALLOC_RUN_RESULTS): $(ALLOC_RUN_DIR)/%.result:
	@rm -f $@
	@log=$(ALLOC_RUN_DIR)/$*.log; \
	if $(ALLOC_RUN_DIR)/Vgd_alloc +verilator+rand+reset+2 +verilator+seed+7 +test=$* +verilator+coverage+file+$(COV_DIR)/alloc-$(ALLOC_RUN_BUILD)-$*.dat > $$log 2>&1 \
	    && grep -q "^PASS $*$$" $$log; then \
	  grep -E "^  (long run|dr|random|queue)" $$log | tail -n 3 | sed 's/^/alloc $(ALLOC_RUN_BUILD): $*: /' || true; \
	  echo "alloc $(ALLOC_RUN_BUILD): $* passed"; echo PASS > $@; \
	else \
	  tail -n 12 $$log | sed 's/^/alloc $(ALLOC_RUN_BUILD): $*: /'; \
	  echo "alloc $(ALLOC_RUN_BUILD): $* FAILED, log in $$log"; echo FAIL > $@; \
	fi

alloc-run: $(ALLOC_RUN_RESULTS)
	@test -n "$(ALLOC_RUN_BUILD)" || { echo "error: alloc-run needs ALLOC_RUN_BUILD" >&2; exit 1; }
	@passed=0; failed=""; \
	for t in $(ALLOC_RUN_TESTS); do \
	  if [ "$$(cat $(ALLOC_RUN_DIR)/$$t.result 2>/dev/null)" = PASS ]; then passed=$$((passed + 1)); \
	  else failed="$$failed $$t"; fi; \
	done; \
	if [ -n "$$failed" ]; then echo "alloc $(ALLOC_RUN_BUILD): $$passed passed, failed:$$failed"; exit 1; fi; \
	echo "alloc $(ALLOC_RUN_BUILD): $$passed passed, 0 failed"

test-alloc: $(addprefix test-alloc-,$(ALLOC_TB_BUILDS))
	@echo "alloc: every bench passed"

