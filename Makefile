# Brora-IFU build, lint and regression
SHELL := /bin/bash
BUILD ?= build
SEED ?= 1
PROG ?=
JOBS ?= $(shell nproc)
PYTHON ?= python3

include tools/tools.mk
include tools/synth.mk

RTL_F := rtl/br_ifu.f
MODELS_F := rtl/models.f
RTL_FILES := $(shell grep -v '^+' $(RTL_F))
MODEL_FILES := $(shell cat $(MODELS_F))
LINT_WAIVERS := lint/verilator.vlt

.PHONY: all lint lint-verilator lint-slang lint-crossings test programs coverage elab formal model synth ci mutants clean pnr pnr-report equiv gls gls-reset

all: lint test elab

# Lint every shipped file list
lint: lint-verilator lint-slang lint-crossings

lint-verilator:
	verilator --lint-only -Wall -Irtl $(LINT_WAIVERS) -f $(MODELS_F) -f $(RTL_F) --top-module br_ifu

lint-slang:
	slang -q -Irtl --top br_ifu $(MODEL_FILES) $(RTL_FILES)

# The layout constraints hold the crossing table of the microarchitecture document
lint-crossings:
	$(PYTHON) flow/crossings.py --check

# Regression: the whole list, or one program with PROG=name
ifeq ($(PROG),)
test: programs
	$(PYTHON) dv/run_suite.py --list dv/tests.list --known dv/known_issues.txt --jobs $(JOBS) --logdir $(BUILD)/logs
else
test: prog-$(PROG)
endif

# Unit testbench: dv/unit/NAME/tb.f with top tb_NAME
unit-%:
	$(SIM) $(SIM_FLAGS) -f dv/unit/$*/tb.f --top $(or $(TB_TOP),tb_$*) --seed $(SEED) $(PLUSARGS)

unit-itlb: TB_TOP = tb_br_itlb
unit-regs: TB_TOP = tb_br_regs

# Reference model self-test
ref-selftest:
	$(PYTHON) dv/ref/expand.py --selftest

# Decoder against generated vectors, with a knob set in DEC_KNOBS
DEC_KNOBS ?=
dec-vectors:
	@mkdir -p $(BUILD)/unit/dec
	$(PYTHON) dv/ref/gen_dec_vectors.py --seed $(SEED) --out $(BUILD)/unit/dec/vectors_$(SEED).txt
	$(MAKE) --no-print-directory unit-dec PLUSARGS="+vectors=$(BUILD)/unit/dec/vectors_$(SEED).txt +seed=$(SEED) $(DEC_KNOBS)"

# Decoder directed cases: CASE names a file written by dec_cases.py
dec-case:
	@mkdir -p $(BUILD)/unit/dec
	$(PYTHON) dv/unit/dec/dec_cases.py --out $(BUILD)/unit/dec/cases_$(CASE)
	$(MAKE) --no-print-directory unit-dec PLUSARGS="+vectors=$(BUILD)/unit/dec/cases_$(CASE)/$(CASE).txt +seed=$(SEED) \
	  $(if $(filter pd_%,$(CASE)),+pd_check=$$(awk '$$1=="$(CASE)"{print $$2}' $(BUILD)/unit/dec/cases_$(CASE)/targets.txt)) $(DEC_KNOBS)"

# Front-end squashes inside taken blocks, with the decoder often stalled
dec-squash:
	$(MAKE) --no-print-directory dec-case CASE=squash_taken DEC_KNOBS="+squash_rate=2 +ready_pct=20 +push_pct=90"

