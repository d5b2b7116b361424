# Hoima-DEMOD build and test

PYTHON ?= python3
BUILDS := large small
BUILD_DIR := build
# Parallel jobs from the cores and the memory
CORES := $(shell nproc)
MEMORY_GB := $(shell awk '/^MemTotal:/ { print int($$2 / 1048576) }' /proc/meminfo)

# A test worker takes up to 2 GB besides the builds, which build_slot() bounds on its own
JOBS ?= $(shell n=$$(( $(MEMORY_GB) / 2 )); [ $$n -lt 1 ] && n=1; [ $$n -gt $(CORES) ] && n=$(CORES); echo $$n)

# Every mutant builds its own testbench of up to 4 GB, so allow one mutant per 5 GB. The mutants
# that run at once share the cores for their builds.
MUTANT_JOBS ?= $(shell n=$$(( $(MEMORY_GB) / 5 )); [ $$n -lt 1 ] && n=1; [ $$n -gt $(CORES) ] && n=$(CORES); echo $$n)
TOP := hd_top

.PHONY: all check lint lint-verilator lint-slang test test-slow coverage elab mutants formal synth pnr gate accuracy \
	test-accuracy clean target-acq gate-top \
	target-robust power-enable power-toggle power-gating

all: check

# CI entry point
check: lint test elab coverage formal mutants

lint: lint-verilator lint-slang

lint-verilator:
	@for b in $(BUILDS); do \
	  echo "[lint] verilator -Wall, $$b build"; \
	  verilator --lint-only -Wall lint/waivers.vlt -f rtl/hd_$$b.f --top-module $(TOP) || exit 1; \
	done

lint-slang:
	@for b in $(BUILDS); do \
	  echo "[lint] slang, $$b build"; \
	  slang -f rtl/hd_$$b.f --top $(TOP) -Werror || exit 1; \
	done

# Every run of the suite also writes its coverage data for make coverage. The top-level testbenches
# are built on every core while the first unit cases run.
test:
	rm -rf $(BUILD_DIR)/coverage $(BUILD_DIR)/cpu
	HD_COVERAGE=1 $(PYTHON) -m pytest -v -n $(JOBS) --dist worksteal -m "not slow and not gate" --durations=30 --prebuild dv/tests

# Line, branch and cover point coverage of the last make test
coverage:
	$(PYTHON) scripts/coverage.py --data $(BUILD_DIR)/coverage --exclusions dv/coverage_exclusions.tsv

test-slow:
	$(PYTHON) -m pytest -v -n $(JOBS) --dist worksteal -m "slow and not gate" --durations=20 --prebuild dv/tests

test-accuracy:
	$(PYTHON) -m pytest -v -s -m slow dv/tests/test_adapt_top.py -k accuracy

elab:
	@mkdir -p $(BUILD_DIR)/elab
	@for b in $(BUILDS); do \
	  echo "[elab] yosys read_slang, $$b build"; \
	  TMPDIR=/tmp yosys -q -l $(BUILD_DIR)/elab/$$b.log \
	    -p "read_slang --keep-hierarchy --ignore-assertions -f rtl/hd_$$b.f --top $(TOP); script scripts/elab.ys; \
	        write_rtlil $(BUILD_DIR)/elab/$$b.il" || exit 1; \
	  awk -f scripts/undriven.awk $(BUILD_DIR)/elab/$$b.il || exit 1; \
	done

# The equivalent mutants are proved again in the same pool as the test runs
mutants:
	$(PYTHON) scripts/mutants.py run --table dv/mutants.tsv $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS)) --timeout 2400 \
	  --equivalent M03 M13 M30 M31 M39 M42 M87 --waive M80

# Target runs on the bit-true model, 40 seeds each
target-acq:
	$(PYTHON) scripts/acq_target.py acq

target-robust:
	$(PYTHON) scripts/acq_target.py robust

formal:
	$(PYTHON) formal/run.py

synth:
	$(MAKE) -C syn synth UNIT=$(or $(UNIT),$(TOP))

