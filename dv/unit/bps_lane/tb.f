+define+LDS_LANES=2
+define+LDS_BPS_CMD_GROUP=1
rtl/lds_pkg.sv
rtl/lib/lds_ram_pkg.sv
rtl/lib/lds_ram_1r1w.sv
-f rtl/bps.f
dv/sva/lds_bps_chk.sv
dv/unit/bps_lane/tb.sv
