# ============================================================================
# Makefile : lint, elaboration, tests and implementation of Tynset-TMU
# ============================================================================

SHELL        := /bin/bash
BUILD        ?= build
RTL_F        := rtl/tmu.f
TG_F         := rtl/tg.f
PS_F         := rtl/ps.f
RTL_SRCS     := $(shell grep -v '^+' $(RTL_F))
VERILATOR    ?= verilator
PYTHON       ?= python3
FLOW_MAKE    := $(MAKE)
SEED         ?= 1
JOBS         ?= $(shell nproc)

# Verilator for self-checking simulations: assertions on, random initial state
VSIM_FLAGS   := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
                --x-assign unique --x-initial unique -Irtl/pkg -O2
VSIM_RUN     := +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: all ci lint elab test unit top formal mutants mutants-tg mutants-ps test-ps-rest clean
all: lint elab test

# ----------------------------------------------------------------------------
# Checks of each block
# ----------------------------------------------------------------------------
# A block adds its lint and elaboration targets here, and its CI steps as
# make targets, each with a weight for its share of the cores. The coverage
# target of a block runs its unit tests and top-level cases, so make ci runs
# them there and not a second time. CI_TESTS lists those tests.
LINT_TARGETS := lint-tmu lint-tg lint-ps
ELAB_TARGETS := elab-tmu elab-tg elab-ps
CI_TMU       := coverage:4 mutants:4
CI_TG        := coverage-tg:3 mutants-tg:7
CI_PS        := coverage-ps:2 mutants-ps:4 test-ps-rest:1
CI_TESTS     =  test-top $(TMU_UNIT_TESTS) test-tg $(TG_COV_UNIT_TESTS) \
                test-ps $(PS_COV_UNIT_TESTS) $(PS_REST_TESTS)

