# ============================================================================
# coverage.mk : code and cover-point coverage of the pattern sequencer
# ============================================================================

PS_COV_DIR       ?= $(BUILD)/cov_ps
PS_COV_JOBS      ?= 2
PS_COV_TIMEOUT_S ?= 3600
# A case's own time-out, far above its run time, for a machine loaded by the
# other CI steps
PS_COV_CASE_TIMEOUT_S ?= 1800
PS_COV_MIN       ?= 90

# Per-instance counts keep the word position of the fetch unit's covers,
# which sit in a generate loop. The cases are built from a file list that
# adds the bound cover module after the RTL, so that its types are known.
PS_COV_VFLAGS    := --coverage-line --coverage-user --coverage-per-instance
PS_COV_LIST      := dv/ps/coverage/ps_cover.f

# Unit tests of the pattern sequencer, read when the recipe runs, after every
# unit fragment has added its targets. The random runs of the proof
# harnesses drive the units outside the block and are left out.
PS_COV_UNIT_TESTS = $(filter-out %-formal,$(filter test-ps-%,$(UNIT_TESTS)))

# The unit fragments take VSIM_FLAGS and VSIM_RUN from the command line of a
# second make, and $@ is left for that make to expand, which gives one
# coverage file per unit test.
PS_COV_VSIM_FLAGS = $(subst -j $(JOBS),-j $(PS_COV_JOBS),$(VSIM_FLAGS)) $(PS_COV_VFLAGS)
PS_COV_VSIM_RUN   = $(VSIM_RUN) +verilator+coverage+file+$(PS_COV_DIR)/dat/unit/$$@.dat

PS_COV_REPORT := $(PYTHON) scripts/coverage_report.py $(PS_COV_DIR) --rtl-list $(PS_F) \
                 --plan doc/ps_verification.rst --cases dv/ps/tests/cases \
                 --known dv/ps/known_issues.txt --runs 'unit top' \
                 --exclusions dv/ps/coverage/exclusions.txt \
                 --cover-map dv/ps/coverage/cover_points.txt --cover-sources 'rtl/ dv/ps/coverage/' \
                 --min $(PS_COV_MIN)

# The unit test and the cases are built and run side by side. Each run log
# ends in 'exit N', the status that the report checks.
.PHONY: coverage-ps
coverage-ps:
	rm -rf $(PS_COV_DIR)/dat $(PS_COV_DIR)/annotated $(PS_COV_DIR)/report.txt
	mkdir -p $(PS_COV_DIR)/dat/unit $(PS_COV_DIR)/dat/top
	touch $(PS_COV_DIR)/started
	@echo "coverage-ps: unit tests into $(PS_COV_DIR)/unit, cases into $(PS_COV_DIR)/top"
	{ if [ -n "$(strip $(PS_COV_UNIT_TESTS))" ]; then \
	    TMPDIR=/tmp timeout $(PS_COV_TIMEOUT_S) $(MAKE) --no-print-directory -k \
	      BUILD=$(PS_COV_DIR)/unit 'VSIM_FLAGS=$(PS_COV_VSIM_FLAGS)' 'VSIM_RUN=$(PS_COV_VSIM_RUN)' \
	      $(PS_COV_UNIT_TESTS); \
	  else true; fi; \
	  echo "exit $$?"; } > $(PS_COV_DIR)/unit.log 2>&1 & \
	{ TMPDIR=/tmp VERILATOR=$(VERILATOR) timeout $(PS_COV_TIMEOUT_S) $(PYTHON) dv/ps/run_cases.py \
	    -j $(PS_JOBS) --build-jobs $(PS_COV_JOBS) --build $(PS_COV_DIR)/top --seed $(SEED) \
	    --timeout $(PS_COV_CASE_TIMEOUT_S) \
	    --rtl $(PS_COV_LIST) --vflags '$(PS_COV_VFLAGS)' --cov-dir $(PS_COV_DIR)/dat/top; \
	  echo "exit $$?"; } > $(PS_COV_DIR)/top.log 2>&1; \
	wait; \
	$(PS_COV_REPORT) --unit-tests '$(PS_COV_UNIT_TESTS)' 2>&1 | tee $(PS_COV_DIR)/report.txt; \
	exit $${PIPESTATUS[0]}
