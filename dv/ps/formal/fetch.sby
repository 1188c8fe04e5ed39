# ============================================================================
# fetch.sby : line delivery of the fetch unit
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -I. --top tmu_ps_fetch_formal tmu_ps_pkg.sv tmu_ram_1p.sv tmu_ps_fetch.sv tmu_ps_fetch_formal.sv
prep -top tmu_ps_fetch_formal
async2sync
setundef -undriven -anyseq
opt_clean

[files]
rtl/ps/tmu_ps_pkg.sv
rtl/pkg/tmu_assert.svh
rtl/ps/tmu_ps_fetch.sv
dv/ps/formal/tmu_ram_1p.sv
dv/ps/formal/tmu_ps_fetch_formal.sv
