# ============================================================================
# formal.mk : timing generator proofs and their simulation runs
# ============================================================================

TG_FORMAL_BUILD := $(BUILD)/tg_formal
TG_FORMAL_DIR   := dv/tg/formal

FORMAL_TESTS += formal-tg-event-queue formal-tg-result formal-tg-period
UNIT_TESTS   += test-tg-event-queue-formal test-tg-result-formal test-tg-period-formal

.PHONY: formal-tg-event-queue formal-tg-result formal-tg-period
.PHONY: test-tg-event-queue-formal test-tg-result-formal test-tg-period-formal

# Proof, then covers, of one .sby file: $(1) target name, $(2) file
define tg_formal_run
	mkdir -p $(TG_FORMAL_BUILD)
	@for task in prove cover; do \
	  log=$(TG_FORMAL_BUILD)/$(1)_$$task.log; \
	  TMPDIR=/tmp sby -f -d $(TG_FORMAL_BUILD)/$(1)_$$task $(2) $$task > $$log 2>&1 \
	    || { tail -20 $$log; echo "FAIL $(1) $$task"; exit 1; }; \
	  grep -q "DONE (PASS" $$log || { tail -20 $$log; echo "FAIL $(1) $$task"; exit 1; }; \
	  grep "summary: Elapsed clock time" $$log; \
	done
	@echo "PASS $(1)"
endef

# Event queue at the shipped 20-bit cycle width, unbounded by k-induction
formal-tg-event-queue:
	$(call tg_formal_run,formal-tg-event-queue,$(TG_FORMAL_DIR)/tg_event_queue.sby)

# Result unit at full size, unbounded by k-induction
formal-tg-result:
	$(call tg_formal_run,formal-tg-result,$(TG_FORMAL_DIR)/tg_result.sby)

# Issue loop of the period generator, unbounded by k-induction
formal-tg-period:
	$(call tg_formal_run,formal-tg-period,$(TG_FORMAL_DIR)/tg_period.sby)

# ----------------------------------------------------------------------------
# The same harnesses with concurrent SVA, driven at random in Verilator
# ----------------------------------------------------------------------------
test-tg-event-queue-formal:
	mkdir -p $(TG_FORMAL_BUILD)/sim_event_queue
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_tg_event_queue_formal \
	    -Mdir $(TG_FORMAL_BUILD)/sim_event_queue -o vsim \
	    rtl/tg/tmu_tg_pkg.sv rtl/tg/tmu_tg_event_queue.sv \
	    $(TG_FORMAL_DIR)/tmu_tg_event_queue_formal.sv $(TG_FORMAL_DIR)/tb_tg_event_queue_formal.sv
	$(TG_FORMAL_BUILD)/sim_event_queue/vsim $(VSIM_RUN) +seed=$(SEED)

test-tg-result-formal:
	mkdir -p $(TG_FORMAL_BUILD)/sim_result
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_tg_result_formal \
	    -Mdir $(TG_FORMAL_BUILD)/sim_result -o vsim \
	    rtl/tg/tmu_tg_pkg.sv rtl/tg/tmu_tg_result.sv \
	    $(TG_FORMAL_DIR)/tmu_tg_result_formal.sv $(TG_FORMAL_DIR)/tb_tg_result_formal.sv
	$(TG_FORMAL_BUILD)/sim_result/vsim $(VSIM_RUN) +seed=$(SEED)

test-tg-period-formal:
	mkdir -p $(TG_FORMAL_BUILD)/sim_period
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_tg_period_formal \
	    -Mdir $(TG_FORMAL_BUILD)/sim_period -o vsim \
	    rtl/tg/tmu_tg_pkg.sv rtl/cells/tmu_fifo.sv rtl/tg/tmu_tg_period.sv \
	    $(TG_FORMAL_DIR)/tmu_tg_period_formal.sv $(TG_FORMAL_DIR)/tb_tg_period_formal.sv
	$(TG_FORMAL_BUILD)/sim_period/vsim $(VSIM_RUN) +seed=$(SEED)
