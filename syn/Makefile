# Synthesis and timing through the OpenROAD flow

UNIT ?= hd_top
BUILD_DEFINE ?= HD_LARGE
WORK := $(abspath ../build/syn/$(UNIT)_$(BUILD_DEFINE))
FLOW := $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath config.mk) \
  WORK_HOME=$(WORK) UNIT=$(UNIT) BUILD_DEFINE=$(BUILD_DEFINE) NUM_CORES=$(shell nproc)

.PHONY: synth

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(WORK)
	TMPDIR=/tmp $(FLOW) synth
	TMPDIR=/tmp $(FLOW) run RUN_SCRIPT=$(abspath report_timing.tcl) RUN_LOG_NAME_STEM=timing
	@grep -E "Chip area|Number of cells" $(WORK)/reports/asap7/$(UNIT)_$(BUILD_DEFINE)/base/synth_stat.txt | head -4
	@grep -E "worst setup slack|total negative slack" $(WORK)/logs/asap7/$(UNIT)_$(BUILD_DEFINE)/base/timing.log
