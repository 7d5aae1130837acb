# reduced-size layout of lme_top on ASAP7, run by the stock OpenROAD flow from the synthesized netlist
LME_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME = lme_top
export DESIGN_NICKNAME = lme_top
export PLATFORM = asap7

export SYNTH_NETLIST_FILES ?= $(LME_ROOT)/build/pnr/lme_top.v
export SDC_FILE = $(LME_ROOT)/syn/lme_top.sdc

# memory macros of the RAM wrappers
export ADDITIONAL_LEFS = $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram7_*.lef) $(wildcard $(PLATFORM_DIR)/lef/fakeregfile_*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram7_*.lib) $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeregfile_*.lib))
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
