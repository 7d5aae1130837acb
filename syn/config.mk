# reduced-size layout on ASAP7 from a synthesized netlist, one unit top (or lme_top) a run
# PNR_TOP and PNR_NETLIST come from the caller
SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)
export PLATFORM = asap7

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(SYN_DIR)/lme_top.sdc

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

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# insertion delay of the clock tree, read into the constraints' table of port clocks
export POST_CTS_TCL = $(SYN_DIR)/cts_latency.tcl

# hold is repaired to a margin, because the parasitics of global routing read faster than the
# extracted ones after detailed routing (lme_regs missed by 0.32 ps at BC without it, the futures
# build by 1.06 ps at BC with 10 ps, and lme_match's own final timing by 1.04 ps at WC with 20 ps)
export HOLD_SLACK_MARGIN ?= 35
# slew and capacitance are repaired with a margin for the same reason (the equities build kept
# nine hold buffers up to 33 ps over the slew limit after detailed routing with none)
export SLEW_MARGIN ?= 20
export CAP_MARGIN ?= 20
# with a higher cap on the hold buffers (lme_freelist stopped at 20% with 2,665 ends short)
# before clock-tree synthesis the constraints are read again as for a propagated clock
export PRE_CTS_TCL = $(SYN_DIR)/cts_constraints.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/hold_buffers.tcl

# lme_top at reduced size still holds some 634,000 cells, so the placer runs without its
# timing- and routability-driven passes, and the flow skips the last setup repair pass;
# none of these changes a constraint or a check, and the repairs after placement,
# clock-tree synthesis and global routing still run
ifeq ($(PNR_TOP),lme_top)
export GPL_TIMING_DRIVEN ?= 0
export GPL_ROUTABILITY_DRIVEN ?= 0
export SKIP_LAST_GASP ?= 1
endif
