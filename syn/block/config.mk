LDS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
include $(LDS_ROOT)/syn/common.mk

# run_synth.sh names the run, its top module, its file list and the modules it takes as abstracts
export DESIGN_NAME = $(LDS_MODULE)
export DESIGN_NICKNAME = $(LDS_RUN)

# an abstracted module is left out of the sources, so that slang takes it from its Liberty view.
# blackboxing it instead hands yosys the localparams of its body as cell parameters.
export VERILOG_FILES = $(filter-out $(foreach module,$(LDS_ABSTRACTS),%/$(module).sv), \
    $(call lds_files,$(LDS_LIST)))
export VERILOG_DEFINES = $(call lds_defines,$(LDS_LIST)) -D LDS_ASAP7_MACROS

export ADDITIONAL_LEFS = $(call lds_macro_lefs,$(LDS_MACROS)) \
    $(foreach module,$(LDS_ABSTRACTS),$(LDS_ABSTRACT_DIR)/$(module).lef)
export ADDITIONAL_LIBS = $(call lds_macro_libs,$(LDS_MACROS)) \
    $(foreach module,$(LDS_ABSTRACTS),$(LDS_ABSTRACT_DIR)/$(module).lib)

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.55

# Hold repair after clock tree synthesis runs from syn/cts_repair.tcl, which first reads
# syn/constraints.sdc again with every port delay referred to the clock pin of the block's
# earliest flop.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(LDS_ROOT)/syn/cts_repair.tcl

# layout settings of single runs

# The bank port flops drive the macro data pins with no logic between, and the macros ask for
# 50 ps of hold at both corners. Repaired to zero margin on placement parasitics, the routed
# lds_xpose_out_bank missed hold by 6.1 ps and lds_bps_lane by 16.6 ps at the fast corner, so the
# runs with macros repair with 20 ps.
ifneq ($(filter $(LDS_RUN),lane_bps lane_xpose_in lane_xpose_out xpose_in xpose_out),)
export HOLD_SLACK_MARGIN = 20
endif

# With a halo of 2 um detailed placement found no legal site for 40 cells among the 32 bank
# macros of lds_xpose_in, and with 6 um at 30% the detailed router passed 17.8 GB. A halo of
# 4 um still leaves 4 um of rows between two macros, and 45% shrinks the rows that the router
# must hold to about half. The rail vias are thinned for the same reason (syn/pdn.tcl).
# lds_xpose_out holds the same 32 bank macros.
ifneq ($(filter $(LDS_RUN),xpose_in xpose_out),)
export MACRO_PLACE_HALO = 4 4
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.45
export PDN_TCL = $(LDS_ROOT)/syn/pdn.tcl
endif

# The memory of the detailed router grows with the core area, not only with the cell count. For
# lds_slip it passed 11.5 GB in the first pass at 30% and at 50%, and a square die at 57% no
# longer holds the 4,107 pins. A core three times as tall as it is wide has 15% more edge than
# a square of the same area, which holds the pins at 60%.
ifeq ($(LDS_RUN),slip)
export CORE_UTILIZATION = 60
export CORE_ASPECT_RATIO = 3
export PLACE_DENSITY = 0.72
export PDN_TCL = $(LDS_ROOT)/syn/pdn.tcl
endif

# lds_pll places its 16 lanes, the seed block, the estimator, the six pilot pairs and the two
# head angles as routed blocks, which hold about 95% of its instance area. At 30% two thirds of
# the die would be empty rows, which the detailed router holds in memory, so the parent is packed
# to 55%. A halo of 4 um leaves a channel of 8 um between two blocks for the pins on their edges.
ifeq ($(LDS_RUN),pll)
export CORE_UTILIZATION = 55
export MACRO_PLACE_HALO = 4 4
endif

# A block that a parent run places as a macro routes on M2 to M5 and brings its power up on M5,
# so that the parent can cross it on M6 and M7 (syn/pdn_block.tcl). Its abstract holds timing
# models at both corners.
ifeq ($(LDS_MACRO),1)
export MAX_ROUTING_LAYER = M5
export PDN_TCL = $(LDS_ROOT)/syn/pdn_block.tcl
endif

# a parent times each routed child with the model of the same corner
ifeq ($(LDS_PARENT),1)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(call lds_macro_libs,$(LDS_MACROS)) \
    $(foreach module,$(LDS_ABSTRACTS),$(LDS_ABSTRACT_DIR)/$(module)_BC.lib)
export PDN_TCL = $(LDS_ROOT)/syn/pdn_parent.tcl
endif
