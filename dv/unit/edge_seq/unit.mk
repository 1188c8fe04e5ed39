# ============================================================================
# unit.mk : edge sequencer unit test
# ============================================================================

SEQ_TB_SRCS := rtl/pkg/tmu_pkg.sv rtl/seq/tmu_line_ctrl.sv rtl/seq/tmu_edge_seq.sv \
               dv/unit/edge_seq/tb_edge_seq.sv

UNIT_TESTS += test-edge-seq

test-edge-seq:
	mkdir -p $(BUILD)/edge_seq
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_edge_seq -Mdir $(BUILD)/edge_seq \
	    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -o vsim $(SEQ_TB_SRCS)
	$(BUILD)/edge_seq/vsim $(VSIM_RUN)

FORMAL_TESTS += formal-line-ctrl

# Unbounded proof of the line controller release and capture rules
formal-line-ctrl:
	mkdir -p $(BUILD)/edge_seq
	TMPDIR=/tmp sby -f dv/unit/edge_seq/line_ctrl.sby -d $(BUILD)/edge_seq/formal \
	    > $(BUILD)/edge_seq/formal.log 2>&1 || { tail -20 $(BUILD)/edge_seq/formal.log; exit 1; }
	grep -q "DONE (PASS" $(BUILD)/edge_seq/formal.log
