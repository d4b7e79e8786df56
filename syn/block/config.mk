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
# syn/constraints.sdc again with every port delay referred to the earliest flop of the run.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(LDS_ROOT)/syn/cts_repair.tcl

# layout settings of single runs

# The bank port flops drive the macro data pins with no logic between, and the macros ask for
# 50 ps of hold at both corners. Repaired to zero margin on placement parasitics, the routed
# lds_xpose_out_bank missed hold by 6.1 ps and lds_bps_lane by 16.6 ps at the fast corner, so the
# runs with macros repair with 20 ps. lds_fsync drives the data pins of its 39 register-file
# macros the same way, the filter blocks of lds_skew ask for up to 87 ps of hold at in_valid and
# 151 ps at rst_n at the slow corner behind their own clock and reset trees, and the flops of
# lds_foe and lds_bps drive the data pins of their blocks, so these parents repair with the same
# margin.
ifneq ($(filter $(LDS_RUN),lane_bps lane_xpose_in lane_xpose_out xpose_in xpose_out fsync foe skew bps),)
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

# lds_foe places 15 routed blocks besides its 8 lanes, and their empty rows would make up most of
# its core. The small arithmetic blocks are placed at 50%, which they route on M2 to M5.
ifneq ($(filter $(LDS_RUN),foe_product foe_weight foe_update),)
export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.62
endif

# The 23 blocks of lds_foe make up most of its area beside about 32,000 cells of its own, so its
# core is placed at 50%.
# With a halo of 2 um the macro placer left a strip of rows 1.1 um tall between two blocks, which
# no M6 stripe crosses, and the grid could not join its rails (PDN-0179). A halo of 5 um leaves
# at least 6 um of rows between blocks, more than the M6 pitch of 5.4 um.
ifeq ($(LDS_RUN),foe)
export CORE_UTILIZATION = 50
export MACRO_PLACE_HALO = 5 5
endif

# lds_demap is laid out around slices of one slot (LDS_DEMAP_SLOTS), eight at LANES = 8. A slice
# of four slots has about 115,000 cells, far more than the detailed router can hold here, and
# one slot keeps the whole LLR and EVM datapath of a slot. make synth keeps the slices of four.
# The parent places all eight, so each slice is kept compact at 35%. On the four routing layers
# of a block that is still below the load per layer of lds_slip at 60% on six. The router's
# memory grows with the area of rows, so the parent is packed densely around the slices for its
# own 5,100 um2 of cells. At 75% detailed placement found no legal site for the buffers of the
# repair after global routing, and at 65% with a halo of 2 um for 24 of the 2,165 hold buffers
# of the repair after clock tree synthesis. A halo of 5 um keeps at least 10 um of rows between
# two slices, and with it the parent passed clock tree synthesis and global routing.
ifneq ($(filter $(LDS_RUN),lane_demap demap),)
ifneq ($(filter 1,$(LDS_MACRO) $(LDS_PARENT)),)
export VERILOG_DEFINES += -D LDS_DEMAP_SLOTS=1
ifeq ($(LDS_RUN),lane_demap)
export CORE_UTILIZATION = 35
endif
ifeq ($(LDS_RUN),demap)
export CORE_UTILIZATION = 65
export MACRO_PLACE_HALO = 5 5
endif
endif
endif

# The candidate chains of the hunt are shift registers of enabled flops with an adder every few
# stages, and their wires stay short, so they take a denser core to keep the core area, and with
# it the memory of the detailed router, small.
ifneq ($(filter $(LDS_RUN),fsync_chain_head fsync_chain_body),)
export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.65
endif

# lds_fsync places 8 lane, 16 chain and 2 check blocks and the 39 register-file macros of the
# hunt delay lines. A block counts with its whole footprint in the utilization, so the core takes
# the settings of the transposer parents.
ifeq ($(LDS_RUN),fsync)
export MACRO_PLACE_HALO = 4 4
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.45
endif

# lds_pll places its 16 lanes, the seed block, the estimator, the six pilot pairs and the two
# head angles as routed blocks, which hold about 95% of its instance area. At 30% two thirds of
# the die would be empty rows, which the detailed router holds in memory, so the parent is packed
# to 55%. A halo of 4 um leaves a channel of 8 um between two blocks for the pins on their edges.
ifeq ($(LDS_RUN),pll)
export CORE_UTILIZATION = 55
export MACRO_PLACE_HALO = 4 4
endif

# A block that a parent run places as a macro routes on M2 to M5 and has its power pins on M5
# (syn/pdn_block.tcl), so that the parent can cross it on M6 and M7. Its abstract holds timing
# models at both corners.
ifeq ($(LDS_MACRO),1)
export MAX_ROUTING_LAYER = M5
export PDN_TCL = $(LDS_ROOT)/syn/pdn_block.tcl
endif

# On M2 to M5 global routing of lds_xpose_out_bank overflowed at the pins of its four macros, so
# this block routes on M2 to M6 with its power pins on M6, and its parent crosses it on M7.
ifeq ($(LDS_MACRO)$(LDS_RUN),1lane_xpose_out)
export MAX_ROUTING_LAYER = M6
export PDN_TCL = $(LDS_ROOT)/syn/pdn.tcl
endif

# The 8 bank and 8 side table blocks take nearly all of the instance area of lds_xpose_out. The
# macro placer had not placed them after 30 minutes, so they sit on a regular grid
# (syn/macro_grid.tcl). At 45% the channels between them were 10 um wide, and global routing
# still had overflow after 14 of its extra iterations. 35% widens them to about 27 um.
ifeq ($(LDS_RUN),xpose_out)
export MACRO_PLACEMENT_TCL = $(LDS_ROOT)/syn/macro_grid.tcl
export CORE_UTILIZATION = 35
endif

# lds_bps_lane holds four register-file macros like the transposer bank, so as a block it also
# routes on M2 to M6. It is packed to 45% to keep the area of rows that the detailed router holds
# small, and the 16 lanes of lds_bps sit on a grid around about 6,000 cells of its own.
ifeq ($(LDS_MACRO)$(LDS_RUN),1lane_bps)
export MAX_ROUTING_LAYER = M6
export PDN_TCL = $(LDS_ROOT)/syn/pdn.tcl
export CORE_UTILIZATION = 45
endif
ifeq ($(LDS_RUN),bps)
export MACRO_PLACEMENT_TCL = $(LDS_ROOT)/syn/macro_grid.tcl
export CORE_UTILIZATION = 55
endif

# The 8 filter and 4 tap update blocks of lds_skew take about 125,700 um2 against 1,500 um2 of
# its own cells. The macro placer was still partitioning the flat netlist after 18 minutes, so
# the blocks are placed by syn/skew_macros.tcl around the own logic. At 60% the channels between
# the filter columns are 9 um wide for the pins on their edges, and 45% widens them to 23 um.
ifeq ($(LDS_RUN),skew)
export CORE_UTILIZATION = 45
export MACRO_PLACEMENT_TCL = $(LDS_ROOT)/syn/skew_macros.tcl
endif

# a parent times each routed child with the model of the same corner
ifeq ($(LDS_PARENT),1)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(call lds_macro_libs,$(LDS_MACROS)) \
    $(foreach module,$(LDS_ABSTRACTS),$(LDS_ABSTRACT_DIR)/$(module)_BC.lib)
export PDN_TCL = $(LDS_ROOT)/syn/pdn_parent.tcl
endif
