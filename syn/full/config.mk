LDS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
include $(LDS_ROOT)/syn/common.mk

export DESIGN_NAME = lds_top
export DESIGN_NICKNAME = full

export VERILOG_FILES = $(call lds_files,rtl/lds.f)
export VERILOG_DEFINES = $(call lds_defines,rtl/lds.f) -D LDS_ASAP7_MACROS

export ADDITIONAL_LEFS = $(call lds_macro_lefs,$(LDS_MACROS))
export ADDITIONAL_LIBS = $(call lds_macro_libs,$(LDS_MACROS))

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.55
