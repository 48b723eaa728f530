# Gerygone-DBA build and checks

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -ec
.DEFAULT_GOAL := help
.DELETE_ON_ERROR:

# Tools
VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
YOSYS ?= yosys
PYTHON ?= python3
export TMPDIR := /tmp

# Run independent builds and tests side by side, one job per core unless -j is given
JOBS ?= $(shell nproc)
ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif

# Design
TOP := gd_top
BUILD_DIR := build
RTL_FLIST := rtl/gd_top.f
LIB_FLIST := rtl/lib/gd_lib.f
MACRO_SIM_FLIST := rtl/lib/sim/gd_macros_sim.f
LINT_WAIVERS := rtl/lint_waivers.vlt
FORMAT_FLAGS := rtl/verible.flags
RTL_SOURCES = $(sort $(shell find rtl -name '*.sv' -o -name '*.svh'))
MACRO_LIBS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram*.lib) \
  $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile*.lib))
MEMORY_MAX_BITS := 4096

# Shipped builds, each a parameter set, a define set and extra files
BUILDS := full pnr
BUILD_PARAMS_full :=
BUILD_DEFINES_full :=
BUILD_FILES_full :=
BUILD_PARAMS_pnr := NUM_PORTS=1 NUM_ONUS=64 NUM_ALLOCS=256
BUILD_DEFINES_pnr := GD_ASAP7_MACROS
BUILD_FILES_pnr := -f $(MACRO_SIM_FLIST)

# Format a build's options for each tool
verilator_args = $(addprefix -G,$(BUILD_PARAMS_$(1))) $(addprefix -D,$(BUILD_DEFINES_$(1)))
slang_args = $(addprefix -G ,$(BUILD_PARAMS_$(1))) $(addprefix -D ,$(BUILD_DEFINES_$(1)))

# Compile the C++ of every Verilator model through ccache when it is installed. Paths under
# the tree are hashed relative to it, so the copies that make mutants builds reuse the objects
# of every unchanged file.
CCACHE ?= $(shell command -v ccache)
ifneq ($(CCACHE),)
export OBJCACHE := $(CCACHE)
export CCACHE_DIR ?= $(CURDIR)/$(BUILD_DIR)/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# Compile the code of the unit benches that runs once at -O0, because with coverage its
# counter table takes most of the compile time at -O2. Leave -O out of their CFLAGS, which would
# come after OPT_SLOW and override it.
BENCH_CXX_FLAGS := -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0"

# Simulation options for test fragments
VERILATOR_SIM_FLAGS := --assert --x-assign unique --x-initial unique -j 2 $(LINT_WAIVERS)

# Concurrent checks that the formal proofs share, bound into the units of the simulation builds
SVA_SOURCES := dv/formal/gd_fv_pkg.sv $(sort $(wildcard dv/formal/*_sva.sv)) \
  $(sort $(wildcard dv/formal/*_bind.sv))
SVA_FLAGS := dv/formal/gd_sva.vlt +incdir+dv/formal $(SVA_SOURCES)

# Targets added by fragments
TESTS :=
TEST_MODELS :=
COVERAGE_TARGETS :=
FORMAL_TARGETS :=
MUTANT_TARGETS :=
SYNTH_TARGET :=
PNR_TARGET :=

-include $(sort $(wildcard dv/*/test.mk))
-include syn/syn.mk

.PHONY: help lint test elab coverage formal mutants synth pnr clean tools-lint tools-elab lint-format format
.PHONY: test-models ci ci-models ci-lint ci-elab ci-formal ci-test ci-mutants ci-coverage
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

help:
	@echo "Targets: lint test elab coverage formal mutants synth pnr pnr-report gl gl-top ci clean"
	@echo "Builds checked by lint and elab: $(BUILDS)"

# A check that cannot run fails
$(RTL_FLIST):
	@echo "error: $(RTL_FLIST) is missing, so the design cannot be checked" >&2
	@exit 1

require_tool = command -v $(1) >/dev/null 2>&1 || { echo "error: $(1) is not on PATH" >&2; exit 1; }

