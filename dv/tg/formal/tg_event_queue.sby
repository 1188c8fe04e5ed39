# ============================================================================
# tg_event_queue.sby : event queue order, checks and occupancy
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -I. --top tmu_tg_event_queue_formal tmu_tg_pkg.sv tmu_tg_event_queue.sv tmu_tg_event_queue_formal.sv
prep -top tmu_tg_event_queue_formal
async2sync
opt_clean

[files]
rtl/tg/tmu_tg_pkg.sv
rtl/pkg/tmu_assert.svh
rtl/tg/tmu_tg_event_queue.sv
dv/tg/formal/tmu_tg_event_queue_formal.sv
