# Line, branch and cover point coverage of the RTL from the runs of make test

COV_DIR := build/cov
COV_EXCLUSIONS := dv/cover/exclusions.tsv
COV_MISSES := dv/cover/misses.tsv

# Coverage builds count lines, branches and the cover points of the binds. They run about three
# times slower, so make test builds without them and make coverage runs make test again in a
# copy of the tree with them.
COV_FLAGS := --coverage-line --coverage-user -f dv/cover/gd_cover.f
SIM_COVERAGE_FLAGS ?=
COV_TREE := $(BUILD_DIR)/cov-tree

# Files written by the runs of make test, one glob for each run
COV_EXPECT = $(foreach b,$(ALLOC_TB_BUILDS),$(COV_DIR)/alloc-$(b)-*.dat) \
	$(foreach b,$(BURST_TB_BUILDS),$(COV_DIR)/burst-$(b)*.dat) \
	$(foreach b,cal cfg top,$(COV_DIR)/cal-$(b).dat) \
	$(foreach b,$(HINT_TB_BUILDS),$(COV_DIR)/hint-$(b).*.dat) \
	$(COV_DIR)/pwr.dat $(foreach t,$(TOP_TB_NAMES),$(COV_DIR)/top-$(t).*.dat)

COVERAGE_TARGETS += coverage-report

.PHONY: coverage-report

# Merge the files of make test and report lines, branches and cover points per unit
coverage-report:
	@echo "coverage: copying the tree to $(COV_TREE) and running make test there with coverage builds"
	@rm -rf $(COV_TREE) && mkdir -p $(COV_TREE)
	@git ls-files -co --exclude-standard | tar -cf - -T - | tar -xf - -C $(COV_TREE)
	+$(MAKE) --no-print-directory -C $(COV_TREE) test SIM_COVERAGE_FLAGS="$(COV_FLAGS)"
	@echo "coverage: reading the coverage files of make test in $(COV_TREE)/$(COV_DIR)"
	cd $(COV_TREE) && $(PYTHON) scripts/coverage.py $(addprefix --expect ,$(COV_EXPECT)) --merged $(COV_DIR)/merged.dat \
	  --exclusions $(COV_EXCLUSIONS) --misses $(COV_MISSES) --report $(COV_DIR)/report.txt

# Rebuild every bench when a cover bind changes
COV_SOURCES := dv/cover/gd_cover.f $(shell sed -n 's/^\(dv\/cover\/.*\)/\1/p' dv/cover/gd_cover.f) \
	dv/cover/tb_coverage.h
$(foreach b,$(ALLOC_TB_BUILDS),$(ALLOC_TB_DIR)/$(b)/Vgd_alloc) \
$(foreach b,$(BURST_TB_BUILDS),$(BURST_TB_DIR)/$(b)/Vgd_burst) \
$(CAL_TB_DIR)/cal/Vgd_cal $(CAL_TB_DIR)/cfg/Vgd_cfg $(CAL_TB_DIR)/top/Vgd_top \
build/hint-tb/four/Vgd_hint build/hint-tb/two/Vgd_hint build/pwr-tb/Vtb_pwr build/top-tb/Vgd_top: \
	$(COV_SOURCES)
