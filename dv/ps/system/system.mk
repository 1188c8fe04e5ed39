# ============================================================================
# system.mk : pattern sequencer in front of the timing generator
# ============================================================================

# Case names to run (default every case) and parallel simulations
PS_TG_CASES ?=
PS_TG_JOBS  ?= 2

PS_TG_BUILD := $(BUILD)/ps_tg
PS_TG_RUN   := VERILATOR=$(VERILATOR) $(PYTHON) dv/ps/system/run_system.py --build $(PS_TG_BUILD) \
               --seed $(SEED)

.PHONY: test-ps-tg

test-ps-tg:
	$(PS_TG_RUN) -j $(PS_TG_JOBS) $(PS_TG_CASES)
