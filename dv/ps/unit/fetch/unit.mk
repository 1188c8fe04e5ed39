# ============================================================================
# unit.mk : pattern sequencer fetch unit test
# ============================================================================

UNIT_TESTS += test-ps-fetch

PS_FETCH_BUILD := $(BUILD)/ps_fetch
PS_FETCH_SRCS  := rtl/ps/tmu_ps_pkg.sv \
                  rtl/cells/tmu_ram_1p.sv \
                  rtl/ps/tmu_ps_fetch.sv \
                  dv/ps/unit/fetch/tb_ps_fetch.sv

.PHONY: test-ps-fetch
test-ps-fetch:
	mkdir -p $(PS_FETCH_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_ps_fetch --timescale 1ns/1ps -Mdir $(PS_FETCH_BUILD) \
	    -o tb_ps_fetch $(PS_FETCH_SRCS)
	$(PS_FETCH_BUILD)/tb_ps_fetch $(VSIM_RUN)
