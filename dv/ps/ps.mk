# ============================================================================
# ps.mk : pattern sequencer cases and targets
# ============================================================================

# Case names to run (default every case) and parallel simulations
PS_CASES ?=
PS_JOBS  ?= 4

PS_BUILD := $(BUILD)/ps
PS_RUN   := VERILATOR=$(VERILATOR) $(PYTHON) dv/ps/run_cases.py --build $(PS_BUILD) --seed $(SEED)
PS_CHECK := $(PYTHON) dv/ps/model/check.py

# Cases whose logs give the figures of the targets
PS_RATE_CASES    := ps_target_rate_1 ps_target_rate_2 ps_target_rate_3 ps_target_rate_4
PS_LATENCY_CASES := ps_target_latency ps_review_1 ps_match_found ps_sync_latency
PS_FAIL_CASES    := ps_target_fail

ps_logs = $(foreach name,$(1),dv/ps/tests/cases/$(name).case $(PS_BUILD)/cases/$(name).log)

.PHONY: test-ps target-ps target-ps-rate target-ps-latency target-ps-fail

test-ps:
	$(PS_RUN) -j $(PS_JOBS) $(PS_CASES)

# Each target runs its cases, then prints its figure from their logs even
# when a case failed, and fails when either step does
target-ps: target-ps-rate target-ps-latency target-ps-fail

target-ps-rate:
	$(PS_RUN) -j $(PS_JOBS) $(PS_RATE_CASES); status=$$?; \
	$(PS_CHECK) --target rate $(call ps_logs,$(PS_RATE_CASES)) && exit $$status

target-ps-latency:
	$(PS_RUN) -j $(PS_JOBS) $(PS_LATENCY_CASES); status=$$?; \
	$(PS_CHECK) --target latency $(call ps_logs,$(PS_LATENCY_CASES)) && exit $$status

target-ps-fail:
	$(PS_RUN) -j $(PS_JOBS) $(PS_FAIL_CASES); status=$$?; \
	$(PS_CHECK) --target fail $(call ps_logs,$(PS_FAIL_CASES)) && exit $$status
