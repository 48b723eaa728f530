# Harness compile options

# Optimize the Verilator model and its runtime library across files at link time. The model
# calls the runtime's assertion enable check, which is out of line in verilated.cpp, for
# every assertion in every cycle, and that call took 14 % of the processor time of the
# coverage run of table_write_held.
TOP_LTO_JOBS ?= 2
override OPT_FAST := -O2 -flto
override OPT_GLOBAL := -O2 -flto
override AR := gcc-ar
override LDFLAGS += -O2 -flto=$(TOP_LTO_JOBS)

# Compile the harness and the model at -O1 and without link-time optimization. They take
# about 2 % of a simulated cycle, and their 36 files take about 40 % of the compile time of a
# harness at -O2.
$(VK_USER_OBJS): override OPT_FAST := -O1
