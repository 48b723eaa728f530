# Line, branch and cover point coverage of the RTL from the runs of make test

COV_DIR := build/cov
COV_EXCLUSIONS := dv/cover/exclusions.tsv
COV_MISSES := dv/cover/misses.tsv
COV_HOLES := $(COV_DIR)/holes.tsv

# The builds of make test are the coverage builds, so make coverage reads the files of the runs
# of make test. Each unit bench counts every line it builds, and the top-level harness counts
# lines and branches only of the units without a bench (top_scope.vlt), in the runs that
# TOP_TB_COV names. make mutants and make accept build without coverage.
COV_FLAGS := --coverage-line --coverage-user -f dv/cover/gd_cover.f
COV_TOP_FLAGS := dv/cover/top_scope.vlt
SIM_COVERAGE_FLAGS ?= $(COV_FLAGS)

# Run make test first, unless the caller has just run it (make ci)
COV_TEST ?= test

# Files written by the runs of make test, one glob for each run
COV_EXPECT = $(foreach b,$(ALLOC_TB_BUILDS),$(COV_DIR)/alloc-$(b)-*.dat) \
	$(foreach b,$(BURST_TB_BUILDS),$(COV_DIR)/burst-$(b)*.dat) \
	$(foreach b,cal cfg top,$(COV_DIR)/cal-$(b).dat) \
	$(foreach b,$(HINT_TB_BUILDS),$(COV_DIR)/hint-$(b).*.dat) \
	$(COV_DIR)/pwr.dat $(foreach t,$(TOP_TB_COV_NAMES),$(COV_DIR)/top-$(t).*.dat)

COVERAGE_TARGETS += coverage-report

.PHONY: coverage-report

# Merge the files of make test and report lines, branches and cover points per unit
coverage-report: $(COV_TEST)
	@test -n "$(strip $(SIM_COVERAGE_FLAGS))" || { echo "error: SIM_COVERAGE_FLAGS is empty, so make test wrote no coverage" >&2; exit 1; }
	@echo "coverage: reading the coverage files of make test in $(COV_DIR)"
	$(PYTHON) scripts/coverage.py $(foreach glob,$(COV_EXPECT),--expect '$(glob)') --merged $(COV_DIR)/merged.dat \
	  --exclusions $(COV_EXCLUSIONS) --misses $(COV_MISSES) --report $(COV_DIR)/report.txt --holes $(COV_HOLES)

# Rebuild every bench when a cover bind changes
COV_SOURCES := dv/cover/gd_cover.f $(shell sed -n 's/^\(dv\/cover\/.*\)/\1/p' dv/cover/gd_cover.f) \
	dv/cover/tb_coverage.h $(COV_TOP_FLAGS)
$(foreach b,$(ALLOC_TB_BUILDS),$(ALLOC_TB_DIR)/$(b)/Vgd_alloc) \
$(foreach b,$(BURST_TB_BUILDS),$(BURST_TB_DIR)/$(b)/Vgd_burst) \
$(CAL_TB_DIR)/cal/Vgd_cal $(CAL_TB_DIR)/cfg/Vgd_cfg $(CAL_TB_DIR)/top/Vgd_top \
build/hint-tb/four/Vgd_hint build/hint-tb/two/Vgd_hint build/pwr-tb/Vtb_pwr build/top-tb/Vgd_top: \
	$(COV_SOURCES)
