# Commands of the simulator, synthesis, router and equivalence checker

SIM        ?= poppy
SYNTH      ?= gatesyn
ROUTER     ?= laypnr
EQUIV      ?= eqcheck
FLOW_HOME  ?= /opt/orfs/flow

SHELL      := /bin/bash

SIM_FLAGS  ?= --timescale 1ns/1ps
MACRO_LIST ?= rtl/macros/macros.f
ELAB_RULES ?= --rules chip --no-latches --blackbox lfg_clk_gate

# Simulation of one test run, from the run folder that dv/run.py made
.PHONY: tool-sim
tool-sim:
	cd $(RUN_DIR) && $(SIM) sim $(SIM_FLAGS) -f $(SIM_FILES) --top $(SIM_TOP) --seed $(SIM_SEED) $(SIM_ARGS)

# Elaboration of the whole design with the chip rules. The macro models are
# trusted and not judged. The run also fails on SV-276, an index that can read
# past the end of its array, which gatesyn only warns of.
ELAB_LOG ?= build/elab/$(basename $(notdir $(ELAB_LIST))).log

.PHONY: tool-elab
tool-elab:
	@mkdir -p $(dir $(ELAB_LOG))
	set -o pipefail; $(SYNTH) lint --top $(ELAB_TOP) $(ELAB_RULES) \
	  $(foreach model,$(shell cat $(MACRO_LIST)),--ours $(model)) -f $(ELAB_LIST) \
	  2>&1 | tee $(ELAB_LOG)
	@if grep -q '\[SV-276\]' $(ELAB_LOG); then \
	  echo "elab: an index can read past the end of its array (SV-276)"; exit 1; fi

# Synthesis with timing. The run passes only where the FLOW-040 note, the
# estimate of the layout that gatesyn builds against, says the clocks are met.
# It fails on a constraint that was passed over (SDC-002) and on a note that
# is missing or not understood. The slack of report_checks, with ideal clocks
# and unbuffered fan-out, goes into summary.rpt beside it.
SYNTH_THREADS ?= $(shell nproc)

.PHONY: tool-synth
tool-synth:
	@mkdir -p $(SYNTH_DIR)
	set -o pipefail; FLOW_HOME=$(FLOW_HOME) SYNTH_THREADS=$(SYNTH_THREADS) \
	  $(SYNTH) tools/synth.tcl $(SYNTH_LIST) $(SYNTH_TOP) $(SYNTH_SDC) $(SYNTH_DIR) \
	  2>&1 | tee $(SYNTH_DIR).log
	@! grep '^ERROR' $(SYNTH_DIR).log
	@if grep 'SDC-002' $(SYNTH_DIR).log; then echo "synth: a constraint was not applied"; exit 1; fi
	@grep -q '^clock ' $(SYNTH_DIR)/summary.rpt || { echo "synth: no clock in the summary"; exit 1; }
	@note=$$(grep -h '\[FLOW-040\]' $(SYNTH_DIR).log) || { echo "synth: no FLOW-040 note in the log"; exit 1; }; \
	echo "estimate $${note#*] }" >> $(SYNTH_DIR)/summary.rpt; \
	cat $(SYNTH_DIR)/summary.rpt; \
	if echo "$$note" | grep -q 'missed'; then echo "synth: the layout estimate misses the clock"; exit 1; fi; \
	echo "$$note" | grep -Eq 'is met with [0-9.]+ ps to spare' || { echo "synth: FLOW-040 note not understood"; exit 1; }
	@awk '$$1 == "clock" && $$6 + 0 < 0 { print "synth: report_checks shows negative slack on " $$2 ", see failing.rpt" }' \
	  $(SYNTH_DIR)/summary.rpt

# The same synthesis with every cell grouped into its unit, for the table of
# cells by unit. Its timing is not judged here; make synth judges it.
.PHONY: tool-synth-units
tool-synth-units:
	@mkdir -p $(SYNTH_DIR)
	set -o pipefail; FLOW_HOME=$(FLOW_HOME) SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_GROUP_UNITS=1 \
	  $(SYNTH) tools/synth.tcl $(SYNTH_LIST) $(SYNTH_TOP) $(SYNTH_SDC) $(SYNTH_DIR) \
	  2>&1 | tee $(SYNTH_DIR).log > /dev/null
	@! grep '^ERROR' $(SYNTH_DIR).log

.PHONY: tool-versions
tool-versions:
	@$(SIM) --version
	@$(SYNTH) --version
	@$(ROUTER) -version
	@$(EQUIV) --version

# The four tools must be on PATH
.PHONY: tool-check
tool-check:
	@status=0; \
	for tool in $(SIM) $(SYNTH) $(ROUTER) $(EQUIV); do \
	  command -v $$tool > /dev/null || { echo "tools: $$tool is not on PATH"; status=1; }; \
	done; \
	exit $$status
