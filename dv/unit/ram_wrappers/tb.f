+define+LDS_ASAP7_MACROS
rtl/lib/asap7/fakeram7_256x32.sv
rtl/lib/asap7/fakeram7_2048x39.sv
rtl/lib/asap7/fakeram7_64x256.sv
rtl/lib/asap7/fakeram7_256x256.sv
rtl/lib/asap7/fakeram_256x64.sv
rtl/lib/asap7/fakeram_256x128.sv
rtl/lib/asap7/fakeram_512x8.sv
rtl/lib/asap7/fakeregfile_32x46.sv
rtl/lib/asap7/fakeregfile_64x64.sv
rtl/lib/asap7/fakeregfile_128x64.sv
rtl/lib/lds_ram_pkg.sv
rtl/lib/lds_ram_sp.sv
rtl/lib/lds_ram_1r1w.sv
dv/unit/ram_wrappers/tb.sv
