dv/tg/tb/tb_tg_pkg.sv
dv/tg/tb/tb_tg_reset.sv
dv/tg/tb/tb_tg_apb.sv
dv/tg/tb/tb_tg_source.sv
dv/tg/tb/tb_tg_macro.sv
dv/tg/tb/tb_tg_monitor.sv
dv/tg/tb/tb_tg_top.sv
