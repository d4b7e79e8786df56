rtl/lds_back_pkg.sv
rtl/lds_skew_fir.sv
rtl/lds_skew_lms.sv
rtl/lds_skew.sv
