# make synth: the whole design at the slow corner, then its storage count

SYNTH_TOP ?= br_ifu
SYNTH_RESET ?= rst
SYNTH_FILE_LIST ?= rtl/br_ifu.f
SYNTH_MODEL_LIST ?= rtl/models.f
SYNTH_DEFINES ?= rtl/br_defs.vh
SYNTH_SDC ?= syn/br_ifu.sdc
SYNTH_DIR ?= $(BUILD)/synth
SYNTH_THREADS ?= $(shell nproc)
# Folder for the inner stages that the equivalence check reads (empty: none)
SYNTH_STAGES ?=
# Draw of the mapping order (empty: the default draw); the same text and draw
# give the same netlist at any thread count
SYNTH_SEED ?=
SYNTH_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF*

SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR = $(SYNTH_PLATFORM)/lib/NLDM
SYNTH_CELL_LIBS ?= \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# Every macro that has a simulation model
SYNTH_MACROS = $(sort $(filter fakeram%,$(notdir $(basename $(shell cat $(SYNTH_MODEL_LIST))))))
SYNTH_MACRO_LIBS = $(foreach m,$(SYNTH_MACROS),$(SYNTH_LIB_DIR)/$(m).lib)
SYNTH_LEFS = $(SYNTH_PLATFORM)/lef/asap7_tech_1x_201209.lef \
  $(SYNTH_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(foreach m,$(SYNTH_MACROS),$(SYNTH_PLATFORM)/lef/$(m).lef)

SYNTH_NETLIST = $(SYNTH_DIR)/$(SYNTH_TOP).v

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	rm -f $(SYNTH_DIR)/*.rpt $(SYNTH_DIR)/cell_counts.txt $(SYNTH_NETLIST)
	set -o pipefail; $(SYNTH) --run-record $(SYNTH_DIR)/run.json tools/synth.tcl \
	  $(SYNTH_TOP) $(SYNTH_RESET) $(SYNTH_FILE_LIST) $(SYNTH_SDC) $(SYNTH_DIR) $(SYNTH_THREADS) \
	  '$(SYNTH_DONT_USE)' '$(SYNTH_LEFS)' '$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)' '$(SYNTH_STAGES)' '$(SYNTH_SEED)' 2>&1 | tee $(SYNTH_DIR)/synth.log
	@for report in results worst_slack tns timing estimate cells area memories; do \
	  test -s $(SYNTH_DIR)/$$report.rpt || { echo "synth: $$report.rpt is missing or empty" >&2; exit 1; }; done
	@cat $(SYNTH_DIR)/worst_slack.rpt
	$(SYNTH) counts $(foreach l,$(SYNTH_CELL_LIBS),--lib $(l)) $(foreach l,$(SYNTH_MACRO_LIBS),--macro-lib $(l)) \
	  --top $(SYNTH_TOP) -o $(SYNTH_DIR)/cell_counts.txt $(SYNTH_NETLIST)
	set -o pipefail; $(PYTHON) syn/storage.py --counts $(SYNTH_DIR)/cell_counts.txt \
	  --file-list $(SYNTH_FILE_LIST) --defines $(SYNTH_DEFINES) | tee $(SYNTH_DIR)/storage.rpt
