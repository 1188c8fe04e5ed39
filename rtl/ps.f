+incdir+rtl/pkg
rtl/ps/tmu_ps_pkg.sv
rtl/cells/tmu_rst_sync.sv
rtl/cells/tmu_fifo.sv
rtl/cells/tmu_ram_1p.sv
rtl/ps/tmu_ps_regs.sv
rtl/ps/tmu_ps_fetch.sv
rtl/ps/tmu_ps_emit.sv
rtl/ps/tmu_ps_track.sv
rtl/ps/tmu_ps_capture.sv
rtl/ps/tmu_ps_top.sv
