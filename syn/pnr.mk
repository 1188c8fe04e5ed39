# ============================================================================
# pnr.mk : layout of every unit with the OpenROAD flow on ASAP7
# ============================================================================

# Every unit of tmu_top is laid out alone from syn/config.mk and syn/tmu.sdc.
# The two reset synchronizers of tmu_top get no run of their own. They are the
# same two-flop chain as the synchronizers of both clocks in tmu_coarse, and
# each unit run builds the reset tree behind its own reset port.
#
# Two runs share the machine, so the two largest units (tmu_assembler and
# tmu_stats, about 35,000 cells each) are listed apart.
PNR_UNITS    := tmu_assembler tmu_job_queue tmu_regfile tmu_therm_decoder tmu_coarse \
                tmu_edge_seq tmu_cal tmu_stream_out tmu_stats
PNR_HOME     ?= $(abspath $(BUILD))/pnr
PNR_SRC      ?= $(CURDIR)
PNR_PARALLEL ?= 2
PNR_CONFIG   := $(abspath syn/config.mk)

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS))

pnr:
	@test -d "$(FLOW_HOME)" || { echo "FAIL: FLOW_HOME is not set to the flow scripts"; exit 1; }
	status=0; \
	$(MAKE) --no-print-directory -k -j $(PNR_PARALLEL) $(addprefix pnr-,$(PNR_UNITS)) || status=1; \
	$(PYTHON) scripts/pnr_report.py $(PNR_HOME) $(PNR_UNITS) || status=1; \
	exit $$status

# The RTL is copied into the run folder first, with the commit it came from,
# so that a run can be read later against its own sources.
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@test -d "$(FLOW_HOME)" || { echo "FAIL: FLOW_HOME is not set to the flow scripts"; exit 1; }
	rm -rf $(PNR_HOME)/$*
	mkdir -p $(PNR_HOME)/$*/src
	cp -r $(PNR_SRC)/rtl $(PNR_HOME)/$*/src/
	git -C $(PNR_SRC) log -1 --format='%H %s' > $(PNR_HOME)/$*/src/commit.txt
	git -C $(PNR_SRC) status --porcelain -- rtl >> $(PNR_HOME)/$*/src/commit.txt
	TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(PNR_CONFIG) \
	  WORK_HOME=$(PNR_HOME)/$* TMU_UNIT=$* TMU_SRC=$(PNR_HOME)/$*/src finish \
	  > $(PNR_HOME)/$*/flow.log 2>&1 || { echo "FAIL: flow stopped for $*, see $(PNR_HOME)/$*/flow.log"; exit 1; }
	$(PYTHON) scripts/pnr_report.py $(PNR_HOME) $*
