rtl/lds_fsync_pkg.sv
rtl/lib/lds_delay_line.sv
rtl/lds_fsync_lane.sv
rtl/lds_fsync_chain_head.sv
rtl/lds_fsync_chain_body.sv
rtl/lds_fsync_hunt.sv
rtl/lds_fsync_check.sv
rtl/lds_fsync_state.sv
rtl/lds_fsync_cand.sv
rtl/lds_fsync.sv
rtl/lds_foe_angle.sv
rtl/lds_foe_lane.sv
rtl/lds_foe_nco.sv
rtl/lds_foe_product.sv
rtl/lds_foe_weight.sv
rtl/lds_foe_window.sv
rtl/lds_foe_update.sv
rtl/lds_foe.sv
