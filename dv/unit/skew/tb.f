+define+LDS_LANES=8
+incdir+dv/tb
rtl/lds_pkg.sv
rtl/lds_back_pkg.sv
rtl/lds_skew_fir.sv
rtl/lds_skew_slice.sv
rtl/lds_skew_lms.sv
rtl/lds_skew.sv
dv/sva/lds_skew_chk.sv
dv/unit/skew/tb.sv
dv/sva/lds_skew_lms_chk.sv
