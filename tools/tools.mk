# Commands of the simulator, synthesis, router and equivalence checker

SIM        ?= poppy
SYNTH      ?= gatesyn
ROUTER     ?= laypnr
EQUIV      ?= eqcheck
FLOW_HOME  ?= /opt/orfs/flow

SHELL      := /bin/bash

SIM_FLAGS  ?= --timescale 1ns/1ps
# One thread for the run and one for the build. Extra threads cost more CPU
# time than they save, and the runners already fill the cores with runs.
SIM_THREADS ?= --threads 1 --build-threads 1
MACRO_LIST ?= rtl/macros/macros.f
ELAB_RULES ?= --rules chip --no-latches --blackbox lfg_clk_gate

# Simulation of one test run, from the run folder that dv/run.py made. With
# SIM_CACHE, poppy keeps its build there, keyed by its command line without
# the seed and plusargs, so runs share a build only when they name the same
# file list path. It checks the sources' contents and rebuilds a changed one
# in place under the same key. The compiled code grows as later runs reach
# more of the design.
SIM_CACHE ?=

.PHONY: tool-sim
tool-sim:
	cd $(RUN_DIR) && $(SIM) sim $(SIM_FLAGS) $(SIM_THREADS) $(if $(SIM_CACHE),--cache $(SIM_CACHE)) \
	  -f $(SIM_FILES) --top $(SIM_TOP) --seed $(SIM_SEED) $(SIM_ARGS)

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
SYNTH_STAGES ?= 0
SYNTH_PARAMS ?=
SYNTH_BOXES ?=
SYNTH_ESTIMATE_GATE ?= 1

.PHONY: tool-synth
tool-synth:
	@mkdir -p $(SYNTH_DIR)
	set -o pipefail; FLOW_HOME=$(FLOW_HOME) SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_STAGES=$(SYNTH_STAGES) \
	  SYNTH_PARAMS='$(SYNTH_PARAMS)' SYNTH_BOXES='$(SYNTH_BOXES)' \
	  $(SYNTH) tools/synth.tcl $(SYNTH_LIST) $(SYNTH_TOP) $(SYNTH_SDC) $(SYNTH_DIR) \
	  2>&1 | tee $(SYNTH_DIR).log
	@! grep '^ERROR' $(SYNTH_DIR).log
	@if grep 'SDC-002' $(SYNTH_DIR).log; then echo "synth: a constraint was not applied"; exit 1; fi
	@grep -q '^clock ' $(SYNTH_DIR)/summary.rpt || { echo "synth: no clock in the summary"; exit 1; }
	@note=$$(grep -h '\[FLOW-040\]' $(SYNTH_DIR).log) || { echo "synth: no FLOW-040 note in the log"; exit 1; }; \
	echo "estimate $${note#*] }" >> $(SYNTH_DIR)/summary.rpt; \
	cat $(SYNTH_DIR)/summary.rpt; \
	if echo "$$note" | grep -q 'missed'; then \
	  echo "synth: the layout estimate misses the clock"; \
	  if [ "$(SYNTH_ESTIMATE_GATE)" = 1 ]; then exit 1; fi; \
	else \
	  echo "$$note" | grep -Eq 'is met with [0-9.]+ ps to spare' || { echo "synth: FLOW-040 note not understood"; exit 1; }; \
	fi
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

# Layout under OpenROAD-flow-scripts, with laypnr as the flow's OpenROAD and
# the netlist of tool-synth handed in. Every run starts from an empty folder,
# so a new netlist never meets the stages of an old one. The flow's own log
# and the time of each stage go to flow.log and stages.log beside it.
PNR_CORES ?= $(shell nproc)

.PHONY: tool-layout
tool-layout:
	rm -rf $(PNR_DIR)
	mkdir -p $(PNR_DIR)
	set -o pipefail; cd $(PNR_DIR) && \
	  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) OPENROAD_EXE=$(shell command -v $(ROUTER)) \
	  NUM_CORES=$(PNR_CORES) 2>&1 | tee flow.log > /dev/null
	@grep -h '^Elapsed time' $(PNR_DIR)/logs/asap7/*/base/*.log > /dev/null || { echo "layout: no stage times"; exit 1; }
	@for log in $(PNR_DIR)/logs/asap7/*/base/[1-6]_*.log; do \
	  printf '%-28s %s\n' $$(basename $$log .log) "$$(grep -h '^Elapsed time' $$log | sed 's/\[h:\]min:sec.*//')"; \
	done | tee $(PNR_DIR)/stages.log

# Equivalence of a netlist with the RTL, or of a routed netlist with the
# synthesized one (EQ_GOLDEN). eqcheck refuses inputs in its working folder, so
# the golden, the boxes and a copy of the netlist go one folder below it. Every
# clock of the golden's ports is listed, and with two clocks the control rule
# is off, so glitches and crossings are left to the timing checks. Only exit 0 passes: 2 is an
# open answer, never a pass. The answer goes into result.txt as one line.
# Resets named in EQ_RESETS are held low for the first EQ_RESET_CYCLES ticks,
# so the claim is then for the design after its reset.
comma := ,
empty :=
space := $(empty) $(empty)
EQ_LIB_DIR  = $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQ_CELLS    = $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz, \
                $(EQ_LIB_DIR)/asap7sc7p5t_$(group))
