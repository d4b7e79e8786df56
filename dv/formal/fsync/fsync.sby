# unbounded proof of the sync state machine with the head check result left free
[options]
mode prove

[engines]
abc pdr

[script]
read_slang lds_pkg.sv lds_fsync_state.sv lds_fsync_formal.sv --top lds_fsync_formal
prep -top lds_fsync_formal
async2sync

[files]
../../../rtl/lds_pkg.sv
../../../rtl/lds_fsync_state.sv
lds_fsync_formal.sv
