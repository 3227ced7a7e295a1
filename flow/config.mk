# Layout of one unit on ASAP7, chosen by UNIT (make pnr UNIT=br_ftq)

FLOW_CONFIG_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(FLOW_CONFIG_DIR)/..)

ifeq ($(UNIT),)
$(error UNIT is not set)
endif
ifeq ($(PNR_NETLIST),)
$(error PNR_NETLIST names no synthesized netlist)
endif

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES = $(PNR_NETLIST)
export SDC_FILE = $(FLOW_CONFIG_DIR)/constraint.sdc

# Macros of the RAM wrapper, one for each simulation model
PNR_MACROS := $(sort $(filter fakeram%,$(notdir $(basename $(shell cat $(REPO_DIR)/rtl/models.f)))))
export ADDITIONAL_LEFS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# Units with macros get a lower figure, because the macro area counts
# towards it and the channels between macros need room for the router.
PNR_UTILIZATION_br_npc = 35
PNR_UTILIZATION_br_tage = 35
PNR_UTILIZATION_br_ind = 35
PNR_UTILIZATION_br_icache = 35
PNR_UTILIZATION_br_uoc = 35
# br_port has about 720 port bits around 110 um2 of cells, so its die is
# sized for the pins, two tracks apart on every edge.
PNR_UTILIZATION_br_port = 20
export CORE_UTILIZATION = $(or $(PNR_UTILIZATION_$(UNIT)),50)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# The reset is timed from the clock tree on
export PRE_CTS_TCL = $(FLOW_CONFIG_DIR)/reset_timing.tcl

# Sign-off figures for the report script
export POST_FINAL_REPORT_TCL = $(FLOW_CONFIG_DIR)/signoff.tcl
