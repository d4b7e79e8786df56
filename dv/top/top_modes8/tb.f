+define+LDS_LANES=8
-f rtl/lds.f
dv/tb/tb_top.sv
dv/sva/lds_tail_chk.sv
