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

.PHONY: all check lint test release-regression throughput isolation accuracy acq-speed snap-stall first-release-forms elab synth synth-reduced coverage formal mutants pnr pnr-full layout layout-report equivalence synth-pnr gate format clean
all: lint test elab

# Every check of CI. The proofs, coverage, simulator runs and planted faults
# share nothing but the machine, so they run side by side. One make jobserver
# of CHECK_JOBS slots, one per core, holds them together: each runner starts
# a job only when it holds a slot, and each starts its longest jobs first.
# Their lines interleave in the log, since make does not hold back the output
# of a recursive call. At the end the check prints the CPU time of every job
# and of the whole run.
CORES      := $(shell nproc)
CHECK_JOBS ?= $(CORES)
CPU_JOB    := python3 dv/jobs.py job

check:
	+python3 dv/jobs.py total -- $(MAKE) -k -j$(CHECK_JOBS) \
	  formal coverage test mutants check-lint check-elab

.PHONY: check-lint check-elab
check-lint:
	+$(CPU_JOB) lint lint -- $(MAKE) lint

check-elab:
	+$(CPU_JOB) elab elab -- $(MAKE) elab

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

# TESTS, PROOFS and MUTANTS pick a few tests, proofs or planted faults by name
TESTS   ?=
PROOFS  ?=
MUTANTS ?=

test:
	$(CPU_JOB) pytest "model tests" -- python3 -m pytest -q -p no:cacheprovider dv/model/tests
	+python3 dv/run.py -j $(JOBS) $(TESTS)

# Full-load throughput over a long span, outside the test target
throughput:
	python3 dv/run.py --long top_throughput
	@grep -h "engine busy:" $(BUILD)/tests/top_throughput/s*/sim.log
	python3 dv/run.py --long top_throughput_two_bit
	@grep -h "engine busy:" $(BUILD)/tests/top_throughput_two_bit/s*/sim.log
	@grep -h "gain ports:" $(BUILD)/tests/top_throughput_two_bit/s*/run.log

# Isolation under change at full load, 96 channels, outside the test target
isolation:
	python3 dv/run.py --long top_iso_full
	@grep -h "isolation:" $(BUILD)/tests/top_iso_full/s*/run.log
	python3 dv/run.py --long top_iso_full_two_bit
	@grep -h "isolation:" $(BUILD)/tests/top_iso_full_two_bit/s*/run.log
	@grep -h "gain ports:" $(BUILD)/tests/top_iso_full_two_bit/s*/run.log

# Gain loop settling after input steps of +6 dB and -6 dB, and phase lock of 45 dB-Hz
# channels through them, also part of the test target
.PHONY: agc
agc:
	@status=0; python3 dv/run.py -j 2 top_agc_step top_agc_step_45 || status=1; \
	for test in top_agc_step top_agc_step_45; do \
	  grep -H "^agc" $(BUILD)/tests/$$test/s*/run.log || status=1; \
	done; \
	exit $$status

# Carrier-phase accuracy of the loop processor, also part of the test target, then
# through the engine arithmetic on three seeds in one-bit and in two-bit samples,
# each against the 1.3 limit with its own quantization loss, then the C/N0 of both
# widths on one signal against the float model, at 1 ms and at 20 ms
ACCURACY_SEEDS := 1 2 3

accuracy:
	python3 dv/run.py loop_accuracy
	@grep -h "loop accuracy:" $(BUILD)/tests/loop_accuracy/s*/sim.log
	@mkdir -p $(BUILD)/accuracy
	@status=0; \
	for seed in $(ACCURACY_SEEDS); do \
	  python3 dv/tests/loop_accuracy/engine_loop.py --seed $$seed > $(BUILD)/accuracy/seed$$seed.log 2>&1 || status=1; \
	  cat $(BUILD)/accuracy/seed$$seed.log; \
	  python3 dv/tests/loop_accuracy/engine_loop.py --seed $$seed --two-bit > $(BUILD)/accuracy/two_bit_seed$$seed.log 2>&1 || status=1; \
	  cat $(BUILD)/accuracy/two_bit_seed$$seed.log; \
	done; \
	grep -h "worst" $(BUILD)/accuracy/seed*.log $(BUILD)/accuracy/two_bit_seed*.log; \
	python3 dv/run.py -j 2 --long loop_cn0_width loop_cn0_width_20ms || status=1; \
	grep -h "^C/N0" $(BUILD)/tests/loop_cn0_width/s*/sim.log $(BUILD)/tests/loop_cn0_width_20ms/s*/sim.log || status=1; \
	exit $$status

