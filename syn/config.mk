# Layout build of Gerygone-DBA on ASAP7

GD_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
GD_FLIST ?= rtl/gd_top.f

export DESIGN_NAME = gd_top
export DESIGN_NICKNAME = gerygone_dba
export PLATFORM = asap7

# Sources
export VERILOG_FILES := $(shell python3 $(GD_ROOT)/syn/flist.py --root $(GD_ROOT) $(GD_FLIST))
export VERILOG_INCLUDE_DIRS := $(shell python3 $(GD_ROOT)/syn/flist.py --root $(GD_ROOT) --incdirs $(GD_FLIST))
export VERILOG_DEFINES = -DGD_ASAP7_MACROS -DSYNTHESIS
export VERILOG_TOP_PARAMS = NUM_PORTS 1 NUM_ONUS 64 NUM_ALLOCS 256
export SDC_FILE = $(GD_ROOT)/syn/constraints.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Memory macros
GD_MACRO_DIR = $(FLOW_HOME)/platforms/asap7
export ADDITIONAL_LEFS = $(sort $(wildcard $(GD_MACRO_DIR)/lef/fakeram*.lef) \
  $(wildcard $(GD_MACRO_DIR)/lef/fakeregfile*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(GD_MACRO_DIR)/lib/NLDM/fakeram*.lib) \
  $(wildcard $(GD_MACRO_DIR)/lib/NLDM/fakeregfile*.lib))
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 30
export PLACE_DENSITY ?= 0.60
