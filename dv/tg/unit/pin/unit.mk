# ============================================================================
# unit.mk : timing generator pin slice unit test
# ============================================================================

UNIT_TESTS += test-tg-pin

TG_PIN_BUILD := $(BUILD)/tg_pin
TG_PIN_SRCS  := rtl/tg/tmu_tg_pkg.sv \
                rtl/tg/tmu_tg_pin_pkg.sv \
                rtl/cells/tmu_ram_1p.sv \
                rtl/tg/tmu_tg_event_queue.sv \
                rtl/tg/tmu_tg_edge_calc.sv \
                rtl/tg/tmu_tg_lanes.sv \
                rtl/tg/tmu_tg_pin.sv \
                dv/tg/unit/pin/tb_tg_pin.sv

.PHONY: test-tg-pin
test-tg-pin:
	mkdir -p $(TG_PIN_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_tg_pin --timescale 1ns/1ps -Mdir $(TG_PIN_BUILD) \
	    -o tb_tg_pin $(TG_PIN_SRCS)
	$(TG_PIN_BUILD)/tb_tg_pin $(VSIM_RUN) +seed=$(SEED)
