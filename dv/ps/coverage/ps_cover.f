-f rtl/ps.f
dv/ps/coverage/tb_ps_cover.sv
