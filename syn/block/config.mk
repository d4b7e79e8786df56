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
