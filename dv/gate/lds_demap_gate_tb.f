+define+LDS_LANES=8
rtl/lds_pkg.sv
dv/gate/lds_gate_check.sv
dv/gate/lds_demap_gate_tb.sv
