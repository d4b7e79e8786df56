source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(LDS_STAGE).odb $::env(LDS_STAGE).sdc

# the reset net has no buffers before placement, so only data pins are modelled
sta::set_recovery_removal_checks_enabled 0
set_clock_latency -source 0 [all_clocks]

write_timing_model -scene $::env(CORNER) -library_name $::env(DESIGN_NAME) \
  $::env(LDS_ABSTRACT_OUT)/$::env(DESIGN_NAME).lib

# pins have no shapes before placement, which is enough for a parent that stops at its floorplan
write_abstract_lef -bloat_occupied_layers $::env(LDS_ABSTRACT_OUT)/$::env(DESIGN_NAME).lef
