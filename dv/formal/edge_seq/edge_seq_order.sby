# ============================================================================
# edge_seq_order.sby : stop line released after the start line
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS -I. --top tmu_edge_seq_formal tmu_pkg.sv tmu_line_ctrl.sv tmu_edge_slots.sv tmu_edge_seq.sv tmu_edge_seq_order.sv tmu_edge_seq_order_bind.sv tmu_edge_seq_formal.sv
prep -top tmu_edge_seq_formal
async2sync
opt_clean

[files]
rtl/pkg/tmu_pkg.sv
rtl/pkg/tmu_assert.svh
rtl/seq/tmu_line_ctrl.sv
rtl/seq/tmu_edge_slots.sv
rtl/seq/tmu_edge_seq.sv
dv/formal/edge_seq/tmu_edge_seq_order.sv
dv/formal/edge_seq/tmu_edge_seq_order_bind.sv
dv/formal/edge_seq/tmu_edge_seq_formal.sv
