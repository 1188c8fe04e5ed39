# ============================================================================
# unit.mk : register file and job queue unit test
# ============================================================================

UNIT_TESTS += test-regfile

REGFILE_BUILD := $(BUILD)/regs
REGFILE_SRCS  := rtl/pkg/tmu_pkg.sv \
                 rtl/cells/tmu_rst_sync.sv \
                 rtl/regs/tmu_job_queue.sv \
                 rtl/regs/tmu_regfile.sv \
                 dv/unit/regfile/tb_regfile.sv

.PHONY: test-regfile
test-regfile:
	mkdir -p $(REGFILE_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_regfile --timescale 1ns/1ps -Mdir $(REGFILE_BUILD) \
	    -o tb_regfile $(REGFILE_SRCS)
	$(REGFILE_BUILD)/tb_regfile $(VSIM_RUN)
