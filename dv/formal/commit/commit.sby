[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang -DLDS_LANES=8 lds_pkg.sv lds_regs_pkg.sv lds_regs.sv lds_regs_formal.sv --top lds_regs_formal
prep -top lds_regs_formal

[files]
../../../rtl/lds_pkg.sv
../../../rtl/lds_regs_pkg.sv
../../../rtl/lds_regs.sv
lds_regs_formal.sv
