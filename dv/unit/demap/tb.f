+define+LDS_LANES=8
+incdir+dv/tb
rtl/lds_pkg.sv
rtl/lib/lds_pilot_gen.sv
rtl/lds_back_pkg.sv
rtl/lds_recip.sv
rtl/lds_sum_tree.sv
rtl/lds_delay.sv
rtl/lds_demap_llr.sv
rtl/lds_demap_slice.sv
rtl/lds_demap_scale.sv
rtl/lds_demap_noise.sv
rtl/lds_demap.sv
dv/sva/lds_demap_chk.sv
dv/unit/demap/tb.sv
