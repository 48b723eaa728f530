# Map emission bench

OUT_TB_DIR := build/out-tb
OUT_RTL_FILES := rtl/gd_pkg.sv rtl/out/gd_out_emit.sv $(wildcard rtl/lib/*.sv rtl/lib/*.svh)
OUT_VERILATOR_FLAGS := --cc --exe --build -Wall --assert --x-initial unique --x-assign unique -j 2 \
	--top-module gd_out_emit -o Vgd_out_emit -GPORT=1 $(BENCH_CXX_FLAGS) -CFLAGS "-std=c++17"

TESTS += test-out
TEST_MODELS += out-tb

.PHONY: test-out out-tb

$(OUT_TB_DIR)/Vgd_out_emit: $(OUT_RTL_FILES) dv/out/tb_out_emit.cpp dv/out/tb_out.vlt
	@mkdir -p $(OUT_TB_DIR)
	@echo "out: building the gd_out_emit bench in $(OUT_TB_DIR)"
	$(VERILATOR) $(OUT_VERILATOR_FLAGS) -Mdir $(OUT_TB_DIR) $(LINT_WAIVERS) dv/out/tb_out.vlt -f $(LIB_FLIST) rtl/gd_pkg.sv \
	  rtl/out/gd_out_emit.sv $(abspath dv/out/tb_out_emit.cpp) \
	  > $(OUT_TB_DIR)/build.log 2>&1 || { tail -n 40 $(OUT_TB_DIR)/build.log; exit 1; }

out-tb: $(OUT_TB_DIR)/Vgd_out_emit

# Maps dropped before and after their deadline, each beside a map sent whole
test-out: $(OUT_TB_DIR)/Vgd_out_emit
	@echo "out: running the gd_out_emit bench"
	$(OUT_TB_DIR)/Vgd_out_emit 2>&1 | tee $(OUT_TB_DIR)/run.log
