# ============================================================================
# track.sby : tracker pairing, occupancy and match decisions
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 14

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -I. --top tmu_ps_track_formal tmu_ps_pkg.sv tmu_ps_track.sv tmu_ps_track_formal.sv
prep -top tmu_ps_track_formal
async2sync
opt_clean

[files]
rtl/ps/tmu_ps_pkg.sv
rtl/pkg/tmu_assert.svh
rtl/ps/tmu_ps_track.sv
dv/ps/formal/tmu_ps_track_formal.sv
