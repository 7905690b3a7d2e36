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
# trusted and not judged.
.PHONY: tool-elab
tool-elab:
	$(SYNTH) lint --top $(ELAB_TOP) $(ELAB_RULES) \
	  $(foreach model,$(shell cat $(MACRO_LIST)),--ours $(model)) -f $(ELAB_LIST)

# Full-size synthesis with timing
.PHONY: tool-synth
tool-synth:
	set -o pipefail; FLOW_HOME=$(FLOW_HOME) $(SYNTH) tools/synth.tcl $(SYNTH_LIST) $(SYNTH_TOP) $(SYNTH_SDC) $(SYNTH_DIR) \
	  2>&1 | tee $(SYNTH_DIR).log
	@! grep -q '^ERROR' $(SYNTH_DIR).log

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