tools-lint:
	@$(call require_tool,$(VERILATOR))
	@$(call require_tool,$(SLANG))

tools-elab:
	@$(call require_tool,$(YOSYS))

# Lint every build with Verilator and slang, and check the format of every RTL file
lint: lint-format $(addprefix lint-,$(BUILDS))
	@echo "lint: $(words $(BUILDS)) builds and the format check passed, 0 failed"

lint-format:
	@$(call require_tool,$(VERIBLE_FORMAT))
	@test -f $(FORMAT_FLAGS) || { echo "error: $(FORMAT_FLAGS) is missing" >&2; exit 1; }
	@echo "lint: checking the format of $(words $(RTL_SOURCES)) RTL files with $(FORMAT_FLAGS)"
	@bad=0; for file in $(RTL_SOURCES); do \
	  $(VERIBLE_FORMAT) --flagfile=$(FORMAT_FLAGS) --verify $$file >/dev/null 2>&1 \
	    || { echo "lint: $$file differs from the formatter's output"; bad=$$((bad + 1)); }; \
	done; \
	if [ $$bad -ne 0 ]; then echo "lint: $$bad files need make format" >&2; exit 1; fi

# Format every RTL file in place
format:
	@$(call require_tool,$(VERIBLE_FORMAT))
	$(VERIBLE_FORMAT) --flagfile=$(FORMAT_FLAGS) --inplace $(RTL_SOURCES)

$(addprefix lint-,$(BUILDS)): lint-%: $(RTL_FLIST) tools-lint
	@mkdir -p $(BUILD_DIR)/lint/$*
	@echo "lint $*: verilator -Wall $(call verilator_args,$*)"
	@$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(call verilator_args,$*) \
	  $(LINT_WAIVERS) -f $(RTL_FLIST) $(BUILD_FILES_$*) 2>&1 | tee $(BUILD_DIR)/lint/$*/verilator.log
	@echo "lint $*: slang $(call slang_args,$*)"
	@$(SLANG) --top $(TOP) $(call slang_args,$*) -Werror --error-limit 0 \
	  -f $(RTL_FLIST) $(BUILD_FILES_$*) 2>&1 | tee $(BUILD_DIR)/lint/$*/slang.log
	@echo "lint $*: passed"

# Elaborate every build as synthesis reads it and check its structure
elab: $(addprefix elab-,$(BUILDS))
	@echo "elab: $(words $(BUILDS)) builds passed, 0 failed"

elab-full: elab-%: $(RTL_FLIST) tools-elab
	@mkdir -p $(BUILD_DIR)/elab/$*
	@echo "elab $*: yosys read_slang $(call slang_args,$*)"
	@ELAB_TOP=$(TOP) ELAB_FLIST=$(RTL_FLIST) ELAB_DIR=$(BUILD_DIR)/elab/$* \
	  ELAB_SLANG_ARGS="$(call slang_args,$*)" \
	  $(YOSYS) -q -l $(BUILD_DIR)/elab/$*/yosys.log -c syn/elab.tcl \
	  || { tail -n 30 $(BUILD_DIR)/elab/$*/yosys.log; exit 1; }

elab-pnr: elab-%: $(RTL_FLIST) tools-elab
	@mkdir -p $(BUILD_DIR)/elab/$*
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME does not name the OpenROAD flow scripts" >&2; exit 1; }
	@test -n "$(MACRO_LIBS)" || { echo "error: no ASAP7 macro liberty files under $(FLOW_HOME)" >&2; exit 1; }
	@echo "elab $*: yosys read_slang $(call slang_args,$*) with macro black boxes"
	@ELAB_TOP=$(TOP) ELAB_FLIST=$(RTL_FLIST) ELAB_DIR=$(BUILD_DIR)/elab/$* \
	  ELAB_SLANG_ARGS="$(call slang_args,$*)" ELAB_LIBS="$(MACRO_LIBS)" \
	  ELAB_MEMORY_MAX_BITS=$(MEMORY_MAX_BITS) \
	  $(YOSYS) -q -l $(BUILD_DIR)/elab/$*/yosys.log -c syn/elab.tcl \
	  || { tail -n 30 $(BUILD_DIR)/elab/$*/yosys.log; exit 1; }

