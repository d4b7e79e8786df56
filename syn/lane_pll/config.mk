LDS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
include $(LDS_ROOT)/syn/common.mk

export DESIGN_NAME = lds_pll_lane
export DESIGN_NICKNAME = lane_pll

export VERILOG_FILES = $(addprefix $(LDS_ROOT)/, \
    rtl/lds_pkg.sv \
    rtl/lib/lds_sincos_table_pkg.sv \
    rtl/lib/lds_sincos.sv \
    rtl/lds_pll_pkg.sv \
    rtl/lds_pll_lane.sv)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