EQ_MACROS   = $(sort $(wildcard $(EQ_LIB_DIR)/fakeram*.lib $(EQ_LIB_DIR)/fakeregfile*.lib))
EQ_CLOCKS  ?= clk smp_clk
EQ_WALL    ?= 7200
EQ_THREADS ?= 4
EQ_NET_TOP ?= $(EQ_TOP)
EQ_PARAMS  ?=
EQ_BOXES   ?=
EQ_GOLDEN  ?=
EQ_RESETS  ?=
EQ_RESET_CYCLES ?= 4
EQ_IGNORED ?= TAPCELL_ASAP7_75t_R FILLERxp5_ASAP7_75t_R FILLER_ASAP7_75t_R DECAPx1_ASAP7_75t_R \
              DECAPx2_ASAP7_75t_R DECAPx4_ASAP7_75t_R DECAPx6_ASAP7_75t_R DECAPx10_ASAP7_75t_R
EQ_QUOTED   = $(subst $(space),$(comma)$(space),$(foreach word,$(1),'$(word)'))

.PHONY: tool-equiv
tool-equiv:
	rm -rf $(EQ_DIR)
	mkdir -p $(EQ_DIR)/in
ifeq ($(EQ_GOLDEN),)
	set -o pipefail; $(SYNTH) ref --top $(EQ_TOP) $(foreach param,$(EQ_PARAMS),-G $(param)) \
	  $(foreach module,$(EQ_BOXES),--blackbox $(module)) $(foreach lib,$(EQ_MACROS),--lib $(lib)) \
	  --findings $(EQ_DIR)/in/findings.txt -o $(EQ_DIR)/in/golden.v -f $(EQ_LIST) 2>&1 | tee $(EQ_DIR)/ref.log
	python3 syn/eq_netlist.py $(EQ_NETLIST) $(EQ_DIR)/in/net.v --top '$(EQ_NET_TOP)' --name $(EQ_TOP) \
	  $(if $(EQ_BOXES),--boxes-from $(EQ_DIR)/in/golden.v --boxes $(EQ_BOXES))
	cp $(EQ_DIR)/in/golden.v.boxes $(EQ_DIR)/in/boxes.v
else
	cp $(EQ_GOLDEN) $(EQ_DIR)/in/golden.v
	cp $(EQ_NETLIST) $(EQ_DIR)/in/net.v
	touch $(EQ_DIR)/in/boxes.v
endif
	{ echo "input_paths:"; \
	  echo "  - ['in/golden.v', 'in/boxes.v']"; \
	  echo "  - ['in/net.v', 'in/boxes.v']"; \
	  echo "verilog_design1_top: '$(EQ_TOP)'"; \
	  echo "verilog_design2_top: '$(EQ_TOP)'"; \
	  echo "liberty_files: [$(call EQ_QUOTED,$(EQ_CELLS) $(EQ_MACROS))]"; \
	  clocks=$$(for clock in $(EQ_CLOCKS); do \
	    grep -Eq "^ *input $$clock;" $(EQ_DIR)/in/golden.v && echo $$clock; done); \
	  echo "clock: [$$(echo $$clocks | sed 's/ /, /g')]"; \
	  if [ $$(echo $$clocks | wc -w) -gt 1 ]; then echo "control_rule: off"; fi; \
	  $(if $(EQ_GOLDEN), \
	    echo "registers: paired"; \
	    echo "ignored_cells: [$(call EQ_QUOTED,$(EQ_IGNORED))]";, \
	    echo "mode: replace"; \
	    echo "coarse_cells: true"; \
	    resets=$$(for reset in $(EQ_RESETS); do \
	      grep -Eq "^ *input $$reset;" $(EQ_DIR)/in/golden.v && echo "$$reset: 0"; done); \
	    if [ -n "$$resets" ]; then \
	      echo "reset: {$$(echo $$resets | sed 's/: 0 /: 0, /g')}"; echo "reset_cycles: $(EQ_RESET_CYCLES)"; fi; \
	    if grep -Eq '^(x|undriven|full_case|parallel_case) ' $(EQ_DIR)/in/findings.txt; then \
	      echo "golden_x: dont_care"; else echo "golden_x: free"; fi;) \
	  $(if $(wildcard $(EQ_HINTS)),echo "hints: ['$(abspath $(EQ_HINTS))']";) \
	  echo "report_json: report.json"; \
	  echo "log_file: eqcheck.log"; \
	  echo "threads: $(EQ_THREADS)"; \
	  echo "budget_wall_s: $(EQ_WALL)"; \
	} > $(EQ_DIR)/job.yaml
	cd $(EQ_DIR) && started=$$(date +%s); \
	$(EQUIV) --config job.yaml > eqcheck.out 2>&1; status=$$?; \
	seconds=$$(( $$(date +%s) - started )); \
	case $$status in \
	  0) answer="equivalent";; \
	  1) answer="NOT equivalent";; \
	  2) answer="no answer within $(EQ_WALL) s";; \
	  3) answer="netlist refused";; \
	  4) answer="job, library or golden refused";; \
	  *) answer="could not run";; \
	esac; \
	echo "$$status $$seconds $$answer" > result.txt; \
	echo "eqcheck: $$answer (exit $$status, $$seconds s), see $(EQ_DIR)/eqcheck.log"; \
	tail -n 3 eqcheck.out; \
	exit $$status

# Gate-level runs take the cell models without their timing
GATE_SIM_OPTIONS ?= -nospecify
