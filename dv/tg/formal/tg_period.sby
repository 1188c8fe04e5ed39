# ============================================================================
# tg_period.sby : issue loop of the period generator
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -I. --top tmu_tg_period_formal tmu_tg_pkg.sv tmu_fifo.sv tmu_tg_period.sv tmu_tg_period_formal.sv
prep -top tmu_tg_period_formal
async2sync
opt_clean

[files]
rtl/tg/tmu_tg_pkg.sv
rtl/pkg/tmu_assert.svh
rtl/cells/tmu_fifo.sv
rtl/tg/tmu_tg_period.sv
dv/tg/formal/tmu_tg_period_formal.sv