.PHONY: throughput-fast ordering-full synth-unit handover-narrow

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

# Full 1,023-chip search at the top level, in core cycles from the command to the interrupt,
# alone and with a channel start's code seek in progress when the search's code fill begins
acq-speed:
	python3 dv/run.py top_acq_speed
	python3 dv/run.py --long -j 2 top_acq_speed_seek
	@grep -h "acquisition speed:" $(BUILD)/tests/top_acq_speed/s*/sim.log $(BUILD)/tests/top_acq_speed_seek/s*/sim.log
	@grep -h "fill and seek: fill" $(BUILD)/tests/top_acq_speed_seek/s*/sim.log

# Handover, pull-in and narrowing by guarded commits on L1 and on an aided L5 pilot, at full
# size and outside the test target
handover-narrow:
	python3 dv/run.py --long -j 2 top_handover_narrow top_handover_narrow_l5

# Release 1.0's form of six top-level tests that were later moved to the reduced size or shortened
first-release-forms:
	python3 dv/run.py --long -j 2 top_one_channel_r10 top_multi_r10 top_resets_r10 top_iso_small_r10 \
	  top_snap_restore_r10 top_rcfg_guard_rollback_r10

# Every test of dv/tests/release_tests.txt in full, at each release closure on a clean
# clone after make pnr, whose routed netlist the gate-level tests read. Then the
# figures of the runs that measure a target.
RELEASE_FIGURES := engine busy:|isolation:|snapshot records:|acquisition speed:|fill and seek: fill|gain ports:|^C/N0

release-regression:
	@status=0; \
	$(MAKE) gate-list || status=1; \
	python3 dv/run.py --release -j $(JOBS) || status=1; \
	for test in $$(grep -v '^#' dv/tests/release_tests.txt | cut -f1); do \
	  grep -HE "$(RELEASE_FIGURES)" $(BUILD)/tests/$$test/s*/sim.log $(BUILD)/tests/$$test/s*/run.log 2> /dev/null || true; \
	done; \
	exit $$status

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

# Cells, registers and macro area by unit, full and reduced size
.PHONY: synth-units
synth-units:
	@mkdir -p $(BUILD)/synth
	@for size in full reduced; do \
	  list=rtl/lfg_$$size.f; dir=$(BUILD)/synth/units-$$size; \
	  $(MAKE) -s -f tools/tools.mk tool-synth-units SYNTH_LIST=$$list SYNTH_TOP=$(TOP) \
	    SYNTH_SDC=syn/lfg_top.sdc SYNTH_DIR=$$dir || exit 1; \
	  echo "synth-units: $$size size"; \
	  python3 syn/unit_cells.py $$dir/$(TOP).v $$dir/cells.rpt | tee $$dir/units.rpt || exit 1; \
	done

# One unit on its own at full size, for example make synth-unit UNIT=acq
synth-unit: $(if $(UNIT),$(BUILD)/lint/$(UNIT).f)
	@test -n "$(UNIT)" || { echo "synth-unit: name the unit with UNIT="; exit 1; }
	@mkdir -p $(BUILD)/synth
	$(MAKE) -s -f tools/tools.mk tool-synth SYNTH_LIST=$(BUILD)/lint/$(UNIT).f SYNTH_TOP=lfg_$(UNIT) \
	  SYNTH_SDC=syn/lfg_unit.sdc SYNTH_DIR=$(BUILD)/synth/$(UNIT)

# Every test of make test in Verilator, then line and branch figures per unit
# and the cover points' counts. A failed run still leaves the report to read.
coverage:
	rm -rf $(BUILD)/coverage
	+@started=$$(date +%s); status=0; \
	python3 dv/run.py --coverage -j $(JOBS) $(TESTS) || status=1; \
	$(CPU_JOB) coverage report -- python3 dv/coverage_report.py || status=1; \
	echo "coverage: $$(( $$(date +%s) - started )) s of wall clock on $(JOBS) jobs"; \
	exit $$status

