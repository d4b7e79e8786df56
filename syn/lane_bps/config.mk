LDS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
include $(LDS_ROOT)/syn/common.mk

export DESIGN_NAME = lds_bps_lane
export DESIGN_NICKNAME = lane_bps

export VERILOG_FILES = $(addprefix $(LDS_ROOT)/, \
    rtl/lds_pkg.sv \
    rtl/lds_bps_pkg.sv \
    rtl/lib/lds_ram_pkg.sv \
    rtl/lib/lds_ram_1r1w.sv \
    rtl/lds_bps_lane.sv)
export VERILOG_DEFINES = -D LDS_ASAP7_MACROS

# the 48 x 192 window takes three fakeregfile_64x64
export ADDITIONAL_LEFS = $(call lds_macro_lefs,fakeregfile_64x64)
export ADDITIONAL_LIBS = $(call lds_macro_libs,fakeregfile_64x64)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
