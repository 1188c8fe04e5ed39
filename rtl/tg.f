+incdir+rtl/pkg
rtl/tg/tmu_tg_pkg.sv
rtl/cells/tmu_rst_sync.sv
rtl/cells/tmu_fifo.sv
rtl/cells/tmu_ram_1p.sv
rtl/tg/tmu_tg_event_queue.sv
rtl/tg/tmu_tg_edge_calc.sv
rtl/tg/tmu_tg_pin.sv
rtl/tg/tmu_tg_regs.sv
rtl/tg/tmu_tg_period.sv
rtl/tg/tmu_tg_trig.sv
rtl/tg/tmu_tg_result.sv
rtl/tg/tmu_tg_cal.sv
rtl/tg/tmu_tg_top.sv
