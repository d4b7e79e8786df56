+define+LDS_LANES=4
+define+LDS_S_MAX=8
+define+LDS_FORMAL_DATA_BITS=10
rtl/lds_pkg.sv
-f rtl/xpose.f
dv/sva/lds_xpose_chk.sv
dv/sva/lds_tail_chk.sv
dv/formal/xpose/lds_xpose_formal.sv
dv/unit/xpose_props/tb.sv