# Layout sign-off, one unit or the whole list. An entry is a module of the large build, or
# module@HD_SMALL for its small build. The units above 40,000 cells are laid out in the small build,
# or by their sub-units where the small build is still above that size.
PNR_UNITS ?= hd_out hd_regs hd_pwr hd_front hd_mon@HD_SMALL hd_slicer@HD_SMALL hd_timing@HD_SMALL
# A layout takes up to 12 GB, and the layouts that run at once share the cores
PNR_JOBS ?= $(shell n=$$(( $(MEMORY_GB) / 12 )); [ $$n -lt 1 ] && n=1; [ $$n -gt $(CORES) ] && n=$(CORES); echo $$n)
PNR_CORES ?= $(shell n=$$(( $(CORES) / $(PNR_JOBS) )); [ $$n -lt 1 ] && n=1; echo $$n)
pnr_module = $(firstword $(subst @, ,$(1)))
pnr_build = $(or $(word 2,$(subst @, ,$(1))),HD_LARGE)

pnr_result = $(BUILD_DIR)/pnr/$(call pnr_module,$(1))_$(call pnr_build,$(1))/result

pnr:
ifdef UNIT
	$(MAKE) -C syn pnr UNIT=$(UNIT) BUILD_DEFINE=$(BUILD_DEFINE)
else
	@mkdir -p $(BUILD_DIR)/pnr
	@echo "[pnr] $(words $(PNR_UNITS)) layouts, $(PNR_JOBS) at once on $(PNR_CORES) cores each"
	-@$(MAKE) -k -j $(PNR_JOBS) --no-print-directory $(addprefix pnr-entry/,$(PNR_UNITS))
	@failed=""; \
	for pair in $(foreach e,$(PNR_UNITS),$(e)=$(call pnr_result,$(e))); do \
	  entry=$${pair%%=*}; result=$${pair#*=}; \
	  echo "[pnr] $$entry: $$(cat $$result 2>/dev/null || echo 'FAIL, no result')"; \
	  grep -qx PASS $$result 2>/dev/null || failed="$$failed $$entry"; \
	done; \
	test -z "$$failed" || { echo "[pnr] failed:$$failed"; exit 1; }
endif

# One layout of the list, its flow output kept in a log of its own
pnr-entry/%:
	@mkdir -p $(BUILD_DIR)/pnr
	@echo "[pnr] $*: started, log in $(BUILD_DIR)/pnr/$*.log"
	@$(MAKE) -C syn pnr UNIT=$(call pnr_module,$*) BUILD_DEFINE=$(call pnr_build,$*) \
	  NUM_CORES=$(PNR_CORES) > $(BUILD_DIR)/pnr/$*.log 2>&1 || { tail -30 $(BUILD_DIR)/pnr/$*.log; exit 1; }
	@sed -n '/^\[pnr\] $(call pnr_module,$*)_/,$$p' $(BUILD_DIR)/pnr/$*.log

# Gate-level reset check of a synthesized netlist, from make synth unless GATE_NETLIST is given
GATE_UNIT := $(or $(UNIT),$(TOP))
BUILD_DEFINE ?= HD_LARGE
GATE_NETLIST ?= $(BUILD_DIR)/syn/$(GATE_UNIT)_$(BUILD_DEFINE)/results/asap7/$(GATE_UNIT)_$(BUILD_DEFINE)/base/1_2_yosys.v
gate:
	$(PYTHON) dv/gate/gate_reset.py --top $(GATE_UNIT) --netlist $(GATE_NETLIST) \
	  --work $(BUILD_DIR)/gate/$(GATE_UNIT)_$(BUILD_DEFINE)

# Top-level QPSK case on the netlist of the small build, beside its RTL twin
GATE_TOP_NETLIST := $(if $(filter command line environment,$(origin GATE_NETLIST)),$(GATE_NETLIST),\
  $(BUILD_DIR)/syn/$(TOP)_HD_SMALL/results/asap7/$(TOP)_HD_SMALL/base/1_2_yosys.v)
gate-top:
	$(PYTHON) -m pytest -v -s -m gate --gate-netlist $(GATE_TOP_NETLIST) dv/tests/test_gate_top.py

accuracy:
	$(PYTHON) scripts/accuracy.py

power-enable:
	$(PYTHON) scripts/power.py enable
	$(PYTHON) scripts/power.py enable --phase cma
	$(PYTHON) scripts/power.py enable --phase track

power-toggle:
	$(PYTHON) scripts/power.py toggle

power-gating:
	$(PYTHON) scripts/power.py gating

clean:
	rm -rf $(BUILD_DIR)
