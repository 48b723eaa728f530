# Gerygone-DBA on ASAP7

GD_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
GD_FLIST ?= rtl/gd_top.f

# Build (full or pnr) and the unit laid out, gd_top for synthesis of the whole block
GD_BUILD ?= pnr
GD_UNIT ?= gd_top

GD_PORTS_full := 4
GD_PORTS_pnr := 1
GD_SIZE_full := NUM_ONUS 256 NUM_ALLOCS 1024
GD_SIZE_pnr := NUM_ONUS 64 NUM_ALLOCS 256

# Parameters of each unit that can be a layout top
GD_PARAMS_gd_top = NUM_PORTS $(GD_PORTS_$(GD_BUILD)) $(GD_SIZE_$(GD_BUILD))
GD_PARAMS_gd_cfg = $(GD_PARAMS_gd_top)
GD_PARAMS_gd_alloc = $(GD_PARAMS_gd_top)
GD_PARAMS_gd_hint = NUM_PORTS $(GD_PORTS_$(GD_BUILD))
GD_PARAMS_gd_est = $(GD_SIZE_$(GD_BUILD))
GD_PARAMS_gd_cal = NUM_ALLOCS $(word 4,$(GD_SIZE_$(GD_BUILD)))
GD_PARAMS_gd_pwr = $(GD_SIZE_$(GD_BUILD))
GD_PARAMS_gd_qwin = NUM_ONUS $(word 2,$(GD_SIZE_$(GD_BUILD)))
GD_PARAMS_gd_burst = PORT 0 $(GD_SIZE_$(GD_BUILD))
GD_PARAMS_gd_rpt = PORT 0
GD_PARAMS_gd_out = PORT 0
GD_PARAMS_gd_pwr_wake = NUM_PORTS $(GD_PORTS_$(GD_BUILD)) NUM_ONUS $(word 2,$(GD_SIZE_$(GD_BUILD)))

export DESIGN_NAME = $(GD_UNIT)
export DESIGN_NICKNAME = gerygone_dba
export FLOW_VARIANT = $(GD_BUILD)_$(GD_UNIT)
export PLATFORM = asap7

# Use every core of the machine
export NUM_CORES ?= $(shell nproc)

# Sources
export VERILOG_FILES := $(shell python3 $(GD_ROOT)/syn/flist.py --root $(GD_ROOT) $(GD_FLIST))
export VERILOG_INCLUDE_DIRS := $(shell python3 $(GD_ROOT)/syn/flist.py --root $(GD_ROOT) --incdirs $(GD_FLIST))
export VERILOG_DEFINES = -DGD_ASAP7_MACROS -DSYNTHESIS
export VERILOG_TOP_PARAMS = $(GD_PARAMS_$(GD_UNIT))
export SDC_FILE = $(GD_ROOT)/syn/constraints.sdc

# Keep each unit of the whole block as its own module, so that it is counted and laid out alone
GD_PORT_UNITS := gd_rpt gd_est gd_cal gd_pwr gd_qwin gd_burst gd_out
GD_PORT_INDICES := $(shell seq 0 $$(($(GD_PORTS_$(GD_BUILD)) - 1)))
ifeq ($(GD_UNIT),gd_top)
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
export SYNTH_KEEP_MODULES = gd_cfg$$gd_top.u_cfg gd_alloc$$gd_top.u_alloc gd_hint$$gd_top.u_hint \
  gd_pwr_wake$$gd_top.u_wake \
  $(foreach unit,$(GD_PORT_UNITS),$(foreach port,$(GD_PORT_INDICES), \
    $(unit)$$gd_top.g_port[$(port)].u_$(unit:gd_%=%)))
endif

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Map for area, since the timing-driven script takes hours on the full-size build
export ABC_AREA ?= 1
export ADDER_MAP_FILE :=

# Memory macros
GD_MACRO_DIR = $(FLOW_HOME)/platforms/asap7
export ADDITIONAL_LEFS = $(sort $(wildcard $(GD_MACRO_DIR)/lef/fakeram*.lef) \
  $(wildcard $(GD_MACRO_DIR)/lef/fakeregfile*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(GD_MACRO_DIR)/lib/NLDM/fakeram*.lib) \
  $(wildcard $(GD_MACRO_DIR)/lib/NLDM/fakeregfile*.lib))
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
export PDN_TCL = $(GD_ROOT)/syn/pdn.tcl
export PRE_CTS_TCL = $(GD_ROOT)/syn/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(GD_ROOT)/syn/repair.tcl

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
GD_CORE_UTILIZATION := 30
GD_PLACE_DENSITY := 0.60

# Spread the calendar, whose router ran out of memory in its second pass with 6,440
# violations at the defaults
GD_CORE_UTILIZATION_gd_cal := 20
GD_PLACE_DENSITY_gd_cal := 0.45

# Spread the allocator, whose global router at the defaults found 1,098 overflows around
# its macros with 12.3% of the routing resources used
GD_CORE_UTILIZATION_gd_alloc := 25
GD_PLACE_DENSITY_gd_alloc := 0.45

# Spread the burst builder, whose detailed router with the setup margin below left one
# violation that 33 passes did not clear
GD_CORE_UTILIZATION_gd_burst := 27
GD_PLACE_DENSITY_gd_burst := 0.50

# Let detailed placement move a cell as far as it must (the limits are in microns, beyond
# any die here), because in gd_burst three flip-flops that global placement left in the
# narrow channel between two macros found no free site within the default 500 sites and
# 100 rows. The search goes outward from each cell, so a unit that legalizes within the
# default gets the same placement.
export GD_MAX_DISPLACEMENT = 2000 400
export DETAIL_PLACEMENT_ARGS ?= -max_displacement {$(GD_MAX_DISPLACEMENT)}

# Ask the timing repairs (floorplan, clock tree synthesis, global routing) for setup slack to spare
# in gd_est, whose first layout met setup after global routing and lost 35.5 ps in
# detailed routing, on paths from its ports that carry hold buffers
GD_SETUP_MARGIN_gd_est := 80
# A smaller margin for gd_burst, whose first layout missed setup at the slow corner by 27.0 ps
# on paths from its input ports that carry hold buffers, and whose router stalled at 80 ps
GD_SETUP_MARGIN_gd_burst := 40
ifneq ($(GD_SETUP_MARGIN_$(GD_UNIT)),)
export SETUP_SLACK_MARGIN ?= $(GD_SETUP_MARGIN_$(GD_UNIT))
endif

export CORE_UTILIZATION ?= $(or $(GD_CORE_UTILIZATION_$(GD_UNIT)),$(GD_CORE_UTILIZATION))
export PLACE_DENSITY ?= $(or $(GD_PLACE_DENSITY_$(GD_UNIT)),$(GD_PLACE_DENSITY))
