# ============================================================================
# tg.mk : timing generator cases and target runs
# ============================================================================

TOP_TESTS += test-tg

# Case names to run (default every case) and parallel simulations
TG_CASES ?=
TG_JOBS  ?= $(JOBS)

# Case measured by each target run
TG_RATE_CASE   ?= tg_rate
TG_EVENTS_CASE ?= tg_events
TG_CAL_CASES   ?= tg_cal_target_1 tg_cal_target_2 tg_cal_target_3

TG_BUILD := $(BUILD)/tg
TG_RUN   := VERILATOR=$(VERILATOR) $(PYTHON) dv/tg/run_cases.py --build $(TG_BUILD) --seed $(SEED)

.PHONY: test-tg target-tg-rate target-tg-events target-tg-cal

test-tg:
	$(TG_RUN) -j $(TG_JOBS) $(TG_CASES)

# The figure is printed even after a failed run, and any failure fails the target
define tg_target
	status=0; \
	$(TG_RUN) -j $(TG_JOBS) --timeout 3600 $(2) || status=1; \
	for name in $(2); do \
	  $(PYTHON) dv/tg/targets.py $(1) dv/tg/tests/cases/$$name.case $(TG_BUILD)/cases/$$name.log || status=1; \
	done; \
	exit $$status
endef

target-tg-rate:
	$(call tg_target,rate,$(TG_RATE_CASE))

target-tg-events:
	$(call tg_target,events,$(TG_EVENTS_CASE))

target-tg-cal:
	$(call tg_target,cal,$(TG_CAL_CASES))
