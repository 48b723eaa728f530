# Gate-level benches of the layout build's netlist

GL_DIR := $(BUILD_DIR)/gl
GL_NETLIST ?= $(CURDIR)/$(BUILD_DIR)/syn/results/asap7/gerygone_dba/pnr_gd_top/1_2_yosys.v
GL_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELL_STAMP := $(GL_DIR)/cells/copied
GL_MACRO_FILES := $(filter %.sv,$(shell cat $(MACRO_SIM_FLIST) 2>/dev/null))
IVERILOG ?= iverilog
VVP ?= vvp

# Top-level harness on the netlist, with the sizes of the layout build and no probes
GL_TOP_DIR := $(BUILD_DIR)/gl-top
GL_TOP_BIN := $(GL_TOP_DIR)/top/Vgd_top
GL_TOP_TEST ?= $(TOP_TB_PNR_TEST)
GL_TOP_NAME = $(firstword $(subst :, ,$(GL_TOP_TEST)))
GL_TOP_VFLAGS := --cc --x-initial unique --x-assign unique --output-groups 0
GL_TOP_MAKEFLAGS := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
GL_TOP_CC_JOBS ?= 3

# Cell models for Verilator, with the flip-flops of dv/gl/gd_gl_flops.v in place of the
# sequential cells of the library (the netlist uses no other cell of that file)
GL_TOP_CELLS = $(filter-out %_SEQ_RVT_TT_220101.v,$(wildcard $(GL_DIR)/cells/*.v)) dv/gl/gd_gl_flops.v

# Units that synthesis kept as modules of their own, named as Verilator encodes them
GL_UNITS = $(shell grep -o '^module \\gd_[^ ]*' $(GL_NETLIST) 2>/dev/null | cut -c9- \
  | sed -e 's/\$$/__024/g' -e 's/\./__02e/g' -e 's/\[/__05b/g' -e 's/\]/__05d/g')
GL_UNIT_STAMPS = $(foreach unit,$(GL_UNITS),$(GL_TOP_DIR)/$(unit)/built)
gl_unit_module = $(subst __05d,],$(subst __05b,[,$(subst __02e,.,$(subst __024,$$,$(1)))))

.PHONY: gl gl-top gl-top-run

# Synthesize the layout build only when no netlist is there
$(GL_NETLIST):
	@echo "gl: no netlist at $@, running make synth-pnr"
	$(MAKE) synth-pnr

# Copy the ASAP7 cell models into the build
$(GL_CELL_STAMP):
	@test -n "$(GL_MACRO_FILES)" || { echo "error: $(MACRO_SIM_FLIST) lists no macro models" >&2; exit 1; }
	@ls $(GL_CELL_DIR)/*RVT*.v $(GL_CELL_DIR)/empty.v >/dev/null \
	  || { echo "error: the ASAP7 cell models are not in $(GL_CELL_DIR)" >&2; exit 1; }
	@mkdir -p $(GL_DIR)/cells
	@echo "gl: copying the ASAP7 cell models to $(GL_DIR)/cells"
	@cp $(GL_CELL_DIR)/*RVT*.v $(GL_CELL_DIR)/empty.v $(GL_DIR)/cells/
	@touch $@

# Simulate the netlist from unknown flip-flops and macros with the ASAP7 cell models
gl: $(GL_NETLIST) $(GL_CELL_STAMP)
	@$(call require_tool,$(IVERILOG))
	@$(call require_tool,$(VVP))
	@echo "gl: compiling $(GL_NETLIST) with Icarus"
	$(IVERILOG) -g2012 -o $(GL_DIR)/gd_gl -s gd_gl_tb dv/gl/gd_gl_tb.sv $(GL_NETLIST) \
	  $(GL_MACRO_FILES) $(GL_DIR)/cells/*.v > $(GL_DIR)/compile.log 2>&1 \
	  || { tail -n 40 $(GL_DIR)/compile.log; exit 1; }
	@echo "gl: running the reset bench"
	$(VVP) -n $(GL_DIR)/gd_gl 2>&1 | tee $(GL_DIR)/run.log
	@grep -q '^gl: passed' $(GL_DIR)/run.log || { echo "error: the gate-level bench did not pass" >&2; exit 1; }

# Verilate each kept unit on its own into a library with a wrapper module, because inlining
# the whole netlist did not finish in 45 minutes and the last pass of Verilator's own
# hierarchical build (--hierarchical) had not finished after 36 minutes and 6 GB. A unit
# takes up to 1.7 GB to verilate, so the units are verilated one at a time and each is
# compiled with GL_TOP_CC_JOBS jobs.
.NOTPARALLEL: $(GL_TOP_BIN)
$(GL_UNIT_STAMPS): $(GL_TOP_DIR)/%/built: $(GL_NETLIST) $(GL_CELL_STAMP) $(GL_MACRO_FILES) dv/gl/gd_gl_flops.v \
		dv/gl/gd_gl_cells.vlt
	@mkdir -p $(@D)
	@echo 'gl-top: verilating $(call gl_unit_module,$*), log in $(@D)/build.log'
	$(VERILATOR) $(GL_TOP_VFLAGS) --top-module '$(call gl_unit_module,$*)' --lib-create $* --prefix V$* \
	  -Mdir $(@D) dv/gl/gd_gl_cells.vlt $(GL_NETLIST) $(GL_MACRO_FILES) $(GL_TOP_CELLS) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }
	@echo "gl-top: compiling $*"
	$(MAKE) -j$(GL_TOP_CC_JOBS) -C $(@D) -f V$*.mk $(GL_TOP_MAKEFLAGS) >> $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }
	@touch $@

# Take gd_top alone and name its units as their wrapper modules are named
$(GL_TOP_DIR)/gd_top.v: $(GL_NETLIST)
	@mkdir -p $(@D)
	sed -n '/^module gd_top(/,/^endmodule/p' $< \
	  | perl -pe 's/^  \\(gd_\S+)/"  " . ($$1 =~ s{\$$}{__024}gr =~ s{\.}{__02e}gr =~ s{\[}{__05b}gr =~ s{\]}{__05d}gr)/e' > $@

# Build the harness of the layout build on gd_top, the unit libraries and the cell models
$(GL_TOP_BIN): $(GL_TOP_DIR)/gd_top.v $(GL_UNIT_STAMPS) $(GL_CELL_STAMP) dv/gl/gd_gl_flops.v \
		dv/gl/gd_gl_cells.vlt dv/gl/gd_gl_top.vlt \
		$(TOP_TB_SRCS) $(wildcard dv/top/*.h) $(TOP_MODEL_SRCS) dv/model/gd_model.h
	@test -n "$(GL_UNITS)" || { echo "error: no kept unit found in $(GL_NETLIST)" >&2; exit 1; }
	@echo "gl-top: building the gd_top harness on $(words $(GL_UNITS)) unit libraries, log in $(GL_TOP_DIR)/top/build.log"
	@mkdir -p $(GL_TOP_DIR)/top
	MAKEFLAGS= $(VERILATOR) $(GL_TOP_VFLAGS) --exe --build --build-jobs 2 --top-module gd_top \
	  -Mdir $(GL_TOP_DIR)/top -o Vgd_top -MAKEFLAGS "$(GL_TOP_MAKEFLAGS)" \
	  -CFLAGS "-std=c++17 -I$(CURDIR)/dv/top -I$(CURDIR)/dv/model $(TOP_TB_PNR_SIZES)" \
	  dv/gl/gd_gl_cells.vlt dv/gl/gd_gl_top.vlt $(GL_TOP_DIR)/gd_top.v $(GL_TOP_CELLS) \
	  $(foreach unit,$(GL_UNITS),$(GL_TOP_DIR)/$(unit)/$(unit).sv $(abspath $(GL_TOP_DIR)/$(unit)/lib$(unit).a)) \
	  $(abspath $(TOP_TB_SRCS) $(TOP_MODEL_SRCS)) > $(GL_TOP_DIR)/top/build.log 2>&1 \
	  || { tail -n 40 $(GL_TOP_DIR)/top/build.log; exit 1; }

# Run the layout build's top-level test on the netlist. The unit list is read from the
# netlist when make starts, so the harness is built by a second make once the netlist is there.
gl-top: $(GL_NETLIST)
	@$(MAKE) --no-print-directory gl-top-run

gl-top-run: $(GL_TOP_BIN)
	@echo "gl-top: running $(GL_TOP_TEST) on the netlist, log in $(GL_TOP_DIR)/$(GL_TOP_NAME).log"
	@$(GL_TOP_BIN) $(GL_TOP_TEST) 2>&1 | tee $(GL_TOP_DIR)/$(GL_TOP_NAME).log
	@grep -q "^PASS $(GL_TOP_NAME) " $(GL_TOP_DIR)/$(GL_TOP_NAME).log
