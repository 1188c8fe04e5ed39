# ============================================================================
# formal.mk : pattern sequencer proofs and their simulation runs
# ============================================================================

PS_FORMAL_BUILD := $(BUILD)/ps_formal
PS_FORMAL_DIR   := dv/ps/formal

FORMAL_TESTS += formal-ps-track formal-ps-fetch
UNIT_TESTS   += test-ps-track-formal test-ps-fetch-formal

.PHONY: formal-ps-track formal-ps-fetch test-ps-track-formal test-ps-fetch-formal

# Proof, then covers, of one .sby file: $(1) target name, $(2) file
define ps_formal_run
	mkdir -p $(PS_FORMAL_BUILD)
	@for task in prove cover; do \
	  log=$(PS_FORMAL_BUILD)/$(1)_$$task.log; \
	  TMPDIR=/tmp sby -f -d $(PS_FORMAL_BUILD)/$(1)_$$task $(2) $$task > $$log 2>&1 \
	    || { tail -20 $$log; echo "FAIL $(1) $$task"; exit 1; }; \
	  grep -q "DONE (PASS" $$log || { tail -20 $$log; echo "FAIL $(1) $$task"; exit 1; }; \
	  grep "summary: Elapsed clock time" $$log; \
	done
	@echo "PASS $(1)"
endef

# Tracker at full size: pairing, occupancy and match decisions, k-induction
formal-ps-track:
	$(call ps_formal_run,formal-ps-track,$(PS_FORMAL_DIR)/track.sby)

# Fetch unit with a free pattern memory word: line delivery, k-induction
formal-ps-fetch:
	$(call ps_formal_run,formal-ps-fetch,$(PS_FORMAL_DIR)/fetch.sby)

# ----------------------------------------------------------------------------
# The same harnesses with concurrent SVA, driven at random in Verilator
# ----------------------------------------------------------------------------
test-ps-track-formal:
	mkdir -p $(PS_FORMAL_BUILD)/sim_track
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_ps_track_formal \
	    -Mdir $(PS_FORMAL_BUILD)/sim_track -o vsim \
	    rtl/ps/tmu_ps_pkg.sv rtl/ps/tmu_ps_track.sv \
	    $(PS_FORMAL_DIR)/tmu_ps_track_formal.sv $(PS_FORMAL_DIR)/tb_ps_track_formal.sv
	$(PS_FORMAL_BUILD)/sim_track/vsim $(VSIM_RUN) +seed=$(SEED)

test-ps-fetch-formal:
	mkdir -p $(PS_FORMAL_BUILD)/sim_fetch
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_ps_fetch_formal \
	    -Mdir $(PS_FORMAL_BUILD)/sim_fetch -o vsim \
	    rtl/ps/tmu_ps_pkg.sv $(PS_FORMAL_DIR)/tmu_ram_1p.sv rtl/ps/tmu_ps_fetch.sv \
	    $(PS_FORMAL_DIR)/tmu_ps_fetch_formal.sv $(PS_FORMAL_DIR)/tb_ps_fetch_formal.sv
	$(PS_FORMAL_BUILD)/sim_fetch/vsim $(VSIM_RUN) +seed=$(SEED)
