# Layout flow targets

ORFS_WORK := $(CURDIR)/$(BUILD_DIR)/syn
# The flow's own makefile runs one step at a time: its copy rules name files that only the step
# before writes, so the jobs that this makefile gives every other target would break it
ORFS_MAKE = $(MAKE) -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(ORFS_WORK) GD_ROOT=$(CURDIR) GD_FLIST=$(RTL_FLIST)

# Unit laid out by make pnr
UNIT ?= gd_alloc
PNR_UNITS := gd_cfg gd_alloc gd_hint gd_est gd_cal gd_pwr gd_qwin gd_burst gd_rpt gd_out gd_pwr_wake

SYNTH_TARGET := synth-full
PNR_TARGET := pnr-unit

# Units tabled by make pnr-report
PNR_REPORT_UNITS ?= $(PNR_UNITS)

.PHONY: synth-full synth-pnr pnr-unit pnr-report tools-flow

tools-flow:
	@test -f $(FLOW_HOME)/Makefile || { echo "error: the ORFS flow is not at $(FLOW_HOME)" >&2; exit 1; }
	@$(call require_tool,openroad)
	@$(call require_tool,$(YOSYS))

# Synthesize a build with its units kept apart, then count the units and time the netlist
synth-full synth-pnr: synth-%: $(RTL_FLIST) tools-flow
	@mkdir -p $(ORFS_WORK)
	@echo "synth: ASAP7 synthesis of the $* build in $(ORFS_WORK)"
	$(ORFS_MAKE) GD_BUILD=$* synth
	@echo "synth: counting units and timing the $* build at the WC corner"
	$(ORFS_MAKE) GD_BUILD=$* RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=gd_report run

# Lay out one unit of the layout build
pnr-unit: $(RTL_FLIST) tools-flow
	@test -n "$(filter $(UNIT),$(PNR_UNITS))" || { echo "error: UNIT must be one of $(PNR_UNITS)" >&2; exit 1; }
	@mkdir -p $(ORFS_WORK)
	@echo "pnr: ASAP7 layout of $(UNIT) of the pnr build in $(ORFS_WORK)"
	$(ORFS_MAKE) GD_BUILD=pnr GD_UNIT=$(UNIT) finish

# Time each finished layout at both corners, count its unrouted nets, and table every unit
pnr-report: tools-flow
	@for unit in $(PNR_REPORT_UNITS); do \
	  echo "pnr-report: timing $$unit with its extracted parasitics"; \
	  $(ORFS_MAKE) --no-print-directory GD_BUILD=pnr GD_UNIT=$$unit RUN_SCRIPT=$(CURDIR)/syn/pnr_corners.tcl \
	    RUN_LOG_NAME_STEM=gd_corners run | grep -E '^(pnr_corners:|\[ERROR|Error)'; \
	done
	$(PYTHON) scripts/pnr_report.py --work-home $(ORFS_WORK) --out $(ORFS_WORK)/pnr_report.md $(PNR_REPORT_UNITS)
