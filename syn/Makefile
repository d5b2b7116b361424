# Synthesis, timing and layout through the OpenROAD flow

UNIT ?= hd_top
BUILD_DEFINE ?= HD_LARGE
NUM_CORES ?= $(shell nproc)
PYTHON ?= python3
WORK := $(abspath ../build/syn/$(UNIT)_$(BUILD_DEFINE))
PNR_WORK := $(abspath ../build/pnr/$(UNIT)_$(BUILD_DEFINE))
FLOW_ARGS := -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath config.mk) \
  UNIT=$(UNIT) BUILD_DEFINE=$(BUILD_DEFINE) NUM_CORES=$(NUM_CORES)
FLOW := $(MAKE) $(FLOW_ARGS) WORK_HOME=$(WORK)
PNR_FLOW := $(MAKE) $(FLOW_ARGS) WORK_HOME=$(PNR_WORK)

.PHONY: synth pnr flow-home

flow-home:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }

synth: flow-home
	@mkdir -p $(WORK)
	TMPDIR=/tmp $(FLOW) synth
	TMPDIR=/tmp $(FLOW) run RUN_SCRIPT=$(abspath report_timing.tcl) RUN_LOG_NAME_STEM=timing
	@grep -E "^ +[0-9]+ +[^ ]+ +cells$$" $(WORK)/reports/asap7/$(UNIT)_$(BUILD_DEFINE)/base/synth_stat.txt | tail -1
	@grep -E "Chip area for (top )?module" $(WORK)/reports/asap7/$(UNIT)_$(BUILD_DEFINE)/base/synth_stat.txt | tail -1
	@grep -E "worst setup slack|total negative slack|timing check" $(WORK)/logs/asap7/$(UNIT)_$(BUILD_DEFINE)/base/timing.log

# Run the flow to the final database, then time the extracted layout at both corners
pnr: flow-home
	@mkdir -p $(PNR_WORK)
	@rm -f $(PNR_WORK)/result
	@echo "[pnr] $(UNIT): flow from synthesis to the final database"
	TMPDIR=/tmp $(PNR_FLOW) finish
	@echo "[pnr] $(UNIT): sign-off timing on the extracted parasitics"
	TMPDIR=/tmp $(PNR_FLOW) run RUN_SCRIPT=$(abspath report_layout.tcl) RUN_LOG_NAME_STEM=signoff
	$(PYTHON) ../scripts/pnr_report.py $(PNR_WORK) $(UNIT)_$(BUILD_DEFINE) --result $(PNR_WORK)/result
