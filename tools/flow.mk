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

# Layout flow: OpenROAD-flow-scripts with the router in place of openroad
LAYOUT_DIR     = $(abspath $(BUILD)/pnr)
LAYOUT_FILE_F ?= $(RTL_F)
LAYOUT_MAKE    = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(LAYOUT_CONFIG)) WORK_HOME=$(LAYOUT_DIR) \
  SGI_FILE_LIST=$(abspath $(LAYOUT_FILE_F)) NUM_CORES=$(JOBS)
LAYOUT_STEP    = $(LAYOUT_DIR)/%s/asap7/$(TOP)/base
LAYOUT_RESULTS = $(subst %s,results,$(LAYOUT_STEP))
LAYOUT_REPORTS = $(subst %s,reports,$(LAYOUT_STEP))
LAYOUT_LOGS    = $(subst %s,logs,$(LAYOUT_STEP))

# Synthesis from the flow's own variables
SYNTH_DIR = $(abspath $(BUILD)/synth)
SYNTH_CMD = test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }; \
  rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR) && \
  $(LAYOUT_MAKE) vars > $(SYNTH_DIR)/vars.log && \
  cp $(subst %s,objects,$(LAYOUT_STEP))/vars.sh $(SYNTH_DIR)/vars.sh && status=0 && \
  ( source $(SYNTH_DIR)/vars.sh && \
    export RESULTS_DIR=$(SYNTH_DIR) REPORTS_DIR=$(SYNTH_DIR) PNR_TOOL=laypnr \
      SYNTH_GATESYN_STAGES=$(SYNTH_DIR)/stages && \
    $(GATESYN) --run-record $(SYNTH_DIR)/synth.run.json --orfs ) \
    > $(SYNTH_DIR)/synth.log 2>&1 || status=$$?; \
  $(PYTHON) tools/check_run_record.py --name synth --step 1_2_yosys --record $(SYNTH_DIR)/synth.run.json \
    --status $$status --log $(SYNTH_DIR)/synth.log && \
  grep -v '^generated-by' $(SYNTH_DIR)/synth_stat.txt | tail -4 && \
  awk '/slack/ { found = 1; print "synth: worst path " $$0; exit ($$NF < 0) } \
    END { if (!found) { print "synth: no path in the estimate"; exit 1 } }' $(SYNTH_DIR)/synth_estimate.txt

# Layout of the synthesized netlist to the end of the flow
LAYOUT_CMD = rm -rf $(LAYOUT_DIR) && \
  $(LAYOUT_MAKE) OPENROAD_EXE=$$(command -v $(LAYPNR)) \
    SYNTH_NETLIST_FILES=$(SYNTH_DIR)/1_2_yosys.v finish

# Equivalence of the routed netlist with the RTL
EQ_DIR = $(abspath $(BUILD)/eq)
EQ_CMD = rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)/in && \
  cp $(LAYOUT_RESULTS)/6_final.v $(EQ_DIR)/in/routed.v && \
  cp -r $(SYNTH_DIR)/stages $(EQ_DIR)/in/stages && \
  ( source $(SYNTH_DIR)/vars.sh && \
    $(GATESYN) ref --top $(TOP) $$(printf -- '--lib %s ' $$WC_LIB_FILES) \
      -o $(EQ_DIR)/in/reference.v --findings $(EQ_DIR)/in/reference.found -F $(abspath $(LAYOUT_FILE_F)) && \
    { echo "input_paths:"; \
      echo "  - ['in/reference.v', 'in/reference.v.boxes']"; \
      echo "  - ['in/routed.v', 'in/reference.v.boxes']"; \
      echo "verilog_design1_top: '$(TOP)'"; \
      echo "verilog_design2_top: '$(TOP)'"; \
      echo "liberty_files: [$$(printf "'%s', " $$WC_LIB_FILES | sed 's/, $$//')]"; \
      echo "mode: replace"; \
      echo "golden_x: free"; \
      echo "coarse_cells: true"; \
      echo "clock: ['clk_i']"; \
      echo "hints: ['in/stages']"; \
      echo "budget_wall_s: 3600"; \
      echo "report_json: 'report.json'"; } > $(EQ_DIR)/job.yaml ) && \
  cd $(EQ_DIR) && $(EQCHECK) --config job.yaml
