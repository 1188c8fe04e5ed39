# ============================================================================
# edge_seq_progress.sby : every job ends within its timeout budget
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 11
cover: mode cover
cover: depth 30

# Bitwuzla runs the proof because Yices took about 13 minutes on the
# induction step at these widths, against under 2 minutes here.
[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -DFORMAL -DSYNTHESIS -DEDGE_SEQ_CHECK_TIMEOUT_W=8 -DEDGE_SEQ_CHECK_REPS_W=4 -DEDGE_SEQ_TIMEOUT_MAX=255 -DEDGE_SEQ_REPS_MAX=15 -I. --top tmu_edge_seq_formal tmu_pkg.sv tmu_line_ctrl.sv tmu_edge_slots.sv tmu_edge_seq.sv tmu_edge_seq_progress.sv tmu_edge_seq_bind.sv tmu_edge_seq_formal.sv
cover: read_slang -DFORMAL -DSYNTHESIS -DEDGE_SEQ_CHECK_TIMEOUT_W=4 -DEDGE_SEQ_CHECK_REPS_W=2 -I. --top tmu_edge_seq_formal tmu_pkg.sv tmu_line_ctrl.sv tmu_edge_slots.sv tmu_edge_seq.sv tmu_edge_seq_progress.sv tmu_edge_seq_bind.sv tmu_edge_seq_formal.sv
prep -top tmu_edge_seq_formal
async2sync
opt_clean

[files]
rtl/pkg/tmu_pkg.sv
rtl/pkg/tmu_assert.svh
rtl/seq/tmu_line_ctrl.sv
rtl/seq/tmu_edge_slots.sv
rtl/seq/tmu_edge_seq.sv
dv/formal/edge_seq/tmu_edge_seq_progress.sv
dv/formal/edge_seq/tmu_edge_seq_bind.sv
dv/formal/edge_seq/tmu_edge_seq_formal.sv
