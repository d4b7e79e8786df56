-f rtl/lds.f
dv/tb/tb_top.sv
dv/top/top_directed8/lds_directed_chk.sv
dv/top/top_lanes128/lds_lanes128_chk.sv
