# ============================================================================
# targets.mk : full-size target runs and the largest repetition count
# ============================================================================

TARGET_BUILD := $(BUILD)/targets
REPS_BUILD   := $(BUILD)/reps_max

.PHONY: targets target-sim target-cal target-rms target-coarse target-throughput test-reps-max

targets: target-cal target-rms target-coarse target-throughput

# One simulator at COARSE_W 24 and CAL_HITS_LOG2 23, shared by every target
target-sim:
	mkdir -p $(TARGET_BUILD)/cases
	$(PYTHON) dv/model/gen_cases.py --full --only full_throughput --out $(TARGET_BUILD)/cases > /dev/null
	VERILATOR=$(VERILATOR) $(PYTHON) dv/tb/run_cases.py --build-only --build $(TARGET_BUILD) \
		$(abspath $(TARGET_BUILD))/cases/full_throughput.case

target-cal: target-sim
	bash dv/tests/run_target.sh cal $(TARGET_BUILD) full_cal_h23

target-rms: target-sim
	bash dv/tests/run_target.sh rms $(TARGET_BUILD) full_rms

target-coarse: target-sim
	bash dv/tests/run_target.sh coarse $(TARGET_BUILD) full_coarse_w24 full_coarse_w24_over

target-throughput: target-sim
	bash dv/tests/run_target.sh throughput $(TARGET_BUILD) full_throughput

# 65,535 repetitions at COARSE_W 8 take about a minute, so they run apart from test-top
test-reps-max:
	mkdir -p $(REPS_BUILD)/cases
	$(PYTHON) dv/model/gen_cases.py --reps-max --out $(REPS_BUILD)/cases
	VERILATOR=$(VERILATOR) $(PYTHON) dv/tb/run_cases.py --build $(REPS_BUILD) --seed $(SEED) --timeout 900 \
		$(abspath $(REPS_BUILD))/cases/reps_max.case
