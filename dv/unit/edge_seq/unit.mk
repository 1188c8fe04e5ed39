# ============================================================================
# unit.mk : edge sequencer unit test
# ============================================================================

SEQ_TB_SRCS := rtl/pkg/tmu_pkg.sv rtl/seq/tmu_line_ctrl.sv rtl/seq/tmu_edge_slots.sv rtl/seq/tmu_edge_seq.sv \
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

# ----------------------------------------------------------------------------
# Job progress checks, bound into the sequencer for simulation and proof
# ----------------------------------------------------------------------------
SEQ_TB_SRCS += dv/formal/edge_seq/tmu_edge_seq_progress.sv dv/formal/edge_seq/tmu_edge_seq_bind.sv

FORMAL_TESTS += formal-edge-seq formal-edge-seq-order

# Unbounded proof that every job ends within its timeout budget, then covers
formal-edge-seq:
	mkdir -p $(BUILD)/formal
	TMPDIR=/tmp sby -f dv/formal/edge_seq/edge_seq_progress.sby -d $(BUILD)/formal/edge_seq_prove prove \
	    > $(BUILD)/formal/edge_seq_prove.log 2>&1 || { tail -20 $(BUILD)/formal/edge_seq_prove.log; exit 1; }
	grep -q "DONE (PASS" $(BUILD)/formal/edge_seq_prove.log
	TMPDIR=/tmp sby -f dv/formal/edge_seq/edge_seq_progress.sby -d $(BUILD)/formal/edge_seq_cover cover \
	    > $(BUILD)/formal/edge_seq_cover.log 2>&1 || { tail -20 $(BUILD)/formal/edge_seq_cover.log; exit 1; }
	grep -q "DONE (PASS" $(BUILD)/formal/edge_seq_cover.log
	@echo "PASS formal-edge-seq"

# ----------------------------------------------------------------------------
# Release order of the stop line, in simulation and as an unbounded proof
# ----------------------------------------------------------------------------
SEQ_ORDER_SRCS := dv/formal/edge_seq/tmu_edge_seq_order.sv dv/formal/edge_seq/tmu_edge_seq_order_bind.sv

UNIT_TESTS += test-edge-seq-order

test-edge-seq-order:
	mkdir -p $(BUILD)/edge_seq_order
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_edge_seq -Mdir $(BUILD)/edge_seq_order \
	    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -o vsim $(SEQ_TB_SRCS) $(SEQ_ORDER_SRCS)
	$(BUILD)/edge_seq_order/vsim $(VSIM_RUN)

formal-edge-seq-order:
	mkdir -p $(BUILD)/formal
	TMPDIR=/tmp sby -f dv/formal/edge_seq/edge_seq_order.sby -d $(BUILD)/formal/edge_seq_order \
	    > $(BUILD)/formal/edge_seq_order.log 2>&1 || { tail -20 $(BUILD)/formal/edge_seq_order.log; exit 1; }
	grep -q "DONE (PASS" $(BUILD)/formal/edge_seq_order.log
	@echo "PASS formal-edge-seq-order"
