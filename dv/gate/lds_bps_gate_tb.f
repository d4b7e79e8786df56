+define+LDS_LANES=8
rtl/lds_pkg.sv
rtl/lib/asap7/fakeregfile_32x46.sv
rtl/lib/asap7/fakeregfile_64x64.sv
rtl/lib/asap7/fakeregfile_128x64.sv
dv/gate/lds_gate_check.sv
dv/gate/lds_bps_gate_tb.sv