# Proof tasks, each one job, with these five first. Their CPU times were 242,
# 73, 70, 60 and 39 s in one measurement, and every other task took under 31 s.
FORMAL_FIRST ?= chan_sched_commit.cover corr_prompt.bmc dma_no_loss chan_sched_commit.prove corr_switch.select

formal:
	+python3 dv/formal/run.py -j $(JOBS) --first "$(FORMAL_FIRST)" $(PROOFS)

mutants:
	+python3 dv/mutants/run.py -j $(JOBS) $(MUTANTS)

# Layout of the reduced build, then the routed netlist against the RTL. The
# synthesis estimate may miss here, since the routed result is what we judge.
# The reduced build is synthesized unit by unit and assembled, so that the
# equivalence check proves each unit netlist as it stands in the layout.
PNR_BUILD       ?= reduced
PNR_DIR         := $(BUILD)/pnr/$(PNR_BUILD)
PNR_SYNTH_DIR   := $(BUILD)/synth/pnr-$(PNR_BUILD)
PNR_UNIT_DIR    := $(PNR_SYNTH_DIR)/units
PNR_GLUE_DIR    := $(PNR_SYNTH_DIR)/glue
PNR_NETLIST     := $(PNR_SYNTH_DIR)/$(TOP).v
PNR_LIST         = $(if $(filter full,$(PNR_BUILD)),$(FULL_LIST),$(REDUCED_LIST))
PNR_ROUTED      := $(PNR_DIR)/results/asap7/$(TOP)/base/6_final.v
PNR_BUDGETS     := syn/unit_budgets.txt
PNR_SYNTH_JOBS    ?= 2
PNR_SYNTH_THREADS ?= 2

# Unit instances of the top, as instance:module or instance:module:parameter.
# EQ_UNITS can pick some of them for the unit checks.
UNIT_INSTANCES := u_sample_in:lfg_sample_in u_code_gen:lfg_code_gen \
                  u_engine0:lfg_corr_engine:EngineId=0 u_engine1:lfg_corr_engine:EngineId=1 \
                  u_chan_sched:lfg_chan_sched u_loop_proc:lfg_loop_proc u_meas:lfg_meas \
                  u_time:lfg_time u_acq:lfg_acq u_reconfig:lfg_reconfig u_dma:lfg_dma u_regs:lfg_regs
UNIT_MODULES   := $(sort $(foreach unit,$(UNIT_INSTANCES),$(word 2,$(subst :, ,$(unit)))))
UNIT_NETLISTS   = $(foreach unit,$(UNIT_INSTANCES),--unit $(word 1,$(subst :, ,$(unit)))=$(word 2,$(subst :, ,$(unit)))=$(PNR_UNIT_DIR)/$(word 1,$(subst :, ,$(unit)))/$(word 2,$(subst :, ,$(unit))).v)
EQ_UNITS       ?= $(UNIT_INSTANCES)
EQ_ROOT      := $(BUILD)/equivalence/$(PNR_BUILD)
EQ_CHECKS    ?= units glue routed

pnr:
	$(MAKE) synth-pnr PNR_BUILD=reduced
	$(MAKE) layout PNR_BUILD=reduced
	@status=0; \
	$(MAKE) layout-report PNR_BUILD=reduced || status=1; \
	$(MAKE) equivalence PNR_BUILD=reduced || status=1; \
	exit $$status

# The full build once, outside CI. Its flat netlist is too large for the
# equivalence check, which the reduced build covers unit by unit.
pnr-full:
	$(MAKE) synth-pnr PNR_BUILD=full
	$(MAKE) layout PNR_BUILD=full
	$(MAKE) layout-report PNR_BUILD=full
	@echo "pnr-full: no equivalence check for the full build"

# The full build is synthesized flat. The reduced build is synthesized as
# eleven units, each alone with its stages and the unit constraints with its
# border budgets, then the top-level glue with the units as boxes, and the
# block netlist is assembled from them.
ifeq ($(PNR_BUILD),full)
synth-pnr:
	@mkdir -p $(BUILD)/synth
	$(MAKE) -s -f tools/tools.mk tool-synth SYNTH_LIST=$(PNR_LIST) SYNTH_TOP=$(TOP) \
	  SYNTH_SDC=syn/lfg_top.sdc SYNTH_DIR=$(PNR_SYNTH_DIR) SYNTH_ESTIMATE_GATE=0
