dv/tg/tb/tb_tg_pkg.sv
dv/tg/tb/tb_tg_reset.sv
dv/tg/tb/tb_tg_apb.sv
dv/tg/tb/tb_tg_macro.sv
dv/tg/tb/tb_tg_monitor.sv
dv/ps/tb/tb_ps_pkg.sv
dv/ps/tb/tb_ps_reset.sv
dv/ps/tb/tb_ps_apb.sv
dv/ps/tb/tb_ps_monitor.sv
dv/ps/system/tb_ps_tg_top.sv
