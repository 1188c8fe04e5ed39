# ============================================================================
# pnr.mk : layout of every block on ASAP7 with the OpenROAD flow
# ============================================================================

# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------
# The measurement unit and the timing generator are past the size that the
# stock flow takes in one piece, so each of their units is laid out alone at
# full size. The reset synchronizers of tmu_top get no run of their own,
# because they are the same two-flop chain as the synchronizers of both
# clocks in tmu_coarse. One pin slice stands for the eight identical ones of
# tmu_tg_top. The pattern sequencer is laid out whole.
PNR_TMU_UNITS := tmu_assembler tmu_stats tmu_edge_seq tmu_cal tmu_stream_out tmu_job_queue \
                 tmu_coarse tmu_therm_decoder tmu_regfile
PNR_TG_UNITS  := tmu_tg_period tmu_tg_pin tmu_tg_cal tmu_tg_result tmu_tg_regs tmu_tg_trig

PNR_HOME      ?= $(abspath $(BUILD))/pnr
TG_PNR_HOME   ?= $(abspath $(BUILD))/pnr_tg
PS_PNR_HOME   ?= $(abspath $(BUILD))/pnr_ps
PNR_SRC       ?= $(CURDIR)

# ----------------------------------------------------------------------------
# Jobs and the routing locks
# ----------------------------------------------------------------------------
# PNR_JOBS runs share the machine, with at most two of them in detailed
# routing. That stage takes 7 to 14 GiB in the six largest runs and 6 GiB at
# most in the others, while every other stage stays below 2 GiB. The six take
# PNR_LOCK_BIG for detailed routing and the others PNR_LOCK, so one of each
# routes at a time. PNR_ORDER starts a large and a small run in turn, the
# largest first, so that a large run is ready to route when the lock frees.
PNR_JOBS      ?= 3
PNR_BIG       := tmu_ps_top tmu_tg_period tmu_assembler tmu_stats tmu_tg_pin tmu_cal
PNR_LOCK_BIG  ?= $(abspath $(BUILD))/pnr_route_big.lock
PNR_LOCK      ?= $(abspath $(BUILD))/pnr_route.lock
PNR_ORDER     := pnr-tg-tmu_tg_period pnr-tmu_edge_seq pnr-ps pnr-tmu_cal pnr-tg-tmu_tg_pin \
                 pnr-tmu_stream_out pnr-tmu_assembler pnr-tg-tmu_tg_cal pnr-tmu_stats \
                 pnr-tg-tmu_tg_result pnr-tg-tmu_tg_regs pnr-tg-tmu_tg_trig pnr-tmu_job_queue \
                 pnr-tmu_coarse pnr-tmu_therm_decoder pnr-tmu_regfile

# The flow's own makefile is run serially, because its stages write side
# files that a parallel make looks for too early. MAKEFLAGS is cleared so
# that the jobs and -k of this make do not reach it. FLOW_MAKE is the make
# of the Makefile under another name, so that make -n only prints the line.
PNR_FLOW      := env MAKEFLAGS= TMPDIR=/tmp $(FLOW_MAKE) --no-print-directory -C $(FLOW_HOME)

# $(call pnr_run,CONFIG,RUN_FOLDER,UNIT_SETTING)
define pnr_run
	@test -d "$(FLOW_HOME)" || { echo "FAIL: FLOW_HOME is not set to the flow scripts"; exit 1; }
	rm -rf $(2)
	mkdir -p $(2)/src
	cp -r $(PNR_SRC)/rtl $(2)/src/
	git -C $(PNR_SRC) log -1 --format='%H %s' > $(2)/src/commit.txt
	git -C $(PNR_SRC) status --porcelain -- rtl syn >> $(2)/src/commit.txt
	{ $(PNR_FLOW) DESIGN_CONFIG=$(1) WORK_HOME=$(2) TMU_SRC=$(2)/src $(3) grt && \
	  flock $(if $(filter $(notdir $(2)),$(PNR_BIG)),$(PNR_LOCK_BIG),$(PNR_LOCK)) \
	  $(PNR_FLOW) DESIGN_CONFIG=$(1) WORK_HOME=$(2) TMU_SRC=$(2)/src $(3) route && \
	  $(PNR_FLOW) DESIGN_CONFIG=$(1) WORK_HOME=$(2) TMU_SRC=$(2)/src $(3) finish; } \
	  > $(2)/flow.log 2>&1 || { echo "FAIL: flow stopped for $(notdir $(2)), see $(2)/flow.log"; exit 1; }
	$(PYTHON) scripts/pnr_report.py $(dir $(2)) $(notdir $(2))
endef

.PHONY: pnr pnr-ps $(addprefix pnr-,$(PNR_TMU_UNITS)) $(addprefix pnr-tg-,$(PNR_TG_UNITS))

# -k so that every unit gets its report after a failed run
pnr:
	@test -d "$(FLOW_HOME)" || { echo "FAIL: FLOW_HOME is not set to the flow scripts"; exit 1; }
	status=0; \
	$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(PNR_ORDER) || status=1; \
	$(PYTHON) scripts/pnr_report.py $(PNR_HOME) $(PNR_TMU_UNITS) || status=1; \
	$(PYTHON) scripts/pnr_report.py $(TG_PNR_HOME) $(PNR_TG_UNITS) || status=1; \
	$(PYTHON) scripts/pnr_report.py $(PS_PNR_HOME) tmu_ps_top || status=1; \
	exit $$status

$(addprefix pnr-,$(PNR_TMU_UNITS)): pnr-%:
	$(call pnr_run,$(abspath syn/config.mk),$(PNR_HOME)/$*,TMU_UNIT=$*)

$(addprefix pnr-tg-,$(PNR_TG_UNITS)): pnr-tg-%:
	$(call pnr_run,$(abspath syn/tg_config.mk),$(TG_PNR_HOME)/$*,TG_UNIT=$*)

pnr-ps:
	$(call pnr_run,$(abspath syn/ps_config.mk),$(PS_PNR_HOME)/tmu_ps_top,)
