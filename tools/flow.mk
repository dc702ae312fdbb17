# Team tool commands, included by the Makefile

POPPY   ?= poppy
GATESYN ?= gatesyn
LAYPNR  ?= laypnr
EQCHECK ?= eqcheck

# Team tools that CI needs
CI_TEAM_TOOLS = $(POPPY) $(GATESYN)

# Settings that laypnr reads from its environment. Keep them from every
# command, also when given on the make command line, so that a layout cannot
# go on from an earlier design, a checkpoint or a deadline of another run,
# and takes its settings from syn/config.mk alone.
LAYPNR_SETTINGS = PNR_ECO_FROM PNR_DEADLINE PNR_CHECKPOINT PNR_SEED PNR_EFFORT \
  PNR_AREA_PER_PERIOD PNR_CLOSE_REACHABLE PNR_REGISTER_COPIES PNR_KEEP_MODULES \
  PNR_WIDE_LATE_NETS PNR_TIME_OPEN_INPUTS PNR_ALIGN_VIRTUAL_CLOCKS PNR_PORT_DERATES \
  PNR_AIM PNR_POWER_TEST
unexport $(LAYPNR_SETTINGS)
MAKEOVERRIDES := $(filter-out $(addsuffix =%,$(LAYPNR_SETTINGS)),$(MAKEOVERRIDES))

# Simulation; the test runner fills in the fields in braces. A run ends at
# its hundredth error, so that an assertion failing in every cycle cannot
# fill the disk before the testbench's watchdog ends it.
SIM_CMD = $(POPPY) sim --stop-after-errors 100 -F {filelist} --top {top} --seed {seed} {plusargs}

# Random start state of one module, for test list entries random_state=MODULE
SIM_RANDOM_STATE = --two-state=random:{seed} --two-state-module {module}

# Elaboration lint of one build: $(call ELAB_CMD,file list,folder)
ELAB_CMD = mkdir -p $(2) && rm -f $(2)/record.json && status=0 && \
  $(GATESYN) --run-record $(2)/record.json lint --top $(TOP) --rules chip --no-latches \
    --ours $(MACRO_MODELS) $(addprefix --blackbox ,$(MACROS)) -F $(1) \
    > $(2)/lint.log 2>&1 || status=$$?; \
  $(PYTHON) tools/check_run_record.py --name "elab $(1)" --step lint --record $(2)/record.json \
    --status $$status --require chip --require=--no-latches --check ran --check lint_rules \
    --log $(2)/lint.log

# Flow of OpenROAD-flow-scripts on one block of syn/config.mk: $(call FLOW_MAKE,block,folder)
FLOW_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(LAYOUT_CONFIG)) WORK_HOME=$(abspath $(2)) \
  SGI_BLOCK=$(1) NUM_CORES=$(JOBS)
FLOW_STEP = $(1)/%s/asap7/$(2)/base

# Synthesis from the flow's own variables: $(call SYNTH_CMD,block,folder)
SYNTH_CMD = test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }; \
  rm -rf $(2) && mkdir -p $(2) && \
  $(call FLOW_MAKE,$(1),$(2)/flow) vars > $(2)/vars.log && \
  cp $(subst %s,objects,$(call FLOW_STEP,$(2)/flow,$(1)))/vars.sh $(2)/vars.sh && status=0 && \
  ( source $(2)/vars.sh && \
    export RESULTS_DIR=$(2) REPORTS_DIR=$(2) PNR_TOOL=laypnr \
      SYNTH_GATESYN_TCL=$(abspath tools/synth_hooks.tcl) && \
    $(GATESYN) --run-record $(2)/synth.run.json --orfs ) \
    > $(2)/synth.log 2>&1 || status=$$?; \
  $(PYTHON) tools/check_run_record.py --name "synth $(1)" --step 1_2_yosys --record $(2)/synth.run.json \
    --status $$status --check netlist_written --log $(2)/synth.log && \
  grep -v '^generated-by' $(2)/synth_stat.txt | tail -4

# Worst slack of a synthesis over every path of the estimate and of the path
# report: $(call SYNTH_CHECK,folder). Every line that names a slack must give
# it as a number, and each report must hold at least one path.
SYNTH_SLACK_NUMBER = /^-?([0-9]+\.?[0-9]*|\.[0-9]+)([eE][-+]?[0-9]+)?$$/
SYNTH_WORST_SLACK = function take(slack, line) { \
    if (slack !~ $(SYNTH_SLACK_NUMBER)) { print "synth: slack is no number in " report ": " line; bad = 1; return } \
    if (!paths++ || slack + 0 < worst) { worst = slack + 0; worst_line = line } } \
  END { if (!paths) { print "synth: no path in " report; exit 1 } \
    print "synth: worst path of " report ": " worst_line; exit (bad || worst < 0) }
