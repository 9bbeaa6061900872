# OpenROAD flow configuration for ASAP7
# DESIGN_NAME is ntv_top or one unit; NTV_SOURCES lists its .f files and extra sources
export PLATFORM = asap7
export DESIGN_NAME ?= ntv_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Sources
NTV_SOURCES ?= rtl/ntv_top.f
export VERILOG_FILES := $(shell $(NTV_ROOT)/syn/flist.sh $(NTV_ROOT) $(NTV_SOURCES))
export SDC_FILE = $(NTV_ROOT)/syn/constraint.sdc

# A unit is synthesized with its interface ports flattened into plain ports
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memories and macros
export SYNTH_MEMORY_MAX_BITS = 4096
export SYNTH_MOCK_LARGE_MEMORIES ?= 0
export NTV_MACROS ?= fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_256x256 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(NTV_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(NTV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export NUM_CORES ?= $(shell nproc)
