# ============================================================================
# tg_result.sby : result order, result cycle and reorder buffer error
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -I. --top tmu_tg_result_formal tmu_tg_pkg.sv tmu_tg_result.sv tmu_tg_result_formal.sv
prep -top tmu_tg_result_formal
async2sync
opt_clean

[files]
rtl/tg/tmu_tg_pkg.sv
rtl/pkg/tmu_assert.svh
rtl/tg/tmu_tg_result.sv
dv/tg/formal/tmu_tg_result_formal.sv
