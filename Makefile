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

.PHONY: all lint lint-verilator lint-slang test programs coverage elab formal model synth ci mutants clean

all: lint test elab

# Lint every shipped file list
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall -Irtl $(LINT_WAIVERS) -f $(MODELS_F) -f $(RTL_F) --top-module br_ifu

lint-slang:
	slang -q -Irtl --top br_ifu $(MODEL_FILES) $(RTL_FILES)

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
# programs, in Verilator
COV_DIR := $(BUILD)/coverage
COV_PROGS ?= $(basename $(notdir $(filter-out dv/tests/cases/crt.S,$(wildcard dv/tests/cases/*.S))))
coverage: programs
	@mkdir -p $(COV_DIR)/obj
	verilator --binary --timing --assert -Wno-fatal --x-initial unique --coverage-line --coverage-user \
	  --top-module tb_top -Mdir $(COV_DIR)/obj -o tb_cov -j $(JOBS) \
	  -f $(RTL_F) -f $(MODELS_F) -f dv/tb/tb.f >/dev/null
	@set -e; rm -f $(COV_DIR)/*.dat; for p in $(COV_PROGS); do \
	  $(COV_DIR)/obj/tb_cov +verilator+rand+reset+2 +verilator+seed+1 +verilator+coverage+file+$(COV_DIR)/$$p.dat \
	    +testdir=$(BUILD)/tests/$$p +seed=1 > $(COV_DIR)/$$p.log 2>&1 || echo "run failed: $$p"; done
	verilator_coverage --write $(COV_DIR)/merged.cov $(COV_DIR)/*.dat
	verilator_coverage --write-info $(COV_DIR)/rtl.info $(COV_DIR)/merged.cov
	$(PYTHON) dv/coverage_report.py --info $(COV_DIR)/rtl.info --points $(COV_DIR)/merged.cov --plan doc/test_plan.rst

# Synthesis reads the whole design
elab:
	$(ELAB) --top br_ifu $(ELAB_FLAGS) --ours lint/pdk_cells.v $(foreach f,$(MODEL_FILES),--ours $(f)) -I rtl $(RTL_FILES)

# Every proof must end in PASS; sby exits non-zero otherwise
formal: $(addprefix formal-,$(notdir $(wildcard formal/*)))

# One unit's proofs, e.g. make formal-sel
formal-%:
	@set -e; for f in formal/$*/*.sby; do \
	  n=$$(basename $$f .sby); echo "== $$f"; \
	  (cd formal/$* && sby -f --prefix $(CURDIR)/$(BUILD)/formal/$*_$$n $$n.sby); done

# Murphi model of probe, MSHR, fill and fence.i
model:
	@mkdir -p $(BUILD)/model
	rumur --deadlock-detection stuck --output $(BUILD)/model/probe.c model/icache_probe.m
	cc -O2 -mcx16 -o $(BUILD)/model/probe $(BUILD)/model/probe.c -lpthread
	$(BUILD)/model/probe

mutants:
	$(PYTHON) dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --joined dv/mutants/joined.txt --jobs $(JOBS)

ci: lint test elab formal coverage mutants

clean:
	rm -rf $(BUILD)
