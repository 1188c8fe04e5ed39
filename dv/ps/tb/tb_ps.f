dv/ps/tb/tb_ps_pkg.sv
dv/ps/tb/tb_ps_reset.sv
dv/ps/tb/tb_ps_apb.sv
dv/ps/tb/tb_ps_stub.sv
dv/ps/tb/tb_ps_device.sv
dv/ps/tb/tb_ps_tg.sv
dv/ps/tb/tb_ps_monitor.sv
dv/ps/tb/tb_ps_top.sv
