# ============================================================================
# line_ctrl.sby : release on a low level and one capture per arm
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS -I. --top tmu_line_ctrl_formal tmu_pkg.sv tmu_line_ctrl.sv tmu_line_ctrl_formal.sv
prep -top tmu_line_ctrl_formal
async2sync
opt_clean

[files]
rtl/pkg/tmu_pkg.sv
rtl/pkg/tmu_assert.svh
rtl/seq/tmu_line_ctrl.sv
dv/unit/edge_seq/tmu_line_ctrl_formal.sv
