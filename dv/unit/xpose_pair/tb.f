+define+LDS_LANES=8
rtl/lds_pkg.sv
-f rtl/xpose.f
dv/sva/lds_xpose_chk.sv
dv/sva/lds_tail_chk.sv
dv/unit/xpose_pair/tb.sv
