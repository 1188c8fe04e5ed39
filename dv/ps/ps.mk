# ============================================================================
# ps.mk : pattern sequencer cases
# ============================================================================

# Case names to run (default every case) and parallel simulations
PS_CASES ?=
PS_JOBS  ?= 4

PS_BUILD := $(BUILD)/ps
PS_RUN   := VERILATOR=$(VERILATOR) $(PYTHON) dv/ps/run_cases.py --build $(PS_BUILD) --seed $(SEED)

.PHONY: test-ps

test-ps:
	$(PS_RUN) -j $(PS_JOBS) $(PS_CASES)
