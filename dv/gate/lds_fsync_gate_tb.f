+define+LDS_LANES=8
rtl/lds_pkg.sv
rtl/lib/asap7/fakeregfile_64x64.sv
dv/gate/lds_gate_check.sv
dv/gate/lds_fsync_gate_tb.sv
