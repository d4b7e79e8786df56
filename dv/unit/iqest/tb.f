+define+LDS_LANES=8
rtl/lds_pkg.sv
rtl/lib/lds_sincos_table_pkg.sv
rtl/lib/lds_sincos.sv
rtl/lds_pll_pkg.sv
rtl/lib/lds_cordic.sv
rtl/lds_headphase_lane.sv
rtl/lds_headphase_pair.sv
rtl/lds_headphase_angle.sv
rtl/lds_headphase.sv
rtl/lds_pll_lane.sv
rtl/lds_pll_seed.sv
rtl/lds_iqest.sv
rtl/lds_pll.sv
dv/unit/pll_lane/tb.sv
dv/sva/lds_pll_chk.sv