# Run the test fragments, and fail when there are none
test: $(TESTS)
	@if [ -z "$(strip $(TESTS))" ]; then \
	  echo "error: no tests are defined by dv/*/test.mk" >&2; exit 1; fi
	@echo "test: $(words $(TESTS)) passed, 0 failed"

coverage: $(COVERAGE_TARGETS)
	@if [ -z "$(strip $(COVERAGE_TARGETS))" ]; then \
	  echo "error: coverage is not built yet" >&2; exit 1; fi

formal: $(FORMAL_TARGETS)
	@if [ -z "$(strip $(FORMAL_TARGETS))" ]; then \
	  echo "error: formal is not built yet" >&2; exit 1; fi

mutants: $(MUTANT_TARGETS)
	@if [ -z "$(strip $(MUTANT_TARGETS))" ]; then \
	  echo "error: mutants is not built yet" >&2; exit 1; fi

synth: $(SYNTH_TARGET)
	@if [ -z "$(strip $(SYNTH_TARGET))" ]; then \
	  echo "error: synth is not built yet" >&2; exit 1; fi

pnr: $(PNR_TARGET)
	@if [ -z "$(strip $(PNR_TARGET))" ]; then \
	  echo "error: pnr is not built yet" >&2; exit 1; fi

# Build every model that make test runs
test-models: $(TEST_MODELS)
	@echo "test: $(words $(TEST_MODELS)) models built"

# Run the checks of CI side by side under one job limit, and give each one's wall and CPU
# time. The models of make test are built first. make coverage, when it is one of the
# checks, runs after make test and reports the coverage files of its runs. Every check runs
# even when another fails.
CI_TARGETS ?= lint test elab mutants coverage formal
CI_DIR := $(BUILD_DIR)/ci
CI_COVERAGE_ARGS := $(if $(filter test,$(CI_TARGETS)),COV_TEST=)

ci-models ci-lint ci-elab ci-formal ci-test ci-mutants ci-coverage: ci-%:
	@mkdir -p $(CI_DIR)
	@rm -f $(CI_DIR)/$*.time $(CI_DIR)/$*.cpu
	@echo "ci: $* started"
	+@status=0; start=$$(date +%s); \
	/usr/bin/time -f "%U %S" -o $(CI_DIR)/$*.cpu \
	  $(MAKE) --no-print-directory $(if $(filter models,$*),test-models,$*) \
	  $(if $(filter coverage,$*),$(CI_COVERAGE_ARGS)) || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	cpu=$$(tail -n 1 $(CI_DIR)/$*.cpu 2>/dev/null | awk '{ printf "%d", $$1 + $$2 }'); \
	echo "$* $$status $$seconds $${cpu:--}" > $(CI_DIR)/$*.time; \
	echo "ci: $* $$(test $$status -eq 0 && echo passed || echo FAILED) in $$seconds s"

ci-test ci-mutants: ci-models
ci-coverage: $(if $(filter test,$(CI_TARGETS)),ci-test,ci-models)

ci: ci-models $(addprefix ci-,$(CI_TARGETS))
	@failed=0; \
	printf "ci: %-10s %-7s %8s %8s\n" check result "wall (s)" "CPU (s)"; \
	for check in models $(CI_TARGETS); do \
	  read -r name status seconds cpu < $(CI_DIR)/$$check.time || { status=missing; seconds=-; cpu=-; }; \
	  if [ "$$status" = 0 ]; then result=passed; else result=FAILED; failed=$$((failed + 1)); fi; \
	  printf "ci: %-10s %-7s %8s %8s\n" $$check $$result $$seconds $$cpu; \
	done; \
	test $$failed -eq 0

clean:
	rm -rf $(BUILD_DIR)
