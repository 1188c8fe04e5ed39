+incdir+rtl/pkg
rtl/pkg/tmu_pkg.sv
rtl/cells/tmu_sync.sv
rtl/cells/tmu_rst_sync.sv
rtl/cells/tmu_fifo.sv
rtl/cells/tmu_ram_1p.sv
rtl/cells/tmu_ram_1r1w.sv
rtl/regs/tmu_job_queue.sv
rtl/regs/tmu_regfile.sv
rtl/seq/tmu_line_ctrl.sv
rtl/seq/tmu_edge_slots.sv
rtl/seq/tmu_edge_seq.sv
rtl/fine/tmu_therm_decoder.sv
rtl/coarse/tmu_coarse_ps.sv
rtl/coarse/tmu_coarse.sv
rtl/coarse/tmu_arbiter.sv
rtl/cal/tmu_cal_line.sv
rtl/cal/tmu_cal.sv
rtl/result/tmu_mul.sv
rtl/result/tmu_div.sv
rtl/result/tmu_assembler.sv
rtl/result/tmu_stats_acc.sv
rtl/result/tmu_stats_packer.sv
rtl/result/tmu_stats.sv
rtl/result/tmu_stream_out.sv
rtl/top/tmu_top.sv
