# Tool commands for the Makefile. Every call of the simulator, synthesis,
# the router and the equivalence checker goes through these variables.

# Simulator: compile and run in one step
SIM ?= poppy sim
SIM_FLAGS ?= --timescale 1ns/1ps
# Random initial state of the design under test
SIM_RANDOM_INIT = --two-state=random:$(SEED) --two-state-module $(1)

# Elaboration check: no latch, loop, undriven or multiply driven net
ELAB ?= gatesyn lint
ELAB_FLAGS ?= --rules chip --no-latches --empty-blackboxes --blackbox br_clock_gate
# Its warnings that fail the check: a read that can pass the end of an array
ELAB_DENY ?= SV-276

# Synthesis and storage count
SYNTH ?= gatesyn

# Layout program run by the flow as its OPENROAD_EXE
PNR_EXE ?= $(shell command -v laypnr)
# Its hooks in the flow: the virtual clock of the port delays follows the
# unit's clock tree until the final report, from global routing on in a mode
# for each corner
PNR_FLOW_VARS ?= PRE_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_follow.tcl \
  PRE_GLOBAL_ROUTE_TCL=$(CURDIR)/tools/pnr_follow_corners.tcl \
  PRE_FINAL_REPORT_TCL=$(CURDIR)/tools/pnr_follow_stop.tcl

# Equivalence of a routed netlist with its RTL
EQUIV ?= bash tools/eqcheck.sh

# Gate-level runs: cell models without their timing paths and checks
SIM_GATE_FLAGS ?= -nospecify