# Program build and top-level run
PROG_DEPS := $(wildcard dv/tests/cases/*.h dv/tests/cases/*.S dv/tests/cases/*.ld dv/ref/*.py)

$(BUILD)/tests/%/exp.txt: $(PROG_DEPS)
	$(PYTHON) dv/ref/build_prog.py $* --out $(BUILD)/tests/$*

# Program outputs are kept between runs
.SECONDARY:

# Every program at once, so that parallel runs never build one twice
programs:
	$(PYTHON) dv/ref/build_prog.py --all --tests-dir $(BUILD)/tests

prog-%: $(BUILD)/tests/%/exp.txt
	$(SIM) $(SIM_FLAGS) -f $(MODELS_F) -f $(RTL_F) -f dv/tb/tb.f --top tb_top --seed $(SEED) \
	  $(call SIM_RANDOM_INIT,br_ifu) +testdir=$(BUILD)/tests/$* +seed=$(SEED) $(PLUSARGS)

# Line and branch coverage of the RTL and the checkers' cover points over the
# programs, in Verilator. A failed run leaves its data out and fails the
# target after the report, unless dv/known_issues.txt lists it as cov_NAME and
# its only failures are the listed checks, which keeps its data.
COV_DIR := $(BUILD)/coverage
COV_PROGS ?= $(basename $(notdir $(filter-out dv/tests/cases/crt.S,$(wildcard dv/tests/cases/*.S))))
coverage: programs
	@mkdir -p $(COV_DIR)/obj
	verilator --binary --timing --assert -Wno-fatal --x-initial unique --coverage-line --coverage-user -DBR_COVERAGE \
	  --top-module tb_top -Mdir $(COV_DIR)/obj -o tb_cov -j $(JOBS) \
	  -f $(RTL_F) -f $(MODELS_F) -f dv/tb/tb.f >/dev/null
	@rm -f $(COV_DIR)/*.dat $(COV_DIR)/runs.txt
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix $(COV_DIR)/run-,$(COV_PROGS))
	verilator_coverage --write $(COV_DIR)/merged.cov $(COV_DIR)/*.dat
	verilator_coverage --write-info $(COV_DIR)/rtl.info $(COV_DIR)/merged.cov
	$(PYTHON) dv/coverage_report.py --info $(COV_DIR)/rtl.info --points $(COV_DIR)/merged.cov --plan doc/test_plan.rst \
	  --runs $(COV_DIR)/runs.txt --known dv/known_issues.txt

# One program's coverage run. A failed run is recorded with its log, and its
# data is left out unless the known issues excuse the failure. The report
# judges the log again and fails the target for a run they do not excuse.
$(COV_DIR)/run-%: FORCE
	@if $(COV_DIR)/obj/tb_cov +verilator+rand+reset+2 +verilator+seed+1 +verilator+coverage+file+$(COV_DIR)/$*.dat \
	    +testdir=$(BUILD)/tests/$* +seed=1 > $(COV_DIR)/$*.log 2>&1; then echo "cov_$* pass" >> $(COV_DIR)/runs.txt; \
	  else echo "cov_$* fail $(COV_DIR)/$*.log" >> $(COV_DIR)/runs.txt; \
	    if ! $(PYTHON) dv/run_suite.py --known dv/known_issues.txt --check-log cov_$* $(COV_DIR)/$*.log; then \
	      echo "run failed: $* ($(COV_DIR)/$*.log)"; rm -f $(COV_DIR)/$*.dat; fi; fi

# Synthesis reads the whole design
elab:
	@mkdir -p $(BUILD)
	set -o pipefail; $(ELAB) --top br_ifu $(ELAB_FLAGS) --ours lint/pdk_cells.v $(foreach f,$(MODEL_FILES),--ours $(f)) \
	  -I rtl $(RTL_FILES) 2>&1 | tee $(BUILD)/elab.log
	@if grep -q -e '$(ELAB_DENY)' $(BUILD)/elab.log; then \
	  echo "elab: a read can pass the end of an array (see $(BUILD)/elab.log)" >&2; exit 1; fi

# Every proof must end in PASS; sby exits non-zero otherwise. The proofs run
# side by side, FORMAL_JOBS at a time.
FORMAL_JOBS ?= 4
formal:
	@$(MAKE) --no-print-directory -j$(FORMAL_JOBS) $(addprefix proof/,$(wildcard formal/*/*.sby))

