# Gate-level reset bench of the layout build's netlist

GL_DIR := $(BUILD_DIR)/gl
GL_NETLIST ?= $(CURDIR)/$(BUILD_DIR)/syn/results/asap7/gerygone_dba/pnr_gd_top/1_2_yosys.v
GL_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_MACRO_FILES := $(filter %.sv,$(shell cat $(MACRO_SIM_FLIST) 2>/dev/null))
IVERILOG ?= iverilog
VVP ?= vvp

.PHONY: gl

# Synthesize the layout build only when no netlist is there
$(GL_NETLIST):
	@echo "gl: no netlist at $@, running make synth-pnr"
	$(MAKE) synth-pnr

# Simulate the netlist from unknown flip-flops and macros with the ASAP7 cell models
gl: $(GL_NETLIST)
	@$(call require_tool,$(IVERILOG))
	@$(call require_tool,$(VVP))
	@test -n "$(GL_MACRO_FILES)" || { echo "error: $(MACRO_SIM_FLIST) lists no macro models" >&2; exit 1; }
	@ls $(GL_CELL_DIR)/*RVT*.v $(GL_CELL_DIR)/empty.v >/dev/null \
	  || { echo "error: the ASAP7 cell models are not in $(GL_CELL_DIR)" >&2; exit 1; }
	@mkdir -p $(GL_DIR)/cells
	@echo "gl: copying the ASAP7 cell models to $(GL_DIR)/cells"
	@cp $(GL_CELL_DIR)/*RVT*.v $(GL_CELL_DIR)/empty.v $(GL_DIR)/cells/
	@echo "gl: compiling $(GL_NETLIST) with Icarus"
	$(IVERILOG) -g2012 -o $(GL_DIR)/gd_gl -s gd_gl_tb dv/gl/gd_gl_tb.sv $(GL_NETLIST) \
	  $(GL_MACRO_FILES) $(GL_DIR)/cells/*.v > $(GL_DIR)/compile.log 2>&1 \
	  || { tail -n 40 $(GL_DIR)/compile.log; exit 1; }
	@echo "gl: running the reset bench"
	$(VVP) -n $(GL_DIR)/gd_gl 2>&1 | tee $(GL_DIR)/run.log
	@grep -q '^gl: passed' $(GL_DIR)/run.log || { echo "error: the gate-level bench did not pass" >&2; exit 1; }
