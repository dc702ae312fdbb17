# Team tool commands, included by the Makefile

POPPY   ?= poppy
GATESYN ?= gatesyn
LAYPNR  ?= laypnr
EQCHECK ?= eqcheck

# Team tools that CI needs
CI_TEAM_TOOLS = $(POPPY) $(GATESYN)

# Simulation; the test runner fills in the fields in braces
SIM_CMD = $(POPPY) sim -F {filelist} --top {top} --seed {seed} {plusargs}

# Random start state of one module, for test list entries random_state=MODULE
SIM_RANDOM_STATE = --two-state=random:{seed} --two-state-module {module}

# Elaboration lint of one build: $(call ELAB_CMD,file list,folder)
ELAB_CMD = mkdir -p $(2) && rm -f $(2)/record.json && status=0 && \
  $(GATESYN) --run-record $(2)/record.json lint --top $(TOP) --rules chip --no-latches \
    --ours $(MACRO_MODELS) $(addprefix --blackbox ,$(MACROS)) -F $(1) \
    > $(2)/lint.log 2>&1 || status=$$?; \
  $(PYTHON) tools/check_run_record.py --name "elab $(1)" --step lint --record $(2)/record.json \
    --status $$status --require chip --require=--no-latches --log $(2)/lint.log

# Flow of OpenROAD-flow-scripts on one build: $(call FLOW_MAKE,file list,folder)
FLOW_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(LAYOUT_CONFIG)) WORK_HOME=$(abspath $(2)) \
  SGI_FILE_LIST=$(abspath $(1)) NUM_CORES=$(JOBS)
FLOW_STEP = $(1)/%s/asap7/$(TOP)/base

# Synthesis from the flow's own variables: $(call SYNTH_CMD,file list,folder)
SYNTH_CMD = test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }; \
  rm -rf $(2) && mkdir -p $(2) && \
  $(call FLOW_MAKE,$(1),$(2)/flow) vars > $(2)/vars.log && \
  cp $(subst %s,objects,$(call FLOW_STEP,$(2)/flow))/vars.sh $(2)/vars.sh && status=0 && \
  ( source $(2)/vars.sh && \
    export RESULTS_DIR=$(2) REPORTS_DIR=$(2) PNR_TOOL=laypnr \
      SYNTH_GATESYN_TCL=$(abspath tools/synth_hooks.tcl) && \
    $(GATESYN) --run-record $(2)/synth.run.json --orfs ) \
    > $(2)/synth.log 2>&1 || status=$$?; \
  $(PYTHON) tools/check_run_record.py --name synth --step 1_2_yosys --record $(2)/synth.run.json \
    --status $$status --log $(2)/synth.log && \
  grep -v '^generated-by' $(2)/synth_stat.txt | tail -4

# Worst slack of a synthesis, by the estimate and by the path report: $(call SYNTH_CHECK,folder)
SYNTH_CHECK = status=0; \
  awk '/slack/ { found = 1; print "synth: worst path of the estimate: " $$0; exit ($$NF < 0) } \
    END { if (!found) { print "synth: no path in the estimate"; exit 1 } }' \
    $(1)/synth_estimate.txt || status=1; \
  awk -F', slack ' '/^Endpoint/ { found = 1; print "synth: worst path of synth_paths.txt: " $$0; \
    exit ($$2 < 0) } END { if (!found) { print "synth: no path in synth_paths.txt"; exit 1 } }' \
    $(1)/synth_paths.txt || status=1; \
  test $$status -eq 0 || { echo "synth: negative slack or no report in $(1)" >&2; exit 1; }

