# Llanfyllin-GNSS build and check targets

.DEFAULT_GOAL := all

include tools/tools.mk

SHELL       := /bin/bash
.SHELLFLAGS := -eo pipefail -c
export TMPDIR := /tmp

TOP   ?= lfg_top
UNIT  ?=
JOBS  ?= $(shell nproc)
BUILD := build

FULL_LIST    := rtl/lfg_full.f
REDUCED_LIST := rtl/lfg_reduced.f
WAIVERS      := rtl/lint_waivers.vlt
SHARED_LIST  := -f rtl/common/common.f $(wildcard rtl/pkg/lfg_pkg.sv) $(sort $(wildcard rtl/if/*.sv))

# A unit is linted on its own with the common files, the package and the interfaces
ifneq ($(UNIT),)
  UNIT_TOP   := $(if $(filter command line,$(origin TOP)),$(TOP),lfg_$(UNIT))
  UNIT_LIST  := $(BUILD)/lint/$(UNIT).f
  LINT_LISTS := $(UNIT_LIST)
  LINT_TOP   := $(UNIT_TOP)
else
  LINT_LISTS := $(FULL_LIST) $(REDUCED_LIST)
  LINT_TOP   := $(TOP)
endif

VERILATOR_LINT := verilator --lint-only -Wall --timing $(WAIVERS)
SLANG_LINT     := slang --quiet

.PHONY: all lint test throughput isolation accuracy acq-speed snap-stall elab synth synth-reduced coverage formal mutants pnr format clean
all: lint test elab

$(BUILD)/lint/%.f: FORCE
	@mkdir -p $(@D)
	@printf '%s\n' $(SHARED_LIST) $(if $(filter common,$*),,-f rtl/$*/$*.f) > $@

.PHONY: FORCE
FORCE:

lint: $(LINT_LISTS)
	@for list in $(LINT_LISTS); do \
	  echo "lint: Verilator on $$list, top $(LINT_TOP)"; \
	  $(VERILATOR_LINT) -f $$list -f $(MACRO_LIST) --top-module $(LINT_TOP); \
	  echo "lint: slang on $$list, top $(LINT_TOP)"; \
	  $(SLANG_LINT) -f $$list -f $(MACRO_LIST) --top $(LINT_TOP); \
	done
	@echo "lint: passed"

test:
	python3 -m pytest -q -p no:cacheprovider dv/model/tests
	python3 dv/run.py -j $(JOBS)

# Full-load throughput over a long span, outside the test target
throughput:
	python3 dv/run.py --long top_throughput
	@grep -h "engine busy:" $(BUILD)/tests/top_throughput/s*/sim.log

# Isolation under change at full load, 96 channels, outside the test target
isolation:
	python3 dv/run.py --long top_iso_full
	@grep -h "isolation:" $(BUILD)/tests/top_iso_full/s*/run.log

# Carrier-phase accuracy of the loop processor, also part of the test target, then
# through the engine arithmetic on three seeds, each against the 1.3 limit
ACCURACY_SEEDS := 1 2 3

accuracy:
	python3 dv/run.py loop_accuracy
	@grep -h "loop accuracy:" $(BUILD)/tests/loop_accuracy/s*/sim.log
	@mkdir -p $(BUILD)/accuracy
	@status=0; \
	for seed in $(ACCURACY_SEEDS); do \
	  python3 dv/tests/loop_accuracy/engine_loop.py --seed $$seed > $(BUILD)/accuracy/seed$$seed.log 2>&1 || status=1; \
	  cat $(BUILD)/accuracy/seed$$seed.log; \
	done; \
	grep -h "worst" $(BUILD)/accuracy/seed*.log; \
	exit $$status

.PHONY: throughput-fast ordering-full synth-unit

# The throughput run with every channel at 10.23 Mchip/s
throughput-fast:
	python3 dv/run.py --long top_throughput_fast
	@grep -h "engine busy:" $(BUILD)/tests/top_throughput_fast/s*/sim.log

# The ordering scenario under full load
ordering-full:
	python3 dv/run.py --long top_ordering_full

# Snapshot requests during a 5 ms AXI stall at 96 channels, outside the test target
snap-stall:
	python3 dv/run.py --long top_snap_stall
	@grep -h "snapshot records:" $(BUILD)/tests/top_snap_stall/s*/sim.log

# Full 1,023-chip search at the top level, in core cycles from the command to the interrupt
acq-speed:
	python3 dv/run.py top_acq_speed
	@grep -h "acquisition speed:" $(BUILD)/tests/top_acq_speed/s*/sim.log

elab:
	$(MAKE) -s -f tools/tools.mk tool-elab ELAB_TOP=$(TOP) ELAB_LIST=$(FULL_LIST)
	$(MAKE) -s -f tools/tools.mk tool-elab ELAB_TOP=$(TOP) ELAB_LIST=$(REDUCED_LIST)
	@echo "elab: passed"

synth:
	@mkdir -p $(BUILD)/synth
	$(MAKE) -s -f tools/tools.mk tool-synth SYNTH_LIST=$(FULL_LIST) SYNTH_TOP=$(TOP) \
	  SYNTH_SDC=syn/lfg_top.sdc SYNTH_DIR=$(BUILD)/synth/full

# The reduced build, for its figures only
synth-reduced:
	@mkdir -p $(BUILD)/synth
	$(MAKE) -s -f tools/tools.mk tool-synth SYNTH_LIST=$(REDUCED_LIST) SYNTH_TOP=$(TOP) \
	  SYNTH_SDC=syn/lfg_top.sdc SYNTH_DIR=$(BUILD)/synth/reduced

# One unit on its own at full size, for example make synth-unit UNIT=acq
synth-unit: $(if $(UNIT),$(BUILD)/lint/$(UNIT).f)
	@test -n "$(UNIT)" || { echo "synth-unit: name the unit with UNIT="; exit 1; }
	@mkdir -p $(BUILD)/synth
	$(MAKE) -s -f tools/tools.mk tool-synth SYNTH_LIST=$(BUILD)/lint/$(UNIT).f SYNTH_TOP=lfg_$(UNIT) \
	  SYNTH_SDC=syn/lfg_unit.sdc SYNTH_DIR=$(BUILD)/synth/$(UNIT)

coverage:
	rm -rf $(BUILD)/coverage
	python3 dv/run.py --coverage -j $(JOBS)
	verilator_coverage --write-info $(BUILD)/coverage/coverage.info $(BUILD)/coverage/*.dat
	verilator_coverage --annotate $(BUILD)/coverage/annotated $(BUILD)/coverage/*.dat

formal:
	@mkdir -p $(BUILD)/formal
	@proofs="$(notdir $(wildcard dv/formal/*.sby))"; \
	if [ -z "$$proofs" ]; then echo "formal: no proofs found in dv/formal"; exit 1; fi; \
	status=0; \
	for proof in $$proofs; do \
	  name=$${proof%.sby}; \
	  if (cd dv/formal && sby -f --prefix ../../$(BUILD)/formal/$$name $$proof) > $(BUILD)/formal/$$name.log 2>&1; then \
	    echo "formal: $$name PASS"; \
	  else \
	    echo "formal: $$name FAIL, see $(BUILD)/formal/$$name.log"; status=1; \
	  fi; \
	  sed -n 's|.*/\([^/]*\)\] DONE (\([A-Z]*\).*|formal:   \1 \2|p' $(BUILD)/formal/$$name.log; \
	done; \
	exit $$status

mutants:
	python3 dv/mutants/run.py -j $(JOBS) $(MUTANTS)

pnr:
	@echo "pnr: the layout flow is not set up yet"; exit 1

format:
	verible-verilog-format --inplace $$(find rtl dv -name '*.sv')

clean:
	rm -rf $(BUILD)
