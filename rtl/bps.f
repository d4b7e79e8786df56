rtl/lds_bps_pkg.sv
rtl/lds_bps_lane.sv
rtl/lds_bps.sv