# One unit's proofs, e.g. make formal-sel
formal-%:
	@$(MAKE) --no-print-directory -j$(FORMAL_JOBS) $(addprefix proof/,$(wildcard formal/$*/*.sby))

proof/%.sby: FORCE
	@unit=$(notdir $(patsubst %/,%,$(dir $*))); n=$(notdir $*); echo "== $*.sby"; \
	  cd $(dir $*) && sby -f --prefix $(CURDIR)/$(BUILD)/formal/$${unit}_$$n $$n.sby

# Murphi model of probe, MSHR, fill and fence.i
model:
	@mkdir -p $(BUILD)/model
	rumur --deadlock-detection stuck --output $(BUILD)/model/probe.c model/icache_probe.m
	cc -O2 -mcx16 -o $(BUILD)/model/probe $(BUILD)/model/probe.c -lpthread
	$(BUILD)/model/probe

mutants:
	$(PYTHON) dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --joined dv/mutants/joined.txt --jobs $(JOBS)

# Layout, unit by unit, outside CI: make pnr UNIT=br_ftq, or make pnr for all.
# PNR_VARIANT keeps a second attempt beside the first, with its own PNR_SEED.
PNR_UNITS ?= br_regs br_crit br_port br_itlb br_ind br_pfe br_npc br_tage br_ftq br_icache br_sel br_uoc br_dec
UNIT ?=
PNR_CORES ?= 4
PNR_VARIANT ?= base
PNR_SEED ?=
PNR_ROOT = $(abspath $(BUILD))/pnr
PNR_DIR = $(PNR_ROOT)/$(UNIT)
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(UNIT)/$(PNR_VARIANT)
PNR_NETLIST = $(PNR_DIR)/synth/$(UNIT).v

ifeq ($(UNIT),)
pnr:
	-@for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr UNIT=$$unit; done
	$(MAKE) --no-print-directory pnr-report
else
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set" >&2; exit 1; }
	@test -x "$(PNR_EXE)" || { echo "pnr: no layout program" >&2; exit 1; }
	$(MAKE) --no-print-directory synth SYNTH_TOP=$(UNIT) SYNTH_SDC=flow/constraint.sdc \
	  SYNTH_DIR=$(PNR_DIR)/synth SYNTH_STAGES=$(PNR_DIR)/synth/stages SYNTH_THREADS=$(PNR_CORES)
	rm -rf $(foreach d,results logs reports objects,$(PNR_DIR)/$(d)/asap7/$(UNIT)/$(PNR_VARIANT))
	mkdir -p $(PNR_RESULTS)
	cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	cp flow/constraint.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/config.mk \
	  WORK_HOME=$(PNR_DIR) FLOW_VARIANT=$(PNR_VARIANT) UNIT=$(UNIT) PNR_NETLIST=$(PNR_NETLIST) \
	  NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$(PNR_EXE) $(PNR_FLOW_VARS) $(if $(PNR_SEED),OR_SEED=$(PNR_SEED) PNR_SEED=$(PNR_SEED)) \
	  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish
	$(PYTHON) flow/pnr_report.py --root $(PNR_ROOT) --variant $(PNR_VARIANT) $(UNIT)
endif

# Table of every unit's layout; a missing or unreadable report fails it
pnr-report:
	$(PYTHON) flow/pnr_report.py --root $(PNR_ROOT) --variant $(PNR_VARIANT) $(if $(UNIT),$(UNIT),$(PNR_UNITS))

# Each routed unit against its RTL, after make pnr (UNIT=name, or every unit)
EQUIV_BUDGET ?= 1800
EQUIV_DIR = $(PNR_DIR)/equiv/$(PNR_VARIANT)

ifeq ($(UNIT),)
equiv:
	@failed=""; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory equiv UNIT=$$unit || failed="$$failed $$unit"; done; \
	test -z "$$failed" || { echo "equiv: not proved:$$failed" >&2; exit 1; }
else
equiv:
	@test -s $(PNR_RESULTS)/6_final.v || { echo "equiv: no routed netlist of $(UNIT), run make pnr first" >&2; exit 1; }
	$(EQUIV) $(UNIT) $(RTL_F) $(PNR_RESULTS)/6_final.v $(PNR_DIR)/synth/stages $(EQUIV_DIR) $(EQUIV_BUDGET) \
	  $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)
endif

# Gate-level runs of the netlist of make synth, four-state from X: reset
# alone, then one program (make gls PROG=straight_rvc).
GLS_NETLIST ?= $(SYNTH_DIR)/br_ifu.v
GLS_DIR = $(BUILD)/gls
GLS_PROG = $(or $(PROG),straight_rvc)
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS = $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v

$(GLS_DIR)/br_ifu_gates.v: $(GLS_NETLIST)
	@mkdir -p $(GLS_DIR)
	sed 's/^module br_ifu(/module br_ifu_gates(/' $< > $@
	@grep -q '^module br_ifu_gates(' $@ || { echo "gls: no module br_ifu in $<" >&2; exit 1; }

gls-reset:
	@test -s $(GLS_NETLIST) || { echo "gls: no netlist $(GLS_NETLIST), run make synth first" >&2; exit 1; }
	$(SIM) $(SIM_FLAGS) $(SIM_GATE_FLAGS) +incdir+rtl -f $(MODELS_F) $(GLS_CELLS) $(GLS_NETLIST) \
	  dv/gls/tb_reset_x.sv --top tb_reset_x --seed $(SEED)

gls: gls-reset $(GLS_DIR)/br_ifu_gates.v $(BUILD)/tests/$(GLS_PROG)/exp.txt
	$(SIM) $(SIM_FLAGS) $(SIM_GATE_FLAGS) -f $(MODELS_F) $(GLS_CELLS) $(GLS_DIR)/br_ifu_gates.v -f dv/gls/tb.f \
	  --top tb_top --seed $(SEED) +testdir=$(BUILD)/tests/$(GLS_PROG) +seed=$(SEED) $(PLUSARGS)

ci: lint test elab formal coverage mutants

clean:
	rm -rf $(BUILD)

FORCE:
