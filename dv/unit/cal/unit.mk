# ============================================================================
# unit.mk : calibration unit test
# ============================================================================

CAL_TB_SRCS := rtl/pkg/tmu_pkg.sv rtl/cells/tmu_fifo.sv rtl/cells/tmu_ram_1p.sv \
               rtl/cells/tmu_ram_1r1w.sv rtl/cal/tmu_cal_line.sv rtl/cal/tmu_cal.sv \
               dv/unit/cal/tb_cal.sv

UNIT_TESTS += test-cal

test-cal:
	mkdir -p $(BUILD)/cal
	$(VERILATOR) $(VSIM_FLAGS) --timescale 1ns/1ps --top-module tb_cal -Mdir $(BUILD)/cal -o tb_cal $(CAL_TB_SRCS)
	$(BUILD)/cal/tb_cal $(VSIM_RUN)

FORMAL_TESTS += formal-cal

formal-cal:
	TMPDIR=/tmp sby -f -d $(BUILD)/formal-cal dv/formal/cal/cal_table.sby
