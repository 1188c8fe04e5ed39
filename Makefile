# ============================================================================
# Makefile : lint, elaboration, tests and implementation of Tynset-TMU
# ============================================================================

SHELL        := /bin/bash
BUILD        ?= build
RTL_F        := rtl/tmu.f
RTL_SRCS     := $(shell grep -v '^+' $(RTL_F))
VERILATOR    ?= verilator
PYTHON       ?= python3
SEED         ?= 1
JOBS         ?= $(shell nproc)

# Verilator for self-checking simulations: assertions on, random initial state
VSIM_FLAGS   := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
                --x-assign unique --x-initial unique -Irtl/pkg -O2
VSIM_RUN     := +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: all ci lint elab test unit top mutants clean
all: lint elab test

# Everything CI runs on a landing
ci: lint elab test mutants

# ----------------------------------------------------------------------------
# Unit and top-level tests register themselves in these fragments
# ----------------------------------------------------------------------------
UNIT_TESTS :=
TOP_TESTS  :=
-include dv/unit/*/unit.mk
-include dv/tb/top.mk

unit: $(UNIT_TESTS)
top: $(TOP_TESTS)
test: unit top

# ----------------------------------------------------------------------------
# Lint and elaboration
# ----------------------------------------------------------------------------
lint:
	bash scripts/lint.sh $(RTL_F) $(BUILD)/lint

elab:
	bash scripts/elab.sh $(RTL_F) $(BUILD)/elab

# ----------------------------------------------------------------------------
# Mutants: deliberate one-line test bugs, each applied to a copy of the tree
# ----------------------------------------------------------------------------
mutants:
	$(PYTHON) scripts/mutants_run.py -j $(JOBS)

clean:
	rm -rf $(BUILD)
