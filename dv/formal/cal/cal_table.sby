# ============================================================================
# cal_table.sby : no lookup reads a half-written center table, k-induction
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I. --top tmu_cal_formal tmu_pkg.sv tmu_fifo.sv tmu_ram_1p.sv tmu_ram_1r1w.sv tmu_cal_line.sv tmu_cal.sv tmu_cal_formal.sv
prep -top tmu_cal_formal
async2sync
setundef -undriven -anyseq
opt_clean

[files]
rtl/pkg/tmu_pkg.sv
rtl/pkg/tmu_assert.svh
rtl/cells/tmu_fifo.sv
rtl/cal/tmu_cal_line.sv
rtl/cal/tmu_cal.sv
dv/formal/cal/tmu_ram_1p.sv
dv/formal/cal/tmu_ram_1r1w.sv
dv/formal/cal/tmu_cal_formal.sv
