rtl/lds_back_pkg.sv
rtl/lds_skew_fir.sv
rtl/lds_skew_slice.sv
rtl/lds_skew_lms.sv
rtl/lds_skew.sv
rtl/lds_recip.sv
rtl/lds_delay.sv
rtl/lds_demap_llr.sv
rtl/lds_demap_slice.sv
rtl/lds_demap_scale.sv
rtl/lds_demap_noise.sv
rtl/lds_demap.sv