else
synth-pnr: synth-pnr-units
	$(MAKE) -s -f tools/tools.mk tool-synth SYNTH_LIST=$(PNR_LIST) SYNTH_TOP=$(TOP) \
	  SYNTH_SDC=syn/lfg_top.sdc SYNTH_DIR=$(PNR_GLUE_DIR) SYNTH_BOXES="$(UNIT_MODULES)" SYNTH_STAGES=1 \
	  SYNTH_THREADS=$(PNR_SYNTH_THREADS)
	python3 syn/border_paths.py check $(PNR_GLUE_DIR)/$(TOP).v --top $(TOP) $(UNIT_NETLISTS) --budgets $(PNR_BUDGETS)
	python3 syn/assemble.py $(PNR_GLUE_DIR)/$(TOP).v $(PNR_NETLIST) --top $(TOP) $(UNIT_NETLISTS)
endif

# Units in parallel, PNR_SYNTH_JOBS at a time
.PHONY: synth-pnr-units
synth-pnr-units:
	@rm -rf $(PNR_SYNTH_DIR)
	@mkdir -p $(PNR_UNIT_DIR)
	@status=0; running=0; \
	for unit in $(UNIT_INSTANCES); do \
	  IFS=: read -r instance module param <<< "$$unit"; \
	  name=$${module#lfg_}; \
	  printf '%s\n' +define+LFG_REDUCED $(SHARED_LIST) -f rtl/$$name/$$name.f > $(PNR_UNIT_DIR)/$$instance.f; \
	  { cat syn/lfg_unit.sdc; echo; echo "# Border budgets of $$module"; \
	    python3 syn/border_paths.py sdc $(PNR_BUDGETS) --top $$module; } > $(PNR_UNIT_DIR)/$$instance.sdc; \
	  $(MAKE) -s -f tools/tools.mk tool-synth SYNTH_LIST=$(PNR_UNIT_DIR)/$$instance.f SYNTH_TOP=$$module \
	    SYNTH_SDC=$(PNR_UNIT_DIR)/$$instance.sdc SYNTH_DIR=$(PNR_UNIT_DIR)/$$instance SYNTH_PARAMS=$$param \
	    SYNTH_STAGES=1 SYNTH_ESTIMATE_GATE=0 SYNTH_THREADS=$(PNR_SYNTH_THREADS) \
	    > $(PNR_UNIT_DIR)/$$instance.out 2>&1 & \
	  running=$$((running + 1)); \
	  if [ $$running -ge $(PNR_SYNTH_JOBS) ]; then wait -n || status=1; running=$$((running - 1)); fi; \
	done; \
	while [ $$running -gt 0 ]; do wait -n || status=1; running=$$((running - 1)); done; \
	for unit in $(UNIT_INSTANCES); do \
	  instance=$${unit%%:*}; \
	  echo "synth-pnr: $$instance $$(grep -h '^estimate' $(PNR_UNIT_DIR)/$$instance/summary.rpt 2>/dev/null || echo 'failed, see $(PNR_UNIT_DIR)/'$$instance'.out')"; \
	done; \
	exit $$status

layout:
	@test -f $(PNR_NETLIST) || { echo "layout: no netlist at $(PNR_NETLIST)"; exit 1; }
	$(MAKE) -s -f tools/tools.mk tool-layout PNR_DIR=$(PNR_DIR) PNR_NETLIST=$(PNR_NETLIST) \
	  PNR_CONFIG=syn/pnr/config.mk

layout-report:
	python3 syn/pnr/layout_report.py $(PNR_DIR)

# Each unit of the assembled netlist against its RTL with the stages of its
# own synthesis, the top-level glue with the units as boxes, then the routed
# netlist against the assembled one. Every check runs, and one line each
# tells its answer; only a proof passes.
equivalence:
	@test -f $(PNR_NETLIST) || { echo "equivalence: no netlist at $(PNR_NETLIST)"; exit 1; }
	@mkdir -p $(EQ_ROOT)
	@rm -f $(EQ_ROOT)/summary.txt
	@set +e; \
	run() { \
	  name=$$1; shift; \
	  $(MAKE) -s -f tools/tools.mk tool-equiv EQ_DIR=$(EQ_ROOT)/$$name EQ_NETLIST=$(PNR_NETLIST) \
	    EQ_RESETS="rst_n smp_rst_n" "$$@" > $(EQ_ROOT)/$$name.log 2>&1; \
	  if [ -f $(EQ_ROOT)/$$name/result.txt ]; then \
	    read -r status seconds answer < $(EQ_ROOT)/$$name/result.txt; \
	    line="$$name: $$answer (exit $$status, $$seconds s)"; \
	  else \
	    status=9; line="$$name: the check did not start, see $(EQ_ROOT)/$$name.log"; \
	  fi; \
	  if [ "$$status" = 0 ]; then line="PASS $$line"; else line="FAIL $$line"; fi; \
	  echo "$$line" | tee -a $(EQ_ROOT)/summary.txt; \
	}; \
	if [[ " $(EQ_CHECKS) " == *" units "* ]]; then \
	  for unit in $(EQ_UNITS); do \
	    IFS=: read -r instance module param <<< "$$unit"; \
	    cell=$$(awk -v instance=$$instance '$$2 == instance && $$3 ~ /^\(/ { print $$1; exit }' $(PNR_NETLIST)); \
	    if [ -z "$$cell" ]; then \
	      echo "FAIL $$instance: no such instance in $(PNR_NETLIST)" | tee -a $(EQ_ROOT)/summary.txt; continue; \
	    fi; \
	    run $$instance EQ_TOP=$$module EQ_NET_TOP="$$cell" EQ_PARAMS=$$param \
	      EQ_LIST=$(PNR_UNIT_DIR)/$$instance.f EQ_HINTS=$(PNR_UNIT_DIR)/$$instance/stages; \
	  done; \
	fi; \
	if [[ " $(EQ_CHECKS) " == *" glue "* ]]; then \
	  run glue EQ_TOP=$(TOP) EQ_LIST=$(PNR_LIST) EQ_BOXES="$(UNIT_MODULES)" EQ_HINTS=$(PNR_GLUE_DIR)/stages; \
	fi; \
	if [[ " $(EQ_CHECKS) " == *" routed "* ]]; then \
	  if [ -f $(PNR_ROUTED) ]; then \
	    run routed EQ_TOP=$(TOP) EQ_GOLDEN=$(PNR_NETLIST) EQ_NETLIST=$(PNR_ROUTED) EQ_HINTS=; \
	  else \
	    echo "FAIL routed: no routed netlist at $(PNR_ROUTED)" | tee -a $(EQ_ROOT)/summary.txt; \
	  fi; \
	fi; \
	! grep -q '^FAIL' $(EQ_ROOT)/summary.txt

# Routed reduced netlist in the top-level bench with the kit's cell models,
# from unknown values. The netlist's module is renamed so that the bench's
# wrapper can stand in for the RTL top level.
GATE_NETLIST ?= $(PNR_ROUTED)
GATE_DIR     := $(BUILD)/gate
GATE_CELLS    = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_TESTS   ?= top_gate_regs top_gate_windows top_gate_one_channel top_gate_commit top_gate_two_bit

gate: gate-list
	python3 dv/run.py --long -j 2 $(GATE_TESTS)

# The gate-level bench's file list around the routed netlist
.PHONY: gate-list
gate-list:
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist at $(GATE_NETLIST)"; exit 1; }
	@mkdir -p $(GATE_DIR)
	sed 's/^module $(TOP) *(/module $(TOP)_netlist (/' $(GATE_NETLIST) > $(GATE_DIR)/$(TOP)_netlist.v
	grep -q '^module $(TOP)_netlist (' $(GATE_DIR)/$(TOP)_netlist.v
	{ echo "+define+LFG_GATE"; \
	  echo "$(GATE_SIM_OPTIONS)"; \
	  echo "rtl/pkg/lfg_pkg.sv"; \
	  cat $(MACRO_LIST); \
	  printf '%s\n' $(GATE_CELLS); \
	  echo "$(GATE_DIR)/$(TOP)_netlist.v"; \
	  echo "dv/tb/lfg_tb_gate_top.sv"; \
	  grep '^dv/tb/' dv/tb/top_tb.f; \
	} > $(GATE_DIR)/top_tb_gate.f

format:
	verible-verilog-format --inplace $$(find rtl dv -name '*.sv')

clean:
	rm -rf $(BUILD)
