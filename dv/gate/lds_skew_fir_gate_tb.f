+define+LDS_LANES=8
rtl/lds_pkg.sv
rtl/lds_back_pkg.sv
dv/gate/lds_gate_check.sv
dv/gate/lds_skew_fir_gate_tb.sv
