rtl/lds_pkg.sv
rtl/lib/lds_sincos_table_pkg.sv
rtl/lib/lds_sincos.sv
rtl/lib/lds_pilot_gen.sv
-f rtl/xpose.f
-f rtl/front.f
-f rtl/regs.f
-f rtl/pll.f
-f rtl/bps.f
-f rtl/back.f
rtl/lds_top.sv
