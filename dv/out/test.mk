# Map emission bench

OUT_TB_DIR := build/out-tb
OUT_RTL_FILES := rtl/gd_pkg.sv rtl/out/gd_out_emit.sv $(wildcard rtl/lib/*.sv rtl/lib/*.svh)
OUT_VERILATOR_FLAGS := --cc --exe --build -Wall --assert --x-initial unique --x-assign unique -j 2 \
	--top-module gd_out_emit -o Vgd_out_emit -GPORT=1 $(BENCH_CXX_FLAGS) -CFLAGS "-std=c++17"

OUT_TIMING_TB_DIR := build/out-timing-tb
OUT_TIMING_RTL_FILES := rtl/gd_pkg.sv rtl/out/gd_out_timing.sv rtl/out/gd_out_emit.sv rtl/out/gd_out.sv \
	$(wildcard rtl/lib/*.sv rtl/lib/*.svh)
OUT_TIMING_VERILATOR_FLAGS := --cc --exe --build -Wall --assert --x-initial unique --x-assign unique -j 2 \
	--top-module gd_out -o Vgd_out -GPORT=1 $(BENCH_CXX_FLAGS) -CFLAGS "-std=c++17"

TESTS += test-out
TEST_MODELS += out-tb

.PHONY: test-out out-tb

$(OUT_TB_DIR)/Vgd_out_emit: $(OUT_RTL_FILES) dv/out/tb_out_emit.cpp dv/out/tb_out.vlt
	@mkdir -p $(OUT_TB_DIR)
	@echo "out: building the gd_out_emit bench in $(OUT_TB_DIR)"
	$(VERILATOR) $(OUT_VERILATOR_FLAGS) -Mdir $(OUT_TB_DIR) $(LINT_WAIVERS) dv/out/tb_out.vlt -f $(LIB_FLIST) rtl/gd_pkg.sv \
	  rtl/out/gd_out_emit.sv $(abspath dv/out/tb_out_emit.cpp) \
	  > $(OUT_TB_DIR)/build.log 2>&1 || { tail -n 40 $(OUT_TB_DIR)/build.log; exit 1; }

$(OUT_TIMING_TB_DIR)/Vgd_out: $(OUT_TIMING_RTL_FILES) dv/out/tb_out.cpp dv/out/tb_out.vlt
	@mkdir -p $(OUT_TIMING_TB_DIR)
	@echo "out: building the gd_out frame timing bench in $(OUT_TIMING_TB_DIR)"
	$(VERILATOR) $(OUT_TIMING_VERILATOR_FLAGS) -Mdir $(OUT_TIMING_TB_DIR) $(LINT_WAIVERS) dv/out/tb_out.vlt -f $(LIB_FLIST) \
	  rtl/gd_pkg.sv rtl/out/gd_out_timing.sv rtl/out/gd_out_emit.sv rtl/out/gd_out.sv $(abspath dv/out/tb_out.cpp) \
	  > $(OUT_TIMING_TB_DIR)/build.log 2>&1 || { tail -n 40 $(OUT_TIMING_TB_DIR)/build.log; exit 1; }

out-tb: $(OUT_TB_DIR)/Vgd_out_emit $(OUT_TIMING_TB_DIR)/Vgd_out

# Maps dropped before and after their deadline, each beside a map sent whole, no_job of maps
# missed near a boundary, then sync edges off their period and the deadline lead at T = 15
test-out: $(OUT_TB_DIR)/Vgd_out_emit $(OUT_TIMING_TB_DIR)/Vgd_out
	@echo "out: running the gd_out_emit bench"
	$(OUT_TB_DIR)/Vgd_out_emit 2>&1 | tee $(OUT_TB_DIR)/run.log
	@echo "out: running the gd_out frame timing bench"
	$(OUT_TIMING_TB_DIR)/Vgd_out 2>&1 | tee $(OUT_TIMING_TB_DIR)/run.log

