rtl/lds_bps_pkg.sv
rtl/lds_bps_lane.sv
rtl/lds_bps.sv
rtl/lds_slip_pkg.sv
rtl/lds_slip_lane.sv
rtl/lds_slip.sv
