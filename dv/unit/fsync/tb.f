+define+LDS_LANES=8
rtl/lds_pkg.sv
rtl/lib/lds_sincos_table_pkg.sv
rtl/lib/lds_sincos.sv
rtl/lds_fsync_pkg.sv
rtl/lib/lds_ram_pkg.sv
rtl/lib/lds_ram_1r1w.sv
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
dv/sva/lds_fsync_chk.sv
dv/sva/lds_foe_nco_chk.sv
dv/sva/lds_foe_chk.sv
dv/unit/fsync/tb.sv