# Folders of the full synthesis and of the layout build
SYNTH_DIR        = $(abspath $(BUILD)/synth)
SYNTH_NETLIST    = $(SYNTH_DIR)/1_2_yosys.v
LAYOUT_SYNTH_DIR = $(abspath $(BUILD)/pnr/synth)
LAYOUT_DIR       = $(abspath $(BUILD)/pnr/flow)
LAYOUT_NETLIST   = $(LAYOUT_SYNTH_DIR)/1_2_yosys.v
LAYOUT_RESULTS   = $(subst %s,results,$(call FLOW_STEP,$(LAYOUT_DIR)))
LAYOUT_REPORTS   = $(subst %s,reports,$(call FLOW_STEP,$(LAYOUT_DIR)))
LAYOUT_LOGS      = $(subst %s,logs,$(call FLOW_STEP,$(LAYOUT_DIR)))

# Layout of the synthesized netlist to the end of the flow
LAYOUT_CMD = rm -rf $(LAYOUT_DIR) && \
  $(call FLOW_MAKE,$(LAYOUT_FILE_F),$(LAYOUT_DIR)) OPENROAD_EXE=$$(command -v $(LAYPNR)) \
    SYNTH_NETLIST_FILES=$(LAYOUT_NETLIST) finish

# Gate-level simulation with the PDK's cell models: $(call GATE_CMD,file list,netlist,top,plusargs)
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_CMD = test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set" >&2; exit 1; }; \
  $(POPPY) sim -F $(1) $(2) $(addprefix -v ,$(GATE_CELLS) $(MACRO_MODELS)) \
    -nospecify --timescale 1ns/1ps --top $(3) --seed 1 $(4)

# Equivalence of the routed netlist with the RTL, in two jobs split at the
# output of the reset synchronizer (tools/eq_cut.py): the design with that
# output as an input, and the synchronizer alone
EQ_DIR           = $(abspath $(BUILD)/pnr/eq)
EQ_SYNC_MODULE   = sgi_rst_sync
EQ_SYNC_REGISTER = u_rst_sync.sync_q
EQ_DESIGN_RESET  = {rst_ni: 0, rst_cut_ni: 0}
EQ_SYNC_RESET    = {rst_ni: 0}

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
  echo "report_json: '$(6).json'"; }

EQ_CMD = rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)/in && \
  ( source $(LAYOUT_SYNTH_DIR)/vars.sh && \
    libs="[$$(printf "'%s', " $$WC_LIB_FILES | sed 's/, $$//')]" && \
    $(GATESYN) ref --top $(TOP) $$(printf -- '--lib %s ' $$WC_LIB_FILES) \
      -o $(EQ_DIR)/in/reference.v --findings $(EQ_DIR)/in/reference.found -F $(abspath $(LAYOUT_FILE_F)) && \
    $(GATESYN) ref --top $(EQ_SYNC_MODULE) $$(printf -- '--lib %s ' $$WC_LIB_FILES) \
      -o $(EQ_DIR)/in/sync_reference.v --findings $(EQ_DIR)/in/sync_reference.found \
      -I $(abspath rtl) $(abspath rtl/$(EQ_SYNC_MODULE).sv) && \
    $(PYTHON) tools/eq_cut.py --top $(TOP) --register $(EQ_SYNC_REGISTER) \
      --reference $(EQ_DIR)/in/reference.v --netlist $(LAYOUT_RESULTS)/6_final.v --out $(EQ_DIR)/in \
      --sync-module $(EQ_SYNC_MODULE) --sync-ports clk_i rst_ni rst_no && \
    $(call EQ_JOB,reference_cut.v,routed_cut.v,reference.v.boxes,$(TOP),$(EQ_DESIGN_RESET),design) \
      > $(EQ_DIR)/design.yaml && \
    $(call EQ_JOB,sync_reference.v,routed_sync.v,sync_reference.v.boxes,$(EQ_SYNC_MODULE),$(EQ_SYNC_RESET),sync) \
      > $(EQ_DIR)/sync.yaml ) && \
  cd $(EQ_DIR) && echo "pnr: equivalence of the design, cut at the reset synchronizer" && \
  $(EQCHECK) --config design.yaml && \
  echo "pnr: equivalence of the reset synchronizer" && \
  $(EQCHECK) --config sync.yaml
