+define+LDS_LANES=8
rtl/lds_pkg.sv
rtl/lds_pll_pkg.sv
dv/gate/lds_gate_check.sv
dv/gate/lds_headphase_angle_gate_tb.sv
