# ============================================================================
# coverage.mk : code and cover-point coverage of every test
# ============================================================================

COV_DIR        ?= $(BUILD)/cov
COV_JOBS       ?= $(shell echo $$((($(JOBS) + 1) / 2)))
COV_BUILD_JOBS ?= 2
COV_TOP_JOBS   ?= $(JOBS)
COV_TIMEOUT_S  ?= 5400
COV_CASE_S     ?= 1200
COV_MIN        ?= 90
COV_VFLAGS     := --coverage-line --coverage-user

# The unit fragments take VSIM_FLAGS and VSIM_RUN from the command line of a
# second make, so they need no coverage switch of their own. $@ is left for
# that make to expand, which gives one coverage file per test target.
COV_VSIM_FLAGS  = $(subst -j $(JOBS),-j $(COV_BUILD_JOBS),$(VSIM_FLAGS)) $(COV_VFLAGS)
COV_VSIM_RUN    = $(VSIM_RUN) +verilator+coverage+file+$(COV_DIR)/dat/unit/$$@.dat

# Each run log ends in 'exit N', the status that the report checks. Coverage
# makes a simulation three to four times slower, so a case gets four times the
# time-out of make test.
.PHONY: coverage
coverage:
	rm -rf $(COV_DIR)/dat $(COV_DIR)/annotated $(COV_DIR)/report.txt
	mkdir -p $(COV_DIR)/dat/unit $(COV_DIR)/dat/top
	touch $(COV_DIR)/started
	@echo "coverage: unit tests into $(COV_DIR)/unit, top-level cases into $(COV_DIR)/top"
	{ timeout $(COV_TIMEOUT_S) $(MAKE) --no-print-directory -k -j $(COV_JOBS) \
	    BUILD=$(COV_DIR)/unit 'VSIM_FLAGS=$(COV_VSIM_FLAGS)' 'VSIM_RUN=$(COV_VSIM_RUN)' $(TMU_UNIT_TESTS); \
	  echo "exit $$?"; } > $(COV_DIR)/unit.log 2>&1 & \
	{ mkdir -p $(COV_DIR)/reps/cases && \
	  $(PYTHON) dv/model/gen_cases.py --reps-max --out $(COV_DIR)/reps/cases && \
	  VERILATOR=$(VERILATOR) timeout $(COV_TIMEOUT_S) $(PYTHON) dv/tb/run_cases.py \
	    --build-jobs $(COV_BUILD_JOBS) --build $(COV_DIR)/reps --seed $(SEED) --timeout $(COV_TIMEOUT_S) \
	    --vflags '$(COV_VFLAGS)' --cov-dir $(COV_DIR)/dat/top $(abspath $(COV_DIR))/reps/cases/reps_max.case; \
	  echo "exit $$?"; } > $(COV_DIR)/reps.log 2>&1 & \
	{ VERILATOR=$(VERILATOR) timeout $(COV_TIMEOUT_S) $(PYTHON) dv/tb/run_cases.py \
	    -j $(COV_TOP_JOBS) --build-jobs $(COV_BUILD_JOBS) --build $(COV_DIR)/top --seed $(SEED) \
	    --timeout $(COV_CASE_S) --vflags '$(COV_VFLAGS)' --cov-dir $(COV_DIR)/dat/top; \
	  echo "exit $$?"; } > $(COV_DIR)/top.log 2>&1; \
	wait; \
	$(PYTHON) scripts/coverage_report.py $(COV_DIR) --unit-tests '$(TMU_UNIT_TESTS)' --min $(COV_MIN) \
	    2>&1 | tee $(COV_DIR)/report.txt; \
	exit $${PIPESTATUS[0]}
