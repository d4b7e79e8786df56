+define+LDS_LANES=4
+define+LDS_SLIP_CMD_GROUP=2
rtl/lds_pkg.sv
rtl/lds_slip_pkg.sv
rtl/lds_slip_lane.sv
rtl/lds_slip.sv
dv/sva/lds_slip_chk.sv
dv/unit/slip/tb.sv
