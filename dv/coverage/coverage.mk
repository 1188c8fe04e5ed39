# ============================================================================
# coverage.mk : code and cover-point coverage of every test
# ============================================================================

COV_DIR        ?= $(BUILD)/cov
COV_JOBS       ?= 3
COV_BUILD_JOBS ?= 2
COV_TOP_JOBS   ?= 4
COV_TIMEOUT_S  ?= 900
COV_MIN        ?= 90
COV_VFLAGS     := --coverage-line --coverage-user

# The unit fragments take VSIM_FLAGS and VSIM_RUN from the command line of a
# second make, so they need no coverage switch of their own. $@ is left for
# that make to expand, which gives one coverage file per test target.
COV_VSIM_FLAGS  = $(subst -j $(JOBS),-j $(COV_BUILD_JOBS),$(VSIM_FLAGS)) $(COV_VFLAGS)
COV_VSIM_RUN    = $(VSIM_RUN) +verilator+coverage+file+$(COV_DIR)/dat/unit/$$@.dat

.PHONY: coverage
coverage:
	rm -rf $(COV_DIR)/dat $(COV_DIR)/report.txt
	mkdir -p $(COV_DIR)/dat/unit $(COV_DIR)/dat/top
	touch $(COV_DIR)/started
	@echo "coverage: unit tests into $(COV_DIR)/unit, top-level cases into $(COV_DIR)/top"
	timeout $(COV_TIMEOUT_S) $(MAKE) --no-print-directory -k -j $(COV_JOBS) \
	    BUILD=$(COV_DIR)/unit 'VSIM_FLAGS=$(COV_VSIM_FLAGS)' 'VSIM_RUN=$(COV_VSIM_RUN)' unit \
	    > $(COV_DIR)/unit.log 2>&1 & unit_pid=$$!; \
	{ mkdir -p $(COV_DIR)/reps/cases && \
	  $(PYTHON) dv/model/gen_cases.py --reps-max --out $(COV_DIR)/reps/cases && \
	  VERILATOR=$(VERILATOR) timeout $(COV_TIMEOUT_S) $(PYTHON) dv/tb/run_cases.py \
	    --build-jobs $(COV_BUILD_JOBS) --build $(COV_DIR)/reps --seed $(SEED) --timeout $(COV_TIMEOUT_S) \
	    --vflags '$(COV_VFLAGS)' --cov-dir $(COV_DIR)/dat/top $(abspath $(COV_DIR))/reps/cases/reps_max.case; \
	} > $(COV_DIR)/reps.log 2>&1 & reps_pid=$$!; \
	VERILATOR=$(VERILATOR) timeout $(COV_TIMEOUT_S) $(PYTHON) dv/tb/run_cases.py \
	    -j $(COV_TOP_JOBS) --build-jobs $(COV_BUILD_JOBS) --build $(COV_DIR)/top --seed $(SEED) \
	    --vflags '$(COV_VFLAGS)' --cov-dir $(COV_DIR)/dat/top \
	    > $(COV_DIR)/top.log 2>&1; top_rc=$$?; \
	wait $$unit_pid; unit_rc=$$?; \
	wait $$reps_pid; reps_rc=$$?; \
	$(PYTHON) scripts/coverage_report.py \
	    --dat-dir $(COV_DIR)/dat --out $(COV_DIR) \
	    --run unit:$$unit_rc:$(COV_DIR)/unit.log --run top:$$top_rc:$(COV_DIR)/top.log \
	    --run reps_max:$$reps_rc:$(COV_DIR)/reps.log \
	    --unit-tests '$(UNIT_TESTS)' --cases dv/tests/cases --known dv/tests/known_issues.txt \
	    --exclusions dv/coverage/exclusions.txt --cover-map dv/coverage/cover_points.txt \
	    --plan doc/verification.rst --started $(COV_DIR)/started --min $(COV_MIN) \
	    2>&1 | tee $(COV_DIR)/report.txt; \
	exit $${PIPESTATUS[0]}