# ----------------------------------------------------------------------------
# Unit and top-level tests register themselves in these fragments
# ----------------------------------------------------------------------------
UNIT_TESTS :=
TOP_TESTS  :=
-include dv/unit/*/unit.mk
TMU_UNIT_TESTS := $(UNIT_TESTS)
-include dv/tb/top.mk
-include dv/tests/targets.mk
-include dv/coverage/coverage.mk
-include dv/gate/gate.mk
-include dv/tg/tg.mk
-include dv/tg/unit/*/unit.mk
-include dv/ps/unit/*/unit.mk
-include dv/tg/coverage/coverage.mk
-include dv/tg/formal/formal.mk
-include dv/ps/formal/formal.mk
-include dv/tg/mutants/mutants.mk
-include dv/ps/ps.mk
-include dv/ps/system/system.mk
-include dv/ps/coverage/coverage.mk
-include dv/ps/mutants/mutants.mk

# The pattern sequencer's cases, its system test with the timing generator,
# and the random runs of its proof harnesses, which its coverage leaves out
TOP_TESTS     += test-ps test-ps-tg
PS_REST_TESTS  = test-ps-tg $(filter test-ps-%-formal,$(UNIT_TESTS))

test-ps-rest:
	$(MAKE) --no-print-directory $(PS_REST_TESTS)

unit: $(UNIT_TESTS)
top: $(TOP_TESTS)
test: unit top

# Proofs at small sizes, side by side
FORMAL_TESTS ?=
formal:
	$(MAKE) --no-print-directory -k -j $(JOBS) $(FORMAL_TESTS)

# ----------------------------------------------------------------------------
# Continuous integration
# ----------------------------------------------------------------------------
# Every step runs in its own build folder with JOBS set to its share of
# nproc. A weight of 0 gives a short step one job. A test of make test that
# no coverage target runs would be left out, so it stops the run.
CI_STEPS   := lint:0 elab:0 formal:2 $(CI_TMU) $(CI_TG) $(CI_PS)
CI_MISSING  = $(filter-out $(CI_TESTS),$(UNIT_TESTS) $(TOP_TESTS))

ci:
	@test -z "$(CI_MISSING)" || { echo "ci: no coverage target runs $(CI_MISSING)"; exit 1; }
	bash scripts/ci.sh $(BUILD)/ci $(CI_STEPS)

# ----------------------------------------------------------------------------
# Lint and elaboration
# ----------------------------------------------------------------------------
.PHONY: $(LINT_TARGETS) $(ELAB_TARGETS)
lint: $(LINT_TARGETS)
elab: $(ELAB_TARGETS)

lint-tmu:
	bash scripts/lint.sh $(RTL_F) $(BUILD)/lint

lint-tg:
	bash scripts/lint.sh $(TG_F) $(BUILD)/lint_tg tmu_tg_top

lint-ps:
	bash scripts/lint.sh $(PS_F) $(BUILD)/lint_ps tmu_ps_top

elab-tmu:
	bash scripts/elab.sh $(RTL_F) $(BUILD)/elab

elab-tg:
	bash scripts/elab.sh $(TG_F) $(BUILD)/elab_tg tmu_tg_top

elab-ps:
	bash scripts/elab.sh $(PS_F) $(BUILD)/elab_ps tmu_ps_top

# ----------------------------------------------------------------------------
# Mutants: deliberate one-line test bugs, each applied to a copy of the tree
# ----------------------------------------------------------------------------
# A mutant's test that runs past the time-out does not kill it. The limit is
# far above the few minutes that a test takes, so that a loaded machine does
# not fail the run.
MUTANT_TIMEOUT_S ?= 1800

mutants:
	$(PYTHON) scripts/mutants_run.py -j $(JOBS) --timeout $(MUTANT_TIMEOUT_S) --work $(BUILD)/mutants

mutants-tg:
	$(PYTHON) scripts/mutants_run.py -j $(JOBS) --timeout $(MUTANT_TIMEOUT_S) --table-dir dv/tg/mutants \
	    --list $(TG_F) --top tmu_tg_top --work $(BUILD)/mutants_tg --eqy-jobs 2 --eqy-sat 30 --baseline

mutants-ps:
	$(PYTHON) scripts/mutants_run.py -j $(JOBS) --table-dir dv/ps/mutants --list $(PS_F) \
	    --top tmu_ps_top --work $(BUILD)/mutants_ps --eqy-jobs 2 --eqy-sat 30 --timeout 2400 --baseline

clean:
	rm -rf $(BUILD)

# ----------------------------------------------------------------------------
# Synthesis and static timing of the full-size blocks on ASAP7
# ----------------------------------------------------------------------------
SYN_BUILD    := $(abspath $(BUILD))/syn
SYN_CONFIG   := $(abspath syn/config.mk)
SYN_FLOW     := MAKEFLAGS= $(FLOW_MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN_CONFIG) \
                WORK_HOME=$(SYN_BUILD) TMU_SRC=$(SYN_BUILD)/src
SYN_NETLIST  := $(SYN_BUILD)/results/asap7/tmu/base/1_2_yosys.v

# make synth takes every block, one after the other, and goes on after a failure
.PHONY: synth synth-tmu
synth:
	status=0; \
	for target in synth-tmu synth-tg synth-ps; do $(MAKE) --no-print-directory $$target || status=1; done; \
	exit $$status

synth-tmu:
	@test -d "$(FLOW_HOME)" || { echo "FAIL: FLOW_HOME is not set to the flow scripts"; exit 1; }
	rm -rf $(SYN_BUILD)
	mkdir -p $(SYN_BUILD)/src $(SYN_BUILD)/sta
	cp -r rtl $(SYN_BUILD)/src/
	TMPDIR=/tmp $(SYN_FLOW) synth
	set -o pipefail; \
	WC_LIB_FILES="$$($(SYN_FLOW) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	BC_LIB_FILES="$$($(SYN_FLOW) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" \
	STA_NETLIST=$(SYN_NETLIST) STA_SDC=$(abspath syn/tmu.sdc) STA_REPORTS=$(SYN_BUILD)/sta \
	sta -no_splash -exit syn/sta.tcl 2>&1 | tee $(SYN_BUILD)/sta.log
	$(PYTHON) scripts/synth_report.py $(SYN_BUILD)

# Timing generator, the same flow and timing script on its own configuration
TG_SYN_BUILD := $(abspath $(BUILD))/syn_tg
TG_SYN_FLOW  := MAKEFLAGS= $(FLOW_MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/tg_config.mk) \
                WORK_HOME=$(TG_SYN_BUILD) TMU_SRC=$(TG_SYN_BUILD)/src

.PHONY: synth-tg pnr-tg-block pnr-tg-block-place pnr-tg-block-resume
synth-tg:
	@test -d "$(FLOW_HOME)" || { echo "FAIL: FLOW_HOME is not set to the flow scripts"; exit 1; }
	rm -rf $(TG_SYN_BUILD)
	mkdir -p $(TG_SYN_BUILD)/src $(TG_SYN_BUILD)/sta
	cp -r rtl $(TG_SYN_BUILD)/src/
	TMPDIR=/tmp $(TG_SYN_FLOW) synth
	set -o pipefail; \
	WC_LIB_FILES="$$($(TG_SYN_FLOW) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	BC_LIB_FILES="$$($(TG_SYN_FLOW) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" \
	STA_NETLIST=$(TG_SYN_BUILD)/results/asap7/tg/base/1_2_yosys.v STA_TOP=tmu_tg_top \
	STA_SDC=$(abspath syn/tg.sdc) STA_REPORTS=$(TG_SYN_BUILD)/sta \
	sta -no_splash -exit syn/sta.tcl 2>&1 | tee $(TG_SYN_BUILD)/sta.log
	$(PYTHON) scripts/synth_report.py $(TG_SYN_BUILD) --top tmu_tg_top --nickname tg

# Pattern sequencer, the same flow and timing script on its own configuration
PS_SYN_BUILD := $(abspath $(BUILD))/syn_ps
PS_SYN_FLOW  := MAKEFLAGS= $(FLOW_MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/ps_config.mk) \
                WORK_HOME=$(PS_SYN_BUILD) TMU_SRC=$(PS_SYN_BUILD)/src

.PHONY: synth-ps
synth-ps:
	@test -d "$(FLOW_HOME)" || { echo "FAIL: FLOW_HOME is not set to the flow scripts"; exit 1; }
	rm -rf $(PS_SYN_BUILD)
	mkdir -p $(PS_SYN_BUILD)/src $(PS_SYN_BUILD)/sta
	cp -r rtl $(PS_SYN_BUILD)/src/
	TMPDIR=/tmp $(PS_SYN_FLOW) synth
	set -o pipefail; \
	WC_LIB_FILES="$$($(PS_SYN_FLOW) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	BC_LIB_FILES="$$($(PS_SYN_FLOW) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" \
	STA_NETLIST=$(PS_SYN_BUILD)/results/asap7/ps/base/1_2_yosys.v STA_TOP=tmu_ps_top \
	STA_SDC=$(abspath syn/ps.sdc) STA_REPORTS=$(PS_SYN_BUILD)/sta \
	sta -no_splash -exit syn/sta.tcl 2>&1 | tee $(PS_SYN_BUILD)/sta.log
	$(PYTHON) scripts/synth_report.py $(PS_SYN_BUILD) --top tmu_ps_top --nickname ps

# ----------------------------------------------------------------------------
# Layout of every block on ASAP7
# ----------------------------------------------------------------------------
include syn/pnr.mk

# Whole timing generator through global route, slacks from its parasitics
pnr-tg-block:
	@test -d "$(FLOW_HOME)" || { echo "FAIL: FLOW_HOME is not set to the flow scripts"; exit 1; }
	rm -rf $(TG_PNR_HOME)/block
	mkdir -p $(TG_PNR_HOME)/block/src
	cp -r rtl $(TG_PNR_HOME)/block/src/
	git log -1 --format='%H %s' > $(TG_PNR_HOME)/block/src/commit.txt
	git status --porcelain -- rtl >> $(TG_PNR_HOME)/block/src/commit.txt
	$(PNR_FLOW) DESIGN_CONFIG=$(abspath syn/tg_config.mk) \
	  WORK_HOME=$(TG_PNR_HOME)/block TMU_SRC=$(TG_PNR_HOME)/block/src \
	  POST_GLOBAL_ROUTE_TCL=$(abspath syn/tg_grt_corners.tcl) grt \
	  > $(TG_PNR_HOME)/block/flow.log 2>&1 || { echo "FAIL: flow stopped, see $(TG_PNR_HOME)/block/flow.log"; exit 1; }
	$(PYTHON) scripts/pnr_report.py --grt $(TG_PNR_HOME)/block

# The same report from placement parasitics, on the placed block of pnr-tg-block
pnr-tg-block-place:
	@test -f $(TG_PNR_HOME)/block/results/asap7/tg/base/3_place.odb || { echo "FAIL: no placed block, run pnr-tg-block"; exit 1; }
	$(PNR_FLOW) DESIGN_CONFIG=$(abspath syn/tg_config.mk) \
	  WORK_HOME=$(TG_PNR_HOME)/block TMU_SRC=$(TG_PNR_HOME)/block/src TG_SYN_DIR=$(abspath syn) \
	  RUN_SCRIPT=$(abspath syn/tg_place_corners.tcl) RUN_LOG_NAME_STEM=3_place_corners run \
	  > $(TG_PNR_HOME)/block/place_corners.log 2>&1 || { echo "FAIL: see $(TG_PNR_HOME)/block/place_corners.log"; exit 1; }
	$(PYTHON) scripts/pnr_report.py --grt $(TG_PNR_HOME)/block 3_place_corners.rpt

# Continues a block of pnr-tg-block from the stage it reached, through global
# route, with placement neither timing- nor routability-driven and without the
# flow's timing repair after placement, which take hours at this size
pnr-tg-block-resume:
	@test -f $(TG_PNR_HOME)/block/results/asap7/tg/base/2_floorplan.odb || { echo "FAIL: no floorplan, run pnr-tg-block"; exit 1; }
	$(PNR_FLOW) DESIGN_CONFIG=$(abspath syn/tg_config.mk) \
	  WORK_HOME=$(TG_PNR_HOME)/block TMU_SRC=$(TG_PNR_HOME)/block/src \
	  GPL_TIMING_DRIVEN=0 GPL_ROUTABILITY_DRIVEN=0 SKIP_CTS_REPAIR_TIMING=1 SKIP_INCREMENTAL_REPAIR=1 \
	  POST_GLOBAL_ROUTE_TCL=$(abspath syn/tg_grt_corners.tcl) grt \
	  > $(TG_PNR_HOME)/block/resume.log 2>&1 || { echo "FAIL: flow stopped, see $(TG_PNR_HOME)/block/resume.log"; exit 1; }
	$(PYTHON) scripts/pnr_report.py --grt $(TG_PNR_HOME)/block
