# ============================================================================
# top.mk : top-level case runs through the testbench
# ============================================================================

TOP_TESTS += test-top

# Case names to run (default every case) and parallel simulations
TOP_CASES ?=
TOP_JOBS  ?= $(JOBS)

.PHONY: test-top
test-top:
	VERILATOR=$(VERILATOR) $(PYTHON) dv/tb/run_cases.py -j $(TOP_JOBS) --build $(BUILD) --seed $(SEED) $(TOP_CASES)
