+define+LDS_LANES=8
rtl/lds_pkg.sv
rtl/lds_regs_pkg.sv
dv/gate/lds_gate_check.sv
dv/gate/lds_mon_gate_tb.sv
