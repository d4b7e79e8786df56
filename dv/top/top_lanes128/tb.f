-f rtl/lds.f
dv/tb/tb_top.sv
