rtl/lib/lds_barrel.sv
rtl/lib/lds_ram_pkg.sv
rtl/lib/lds_ram_sp.sv
rtl/lib/lds_ram_1r1w.sv
rtl/lds_xpose_bank.sv
rtl/lds_xpose_in_bank.sv
rtl/lds_xpose_out_bank.sv
rtl/lds_xpose_banks.sv
rtl/lds_sum_tree.sv
rtl/lds_xpose_side.sv
rtl/lds_xpose_in.sv
rtl/lds_xpose_out.sv
