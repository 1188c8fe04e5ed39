dv/tb/tb_pins.sv
dv/tb/tb_pkg.sv
dv/tb/tb_macro.sv
dv/tb/tb_apb.sv
dv/tb/tb_stream.sv
dv/tb/tb_top.sv