SYNTH_CHECK = status=0; \
  awk -v period='$(CLOCK_PERIOD_PS)' '/^Module [^ ]*: period / { found = 1; value = $$4; sub(/,$$/, "", value); \
      if (period == "" || value + 0 != period + 0) { print "synth: the estimate is timed at " value " ps, not at the period of clk_i (" period " ps)"; bad = 1 } } \
    END { if (!found) { print "synth: no clock period in the estimate" } exit (bad || !found) }' \
    $(1)/synth_estimate.txt || status=1; \
  awk -v report="the estimate" '$(SYNTH_WORST_SLACK) \
    /^Path |slack/ { if ($$(NF - 1) == "slack") take($$NF, $$0); \
      else { print "synth: unparsed path of the estimate: " $$0; bad = 1 } }' \
    $(1)/synth_estimate.txt || status=1; \
  awk -v report=synth_paths.txt '$(SYNTH_WORST_SLACK) \
    /^Endpoint / { endpoint = $$0; \
      if (match($$0, /, slack [^, ]*/)) take(substr($$0, RSTART + 8, RLENGTH - 8), $$0); \
      else { print "synth: path without a slack in synth_paths.txt: " $$0; bad = 1 } next } \
    /slack \(/ && $$2 == "slack" { take($$1, endpoint " (" $$1 " " $$2 " " $$3 ")"); next } \
    /slack/ { print "synth: unparsed line of synth_paths.txt: " $$0; bad = 1 }' \
    $(1)/synth_paths.txt || status=1; \
  test $$status -eq 0 || { echo "synth: negative slack, an unparsed slack, another clock period or no report in $(1)" >&2; exit 1; }

# Folders of the full synthesis and of each layout block: $(call LAYOUT_..,block)
SYNTH_DIR           = $(abspath $(BUILD)/synth)
SYNTH_NETLIST       = $(SYNTH_DIR)/1_2_yosys.v
PNR_DIR             = $(abspath $(BUILD)/pnr)
LAYOUT_SYNTH_DIR    = $(PNR_DIR)/$(1)/synth
LAYOUT_NETLIST      = $(PNR_DIR)/$(1)/synth/1_2_yosys.v
LAYOUT_DIR          = $(PNR_DIR)/$(1)/flow
LAYOUT_RESULTS      = $(subst %s,results,$(call FLOW_STEP,$(call LAYOUT_DIR,$(1)),$(1)))
LAYOUT_REPORTS      = $(subst %s,reports,$(call FLOW_STEP,$(call LAYOUT_DIR,$(1)),$(1)))
LAYOUT_LOGS         = $(subst %s,logs,$(call FLOW_STEP,$(call LAYOUT_DIR,$(1)),$(1)))
LAYOUT_ROUTED       = $(call LAYOUT_RESULTS,$(1))/6_final.v

# Layout of a block's synthesized netlist to the end of the flow: $(call LAYOUT_CMD,block)
LAYOUT_CMD = rm -rf $(call LAYOUT_DIR,$(1)) && \
  $(call FLOW_MAKE,$(1),$(call LAYOUT_DIR,$(1))) OPENROAD_EXE=$$(command -v $(LAYPNR)) \
    SYNTH_NETLIST_FILES=$(call LAYOUT_NETLIST,$(1)) finish

# Gate-level simulation with the PDK's cell models: $(call GATE_CMD,file list,netlist,top,plusargs)
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_CMD = test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set" >&2; exit 1; }; \
  $(POPPY) sim -F $(1) $(2) $(addprefix -v ,$(GATE_CELLS) $(MACRO_MODELS)) \
    -nospecify --timescale 1ns/1ps --top $(3) --seed 1 $(4)

# Equivalence of a block's routed netlist with its RTL: $(call EQ_CMD,block)
# The reference is written from the block's own flow variables, so that it
# reads the same sources, defines and top parameters as synthesis. Macros are
# black boxes on both sides and are compared at their pins.
EQ_DIR           = $(PNR_DIR)/$(1)/eq
EQ_SYNC_MODULE   = sgi_rst_sync
EQ_SYNC_REGISTER = u_rst_sync.sync_q
EQ_DESIGN_RESET  = {rst_ni: 0, rst_cut_ni: 0}
EQ_SYNC_RESET    = {rst_ni: 0}
EQ_BLOCK_RESET   = {rst_ni: 0}
# Blocks that hold the reset synchronizer, proved in two jobs (below)
EQ_SPLIT_BLOCKS  = top
# Memory of one proof. The largest block took about 1.3 GB. A proof that
# runs over ends with eqcheck's exit 2 (no answer), which fails.
EQ_BUDGET_RSS_GB = 8

