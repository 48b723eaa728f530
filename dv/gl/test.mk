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
GL_TOP_BIN := $(GL_TOP_DIR)/Vgd_top
GL_TOP_TEST ?= $(TOP_TB_PNR_TEST)
GL_TOP_NAME = $(firstword $(subst :, ,$(GL_TOP_TEST)))

.PHONY: gl gl-top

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

# Build the harness of the layout build against the netlist, one kept unit at a time as
# dv/gl/gd_gl_cells.vlt names them, with two jobs and light optimization of the C++. The
# jobs of this make are kept from Verilator's own make, which would otherwise verilate every
# unit at once and take about 15 GB.
$(GL_TOP_BIN): $(GL_NETLIST) $(GL_CELL_STAMP) $(GL_MACRO_FILES) dv/gl/gd_gl_cells.vlt $(TOP_TB_SRCS) \
		$(wildcard dv/top/*.h) $(TOP_MODEL_SRCS) dv/model/gd_model.h
	@mkdir -p $(GL_TOP_DIR)
	@echo "gl-top: building the gd_top harness on $(GL_NETLIST), log in $(GL_TOP_DIR)/build.log"
	MAKEFLAGS= $(VERILATOR) --cc --exe --build --x-initial unique --x-assign unique --top-module gd_top \
	  --hierarchical -Mdir $(GL_TOP_DIR) -o Vgd_top -j 2 --build-jobs 2 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1" \
	  -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/top -I$(CURDIR)/dv/model $(TOP_TB_PNR_SIZES)" \
	  dv/gl/gd_gl_cells.vlt $(GL_NETLIST) $(GL_MACRO_FILES) $(GL_DIR)/cells/*.v \
	  $(abspath $(TOP_TB_SRCS) $(TOP_MODEL_SRCS)) > $(GL_TOP_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(GL_TOP_DIR)/build.log; exit 1; }

# Run the layout build's top-level test on the netlist
gl-top: $(GL_TOP_BIN)
	@echo "gl-top: running $(GL_TOP_TEST) on the netlist, log in $(GL_TOP_DIR)/$(GL_TOP_NAME).log"
	@$(GL_TOP_BIN) $(GL_TOP_TEST) 2>&1 | tee $(GL_TOP_DIR)/$(GL_TOP_NAME).log
	@grep -q "^PASS $(GL_TOP_NAME) " $(GL_TOP_DIR)/$(GL_TOP_NAME).log
