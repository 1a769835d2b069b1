# OpenROAD flow configuration for Caddis-LL on ASAP7, for the whole design or one unit

CLL_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME ?= cll_link
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# Sources. CLL_DEFINES and CLL_TOP_PARAMS select a reduced build.
export VERILOG_FILES = $(sort $(wildcard $(CLL_HOME)/rtl/*.sv))
export VERILOG_INCLUDE_DIRS = $(CLL_HOME)/rtl
export VERILOG_DEFINES = -D CLL_RAM_MACROS $(CLL_DEFINES)
export VERILOG_TOP_PARAMS = $(CLL_TOP_PARAMS)
export SDC_FILE = $(CLL_HOME)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
# The lane FIFOs are flops by design, and the transmit adapter's hold 4,112
# bits each, so the flow is allowed to keep arrays past the platform's 4,096
# bits in flops. Arrays that should be RAM go through the wrappers.
export SYNTH_MEMORY_MAX_BITS = 32768

# The whole design keeps its units, and anything above the platform's keep
# size, as separate modules. Flat, ABC gets the whole design as one network and
# does not finish in an hour. Units alone are synthesized flat.
ifeq ($(DESIGN_NAME),cll_link)
export SYNTH_HIERARCHICAL = 1
endif

# RAM macros the wrappers in rtl/cll_ram_macro_* may pick
CLL_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(CLL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CLL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# The macros have a single corner model, used at both corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2
