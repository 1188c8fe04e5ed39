# ============================================================================
# unit.mk : coarse counter, stamp pairing and arbiter tests and proof
# ============================================================================

UNIT_TESTS   += test-coarse test-arbiter
FORMAL_TESTS += formal-arbiter

COARSE_BUILD    := $(BUILD)/coarse
COARSE_TB_W     := 8
COARSE_SRCS     := rtl/pkg/tmu_pkg.sv \
                   rtl/cells/tmu_sync.sv \
                   rtl/coarse/tmu_coarse_ps.sv \
                   rtl/coarse/tmu_coarse.sv \
                   dv/unit/coarse/tb_coarse.sv
ARBITER_SRCS    := rtl/pkg/tmu_pkg.sv \
                   rtl/coarse/tmu_arbiter.sv \
                   dv/formal/arbiter/tmu_arbiter_harness.sv \
                   dv/unit/coarse/tb_arbiter.sv

.PHONY: test-coarse test-arbiter formal-arbiter

# Two related clocks, level edges at random times, resets of each domain
test-coarse:
	mkdir -p $(COARSE_BUILD)/coarse
	$(VERILATOR) $(VSIM_FLAGS) +define+TB_COARSE_W=$(COARSE_TB_W) --top-module tb_coarse \
	    -Mdir $(COARSE_BUILD)/coarse -o tb_coarse $(COARSE_SRCS)
	$(COARSE_BUILD)/coarse/tb_coarse $(VSIM_RUN)

# Symbolic-edge harness with random edge times, and the rule at full width
test-arbiter:
	mkdir -p $(COARSE_BUILD)/arbiter
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_arbiter -Mdir $(COARSE_BUILD)/arbiter \
	    -o tb_arbiter $(ARBITER_SRCS)
	$(COARSE_BUILD)/arbiter/tb_arbiter $(VSIM_RUN)

# Unbounded proof of the corrected count at 8-bit counters
formal-arbiter:
	mkdir -p $(COARSE_BUILD)/formal
	TMPDIR=/tmp sby -f dv/formal/arbiter/arbiter.sby -d $(COARSE_BUILD)/formal/arbiter prove \
	    > $(COARSE_BUILD)/formal/arbiter.log 2>&1 || { tail -20 $(COARSE_BUILD)/formal/arbiter.log; exit 1; }
	grep -q "DONE (PASS" $(COARSE_BUILD)/formal/arbiter.log
	@echo "PASS formal-arbiter"
