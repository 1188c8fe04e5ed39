[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. tmu_pkg.sv tmu_arbiter.sv tmu_arbiter_harness.sv tmu_arbiter_formal.sv --top tmu_arbiter_formal
prep -top tmu_arbiter_formal

[files]
rtl/pkg/tmu_pkg.sv
rtl/pkg/tmu_assert.svh
rtl/coarse/tmu_arbiter.sv
dv/formal/arbiter/tmu_arbiter_harness.sv
dv/formal/arbiter/tmu_arbiter_formal.sv
