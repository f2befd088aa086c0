# OpenROAD flow settings for rfl_top on ASAP7

export PLATFORM    = asap7
export DESIGN_NAME = rfl_top

# Project root, found from this file so the flow can run from any folder
RFL_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

# Sources: the top file list plus the macro tiling of the RAM wrappers
export VERILOG_FILES = $(addprefix $(RFL_ROOT)/,$(shell grep -v '^\s*\#' $(RFL_ROOT)/rtl/rfl_top.f)) \
                       $(RFL_ROOT)/syn/rtl/rfl_ram_sp_macros.v \
                       $(RFL_ROOT)/syn/rtl/rfl_ram_1r1w_macros.v
export VERILOG_INCLUDE_DIRS = $(RFL_ROOT)/rtl/include
export VERILOG_DEFINES      = -D RFL_ASAP7_MACROS
export SDC_FILE             = $(RFL_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Every RAM macro of the platform, so that the wrappers may pick any of them
FAKE_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
              fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 \
              fakeram7_64x28 fakeram_256x128 fakeram_256x64 fakeram_32x46 \
              fakeram_512x8 fakeram_64x20 fakeram_64x22 \
              fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(FAKE_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(FAKE_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for synthesis, both corners for the later stages
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Map adders with Yosys's own carry logic, not the platform's full-adder cells
export ADDER_MAP_FILE =

# The wrappers size their macros with this halo, so keep the two in step
export MACRO_PLACE_HALO = 2 2
