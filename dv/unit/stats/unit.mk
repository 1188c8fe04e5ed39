# ============================================================================
# unit.mk : statistics and stream output unit test
# ============================================================================

STATS_SRCS := rtl/pkg/tmu_pkg.sv \
              rtl/cells/tmu_fifo.sv \
              rtl/result/tmu_mul.sv \
              rtl/result/tmu_stats_acc.sv \
              rtl/result/tmu_stats_packer.sv \
              rtl/result/tmu_stats.sv \
              rtl/result/tmu_stream_out.sv \
              dv/unit/stats/tb_stats.sv

UNIT_TESTS += test-stats

test-stats:
	mkdir -p $(BUILD)/stats
	$(VERILATOR) $(VSIM_FLAGS) --timescale 1ps/1ps --top-module tb_stats -Mdir $(BUILD)/stats $(STATS_SRCS)
	$(BUILD)/stats/Vtb_stats $(VSIM_RUN)
