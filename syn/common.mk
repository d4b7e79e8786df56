export PLATFORM = asap7

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# the slang frontend stops at 4,000 loop iterations per block, which the lane loops of
# lds_slip pass at LANES = 128
export SYNTH_SLANG_ARGS = --unroll-limit=100000

# yosys reads the sine table as a 512 x 12 rom, which maps to gates. raise the limit to
# exactly that size so that a larger behavioural array still stops the run.
export SYNTH_MEMORY_MAX_BITS = 6144

export SDC_FILE = $(LDS_ROOT)/syn/constraints.sdc

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# repository file lists
lds_words = $(if $(1),$(subst -f ,-f=,$(file <$(LDS_ROOT)/$(1))))
lds_files = $(foreach word,$(call lds_words,$(1)),$(if $(filter -f=%,$(word)),$(call lds_files,$(patsubst -f=%,%,$(word))),$(if $(filter +%,$(word)),,$(LDS_ROOT)/$(word))))
lds_defines = $(foreach word,$(call lds_words,$(1)),$(if $(filter -f=%,$(word)),$(call lds_defines,$(patsubst -f=%,%,$(word))),$(if $(filter +define+%,$(word)),-D $(patsubst +define+%,%,$(word)))))

# every macro the ram wrappers can pick
LDS_MACROS = fakeram7_256x32 fakeram7_2048x39 fakeram7_64x256 fakeram7_256x256 \
             fakeram_256x64 fakeram_256x128 fakeram_512x8 \
             fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
lds_macro_lefs = $(foreach macro,$(1),$(PLATFORM_DIR)/lef/$(macro).lef)
lds_macro_libs = $(foreach macro,$(1),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
