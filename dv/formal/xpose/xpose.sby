# bounded model check of the transposer pair at LANES = 4, S_MAX = 8
# control: schedule, accept rules, ownership and symbol positions without data, 48 cycles
# data: the same with one free bit per symbol component, 38 cycles
[tasks]
control
data

[options]
mode bmc
control: depth 48
data: depth 38

[engines]
abc bmc3

[script]
control: read_slang -DLDS_LANES=4 -DLDS_S_MAX=8 -DLDS_FORMAL_DATA_BITS=0 lds_pkg.sv lds_barrel.sv lds_ram_pkg.sv lds_ram_sp.sv lds_xpose_bank.sv lds_xpose_in_bank.sv lds_xpose_out_bank.sv lds_xpose_banks.sv lds_sum_tree.sv lds_xpose_side.sv lds_xpose_in.sv lds_xpose_out.sv lds_xpose_chk.sv lds_tail_chk.sv lds_xpose_formal.sv --top lds_xpose_formal
data: read_slang -DLDS_LANES=4 -DLDS_S_MAX=8 -DLDS_FORMAL_DATA_BITS=1 lds_pkg.sv lds_barrel.sv lds_ram_pkg.sv lds_ram_sp.sv lds_xpose_bank.sv lds_xpose_in_bank.sv lds_xpose_out_bank.sv lds_xpose_banks.sv lds_sum_tree.sv lds_xpose_side.sv lds_xpose_in.sv lds_xpose_out.sv lds_xpose_chk.sv lds_tail_chk.sv lds_xpose_formal.sv --top lds_xpose_formal
prep -top lds_xpose_formal
memory_map
setundef -zero -init
opt -full
opt_clean

[files]
../../../rtl/lds_pkg.sv
../../../rtl/lib/lds_barrel.sv
../../../rtl/lib/lds_ram_pkg.sv
../../../rtl/lib/lds_ram_sp.sv
../../../rtl/lds_xpose_bank.sv
../../../rtl/lds_xpose_in_bank.sv
../../../rtl/lds_xpose_out_bank.sv
../../../rtl/lds_xpose_banks.sv
../../../rtl/lds_sum_tree.sv
../../../rtl/lds_xpose_side.sv
../../../rtl/lds_xpose_in.sv
../../../rtl/lds_xpose_out.sv
../../../dv/sva/lds_xpose_chk.sv
../../../dv/sva/lds_tail_chk.sv
lds_xpose_formal.sv
