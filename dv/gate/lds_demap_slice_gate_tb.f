+define+LDS_LANES=8
+define+LDS_DEMAP_SLOTS=1
rtl/lds_pkg.sv
rtl/lds_back_pkg.sv
dv/gate/lds_gate_check.sv
dv/gate/lds_demap_slice_gate_tb.sv
