# proof of the de-rotation phase accumulator at LANES = 4 by 6-step induction
[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -DLDS_LANES=4 lds_pkg.sv lds_foe_nco.sv lds_foe_nco_chk.sv lds_nco_formal.sv --top lds_nco_formal
prep -top lds_nco_formal
async2sync

[files]
../../../rtl/lds_pkg.sv
../../../rtl/lds_foe_nco.sv
../../sva/lds_foe_nco_chk.sv
lds_nco_formal.sv
