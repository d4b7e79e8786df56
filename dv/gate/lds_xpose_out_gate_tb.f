+define+LDS_LANES=8
rtl/lds_pkg.sv
rtl/lib/asap7/fakeram_256x64.sv
rtl/lib/asap7/fakeram_256x128.sv
dv/gate/lds_gate_check.sv
dv/gate/lds_xpose_out_gate_tb.sv
