rtl/lds_regs_pkg.sv
rtl/lds_regs.sv
rtl/lds_mon.sv