# One job file: $(call EQ_JOB,reference,netlist,boxes,top,reset,report)
EQ_JOB = { echo "input_paths:"; \
  echo "  - ['in/$(1)', 'in/$(3)']"; \
  echo "  - ['in/$(2)', 'in/$(3)']"; \
  echo "verilog_design1_top: '$(4)'"; \
  echo "verilog_design2_top: '$(4)'"; \
  echo "liberty_files: $$libs"; \
  echo "mode: replace"; \
  echo "golden_x: free"; \
  echo "coarse_cells: true"; \
  echo "clock: ['clk_i']"; \
  echo "reset: $(5)"; \
  echo "reset_cycles: 3"; \
  echo "controls: plain"; \
  echo "threads: $(JOBS)"; \
  echo "budget_wall_s: 3600"; \
  echo "budget_rss_gb: $(EQ_BUDGET_RSS_GB)"; \
  echo "report_json: '$(6).json'"; }

# Reference of one block: $(call EQ_REFERENCE,block)
EQ_REFERENCE = rm -rf $(call EQ_DIR,$(1)) && mkdir -p $(call EQ_DIR,$(1))/in && \
  source $(call LAYOUT_SYNTH_DIR,$(1))/vars.sh && \
  libs="[$$(printf "'%s', " $$WC_LIB_FILES | sed 's/, $$//')]" && \
  ( export RESULTS_DIR=$(call EQ_DIR,$(1))/in REPORTS_DIR=$(call EQ_DIR,$(1))/in && \
    $(GATESYN) --orfs -ref $(call EQ_DIR,$(1))/in/reference.v ) > $(call EQ_DIR,$(1))/reference.log 2>&1

# A block without the synchronizer: one proof of the whole netlist
EQ_WHOLE_CMD = ( $(call EQ_REFERENCE,$(1)) && \
    cp $(call LAYOUT_ROUTED,$(1)) $(call EQ_DIR,$(1))/in/routed.v && \
    $(call EQ_JOB,reference.v,routed.v,reference.v.boxes,$$DESIGN_NAME,$(EQ_BLOCK_RESET),design) \
      > $(call EQ_DIR,$(1))/design.yaml ) && \
  cd $(call EQ_DIR,$(1)) && echo "pnr: $(1): equivalence of the routed netlist" && \
  $(EQCHECK) --config design.yaml

# A block with the synchronizer: two jobs split at its output (tools/eq_cut.py),
# the design with that output as an input, and the synchronizer alone
EQ_SPLIT_CMD = ( $(call EQ_REFERENCE,$(1)) && \
    $(GATESYN) ref --top $(EQ_SYNC_MODULE) $$(printf -- '--lib %s ' $$WC_LIB_FILES) \
      -o $(call EQ_DIR,$(1))/in/sync_reference.v --findings $(call EQ_DIR,$(1))/in/sync_reference.found \
      -I $(abspath rtl) $(abspath rtl/$(EQ_SYNC_MODULE).sv) && \
    $(PYTHON) tools/eq_cut.py --top $$DESIGN_NAME --register $(EQ_SYNC_REGISTER) \
      --reference $(call EQ_DIR,$(1))/in/reference.v --netlist $(call LAYOUT_ROUTED,$(1)) \
      --out $(call EQ_DIR,$(1))/in --sync-module $(EQ_SYNC_MODULE) --sync-ports clk_i rst_ni rst_no && \
    $(call EQ_JOB,reference_cut.v,routed_cut.v,reference.v.boxes,$$DESIGN_NAME,$(EQ_DESIGN_RESET),design) \
      > $(call EQ_DIR,$(1))/design.yaml && \
    $(call EQ_JOB,sync_reference.v,routed_sync.v,sync_reference.v.boxes,$(EQ_SYNC_MODULE),$(EQ_SYNC_RESET),sync) \
      > $(call EQ_DIR,$(1))/sync.yaml ) && \
  cd $(call EQ_DIR,$(1)) && echo "pnr: $(1): equivalence of the design, cut at the reset synchronizer" && \
  $(EQCHECK) --config design.yaml && \
  echo "pnr: $(1): equivalence of the reset synchronizer" && \
  $(EQCHECK) --config sync.yaml

EQ_CMD = $(if $(filter $(1),$(EQ_SPLIT_BLOCKS)),$(call EQ_SPLIT_CMD,$(1)),$(call EQ_WHOLE_CMD,$(1)))

# The step lines and verdicts of an equivalence log: $(call EQ_SUMMARY,log)
EQ_SUMMARY = grep -o -E '^pnr: .*|Verdict: [A-Z]+ \(exit [0-9]+\)' $(1) || true
