# ============================================================================
# unit.mk : interval assembler and multiplier unit tests
# ============================================================================

ASM_TB_DIR   := dv/unit/assembler
ASM_SRCS     := rtl/pkg/tmu_pkg.sv rtl/cells/tmu_fifo.sv rtl/result/tmu_mul.sv \
                rtl/result/tmu_div.sv rtl/coarse/tmu_arbiter.sv rtl/result/tmu_assembler.sv

UNIT_TESTS += test-assembler test-mul

test-assembler:
	mkdir -p $(BUILD)/assembler
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_assembler -Mdir $(BUILD)/assembler \
	    -o vsim $(ASM_SRCS) $(ASM_TB_DIR)/tb_assembler.sv
	$(BUILD)/assembler/vsim $(VSIM_RUN)

test-mul:
	mkdir -p $(BUILD)/mul
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_mul -Mdir $(BUILD)/mul \
	    -o vsim rtl/result/tmu_mul.sv $(ASM_TB_DIR)/tb_mul.sv
	$(BUILD)/mul/vsim $(VSIM_RUN)
