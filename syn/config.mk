# OpenROAD flow configuration, ASAP7, 480 MHz

export DESIGN_NAME = bsp_ep
export DESIGN_NICKNAME ?= bsp_ep
export PLATFORM = asap7

export SYNTH_HDL_FRONTEND = slang
BSP_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))/..)
BSP_FILE_LIST ?= $(BSP_ROOT)/rtl/bsp_ep.f
export VERILOG_FILES = $(shell sed -e '/^+incdir/d' -e 's|$${BSP_ROOT}|$(BSP_ROOT)|' $(BSP_FILE_LIST))
export VERILOG_INCLUDE_DIRS = $(BSP_ROOT)/rtl/include
export VERILOG_DEFINES = -D BSP_ASAP7_MACROS $(BSP_SIZE_DEFINE)
export SDC_FILE = $(BSP_ROOT)/syn/constraints.sdc

export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL ?= 1
export ADDER_MAP_FILE :=
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros the RAM wrappers map to
MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 \
         fakeram7_2048x39 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
