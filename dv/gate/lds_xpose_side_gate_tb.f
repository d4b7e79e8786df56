+define+LDS_LANES=8
rtl/lds_pkg.sv
dv/gate/lds_gate_check.sv
dv/gate/lds_xpose_side_gate_tb.sv
