# Layout flow targets

ORFS_WORK := $(CURDIR)/$(BUILD_DIR)/syn
ORFS_MAKE = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(ORFS_WORK) GD_ROOT=$(CURDIR) GD_FLIST=$(RTL_FLIST)

SYNTH_TARGET := syn-synth
PNR_TARGET := syn-pnr

.PHONY: syn-synth syn-pnr tools-flow

tools-flow:
	@test -f $(FLOW_HOME)/Makefile || { echo "error: the ORFS flow is not at $(FLOW_HOME)" >&2; exit 1; }
	@$(call require_tool,openroad)
	@$(call require_tool,$(YOSYS))

syn-synth: $(RTL_FLIST) tools-flow
	@mkdir -p $(ORFS_WORK)
	@echo "synth: ASAP7 synthesis of the pnr build in $(ORFS_WORK)"
	$(ORFS_MAKE) synth

syn-pnr: $(RTL_FLIST) tools-flow
	@mkdir -p $(ORFS_WORK)
	@echo "pnr: ASAP7 layout of the pnr build in $(ORFS_WORK)"
	$(ORFS_MAKE) finish
