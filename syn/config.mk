# OpenROAD flow settings for rfl_top and its units on ASAP7

# Design to build: top (the default) or a unit of rtl/, such as chest or pdcch.
# UNIT_MODULE and UNIT_FILES name a sub-module and its file list instead, and
# UNIT_PARAMS its parameters as the parent sets them (OP_W 17 ACC_W 36).
UNIT ?= top

# Project root, found from this file so the flow can run from any folder
RFL_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

# Unit module and file list
ifeq ($(UNIT),top)
  UNIT_MODULE ?= rfl_top
  UNIT_FILES  ?= rtl/rfl_top.f
else ifeq ($(UNIT),pdcch)
  UNIT_MODULE ?= rfl_chest_pdcch
  UNIT_FILES  ?= rtl/chest/rfl_chest_pdcch.f
else ifeq ($(UNIT),cstream)
  UNIT_MODULE ?= rfl_buffers_cstream
  UNIT_FILES  ?= rtl/buffers/rfl_buffers_cstream.f
else
  UNIT_MODULE ?= rfl_$(UNIT)
  UNIT_FILES  ?= rtl/$(UNIT)/rfl_$(UNIT).f
endif

export PLATFORM    = asap7
export DESIGN_NAME = $(UNIT_MODULE)
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)

# Sources: the file list plus the macro tiling of the RAM wrappers
export VERILOG_FILES = $(addprefix $(RFL_ROOT)/,$(shell grep -v '^\s*\#' $(RFL_ROOT)/$(UNIT_FILES))) \
                       $(RFL_ROOT)/syn/rtl/rfl_ram_sp_macros.v \
                       $(RFL_ROOT)/syn/rtl/rfl_ram_1r1w_macros.v
export VERILOG_INCLUDE_DIRS = $(RFL_ROOT)/rtl/include
export VERILOG_DEFINES      = -D RFL_ASAP7_MACROS
export SDC_FILE             = $(RFL_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Keep every unit a module of its own in the top, so that the cells of each
# unit can be counted. The names are those the slang front end gives each
# instance. A unit on its own keeps its larger sub-modules too, but for the
# PDCCH estimator, whose hierarchical synthesis crashes Yosys.
TOP_UNITS = control ingress symbol_timing fft buffers seqgen chest chest_pdcch \
            equalizer pss_search ssb_detect tracking
ifeq ($(UNIT_MODULE),rfl_top)
  export SYNTH_KEEP_MODULES = $(foreach u,$(TOP_UNITS),rfl_$(u)$$rfl_top.u_$(u)) \
                              rfl_buffers_cstream$$rfl_top.u_cstream
else ifeq ($(UNIT_MODULE),rfl_chest_pdcch)
  export SYNTH_HIERARCHICAL ?= 0
else
  export SYNTH_HIERARCHICAL ?= 1
endif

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

# Floorplan and placement of a unit
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# Time each corner on its own after routing
export POST_FINAL_REPORT_TCL = $(RFL_ROOT)/syn/corner_slack.tcl
