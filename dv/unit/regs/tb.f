+define+LDS_LANES=8
rtl/lds_pkg.sv
rtl/lds_regs_pkg.sv
rtl/lds_regs.sv
rtl/lds_mon.sv
dv/sva/lds_regs_chk.sv
dv/unit/regs/tb.sv
