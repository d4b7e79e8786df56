`verilator_config
// Each lane instance otherwise gets its own copy of the lane code, because the inlined function
// temporaries are numbered per instance and the copies cannot be merged. As blocks of their own the
// lanes are compiled once. lds_pll_lane stays flat, since lds_pll_chk reads a signal inside it.
hier_block -module "lds_bps_lane"
hier_block -module "lds_slip_lane"
