# ============================================================================
# coverage.mk : code and cover-point coverage of the timing generator
# ============================================================================

TG_COV_DIR       ?= $(BUILD)/cov_tg
TG_COV_JOBS      ?= 2
TG_COV_TIMEOUT_S ?= 5400
TG_COV_CASE_S    ?= 2400
TG_COV_MIN       ?= 90
TG_COV_VFLAGS    := --coverage-line --coverage-user

# Unit tests of the timing generator, read when the recipe runs, after every
# unit fragment has added its targets
TG_COV_UNIT_TESTS = $(filter test-tg-%,$(UNIT_TESTS))

# The unit fragments take VSIM_FLAGS and VSIM_RUN from the command line of a
# second make, and $@ is left for that make to expand, which gives one
# coverage file per unit test.
TG_COV_VSIM_FLAGS = $(subst -j $(JOBS),-j $(TG_COV_JOBS),$(VSIM_FLAGS)) $(TG_COV_VFLAGS)
TG_COV_VSIM_RUN   = $(VSIM_RUN) +verilator+coverage+file+$(TG_COV_DIR)/dat/unit/$$@.dat

TG_COV_REPORT := $(PYTHON) scripts/coverage_report.py $(TG_COV_DIR) --rtl-list $(TG_F) \
                 --plan doc/tg_verification.rst --cases dv/tg/tests/cases \
                 --known dv/tg/known_issues.txt --runs 'unit top' \
                 --exclusions dv/tg/coverage/exclusions.txt \
                 --cover-map dv/tg/coverage/cover_points.txt --min $(TG_COV_MIN)

# The unit build takes longest, so it starts first and the cases run beside
# it. Each run log ends in 'exit N', the status that the report checks.
# Coverage makes a simulation three to four times slower, so a case gets four
# times the time-out of make test.
.PHONY: coverage-tg
coverage-tg:
	rm -rf $(TG_COV_DIR)/dat $(TG_COV_DIR)/annotated $(TG_COV_DIR)/report.txt
	mkdir -p $(TG_COV_DIR)/dat/unit $(TG_COV_DIR)/dat/top
	touch $(TG_COV_DIR)/started
	@echo "coverage-tg: unit tests into $(TG_COV_DIR)/unit, cases into $(TG_COV_DIR)/top"
	{ if [ -n "$(strip $(TG_COV_UNIT_TESTS))" ]; then \
	    TMPDIR=/tmp timeout $(TG_COV_TIMEOUT_S) $(MAKE) --no-print-directory -k \
	      BUILD=$(TG_COV_DIR)/unit 'VSIM_FLAGS=$(TG_COV_VSIM_FLAGS)' 'VSIM_RUN=$(TG_COV_VSIM_RUN)' \
	      $(TG_COV_UNIT_TESTS); \
	  else true; fi; \
	  echo "exit $$?"; } > $(TG_COV_DIR)/unit.log 2>&1 & \
	{ TMPDIR=/tmp VERILATOR=$(VERILATOR) timeout $(TG_COV_TIMEOUT_S) $(PYTHON) dv/tg/run_cases.py \
	    -j $(TG_JOBS) --build-jobs $(TG_COV_JOBS) --build $(TG_COV_DIR)/top --seed $(SEED) \
	    --timeout $(TG_COV_CASE_S) --vflags '$(TG_COV_VFLAGS)' --cov-dir $(TG_COV_DIR)/dat/top; \
	  echo "exit $$?"; } > $(TG_COV_DIR)/top.log 2>&1; \
	wait; \
	$(TG_COV_REPORT) --unit-tests '$(TG_COV_UNIT_TESTS)' 2>&1 | tee $(TG_COV_DIR)/report.txt; \
	exit $${PIPESTATUS[0]}
