# Sweetgum-IST build and checks

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

# Design
TOP          ?= sgi_top
RTL_F        ?= rtl/sgi.f
RTL_SMALL_F  ?= rtl/sgi_small.f
LINT_WAIVERS ?= rtl/lint/verilator.vlt
MACROS       ?= fakeram_256x128 fakeram7_256x32
MACRO_MODELS ?= $(addprefix dv/models/,$(addsuffix .sv,$(MACROS)))

# Tests
TEST_LIST     ?= dv/tests/tests.list
KNOWN_FAILING ?= dv/tests/known_failing.txt
# Tests that fail only in the coverage build's simulator, beside those above
COVERAGE_KNOWN_FAILING ?= dv/tests/known_failing_coverage.txt
TEST_TIMEOUT  ?= 600
TESTS         ?=
JOBS          ?= $(shell nproc)

# Checks outside CI
MODEL_DIR       ?= dv/murphi
MODEL_TIMEOUT   ?= 300
MODEL_BUILD     ?= $(BUILD)/model
FORMAL_DIR      ?= dv/formal
FORMAL_TIMEOUT  ?= 2400
MUTANT_TABLE    ?= dv/mutants/mutants.tsv
MUTANT_SCRIPT   ?= dv/scripts/run_mutants.py
SELFTEST_FAULTS ?= dv/mutants/selftest_faults.tsv
COVERAGE_MIN    ?= 90
# Gate-level scan cores and the package that simulates them
CORES           ?= sgi_core_alu sgi_core_crc sgi_core_mac sgi_core_comp
# Decompressors and compactors, mapped like the cores but not fault-simulated
CODECS          ?= sgi_core_comp_codec
CORES_VENV      ?= $(BUILD)/cores/venv
KYUPY           ?= kyupy==0.0.5
# Every detected fault at the top level, outside CI
FAULTS_DIR      ?= $(BUILD)/faults
FAULT_SLICES    ?= 16
FAULT_TIMEOUT   ?= 1800
# Layout settings, and the blocks of them that make pnr lays out: the full
# build is far past 40,000 cells, so the small top, the fetch path and one
# channel instead. Neither is taken from the environment or the command
# line, so that make pnr always covers every block; make pnr-block lays out
# one of them.
override LAYOUT_CONFIG := syn/config.mk
override LAYOUT_BLOCKS := top fetch chan
GATE_F          ?= dv/gate/gate.f
GATE_TEST       ?= main_path

BUILD  ?= build
PYTHON ?= python3

include tools/flow.mk

.PHONY: all check-tools lint test elab model synth pnr pnr-block gate coverage formal mutants selftest-faults cores faults lbist-faults clean

all: lint test elab

# Tools of the machine image, which no package manager installs
CI_TOOLS = verilator verilator_coverage slang verible-verilog-format yosys sby eqy yices-smt2 $(CI_TEAM_TOOLS)

check-tools:
	@for tool in $(CI_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "check-tools: $$tool is missing; it comes with the machine image" >&2; exit 1; }; \
	done; \
	echo "check-tools: found $(CI_TOOLS)"

# Verilator and slang on both builds
lint:
	@echo "lint: verilator on $(RTL_F)"
	verilator --lint-only -Wall $(LINT_WAIVERS) -F $(RTL_F) --top-module $(TOP)
	@echo "lint: verilator on $(RTL_SMALL_F)"
	verilator --lint-only -Wall $(LINT_WAIVERS) -F $(RTL_SMALL_F) --top-module $(TOP)
	@echo "lint: slang on $(RTL_F)"
	slang --quiet -Werror -F $(RTL_F) --top $(TOP)
	@echo "lint: slang on $(RTL_SMALL_F)"
	slang --quiet -Werror -F $(RTL_SMALL_F) --top $(TOP)
	@echo "lint: verible-verilog-format on rtl/"
	for file in $(wildcard rtl/*.sv); do \
	  verible-verilog-format --verify $$file || { echo "lint: $$file is not in Verible's format" >&2; exit 1; }; \
	done
	@echo "lint: pass"

# Every test of the list, in parallel
test:
	$(PYTHON) dv/scripts/run_tests.py --sim '$(SIM_CMD)' --list $(TEST_LIST) \
	  --known $(KNOWN_FAILING) --out $(BUILD)/test --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  --random-state '$(SIM_RANDOM_STATE)' $(if $(TESTS),--only '$(TESTS)')

# Latches, loops and drivers in the elaborated design
elab:
	$(call ELAB_CMD,$(RTL_F),$(BUILD)/elab/full)
	$(call ELAB_CMD,$(RTL_SMALL_F),$(BUILD)/elab/small)

# Murphi models of the read protocol, outside CI
include dv/murphi/model.mk

# Synthesis inputs; a netlist is built again after any change of these
SYNTH_INPUTS = $(wildcard rtl/*.sv rtl/*.svh) $(RTL_F) $(RTL_SMALL_F) $(LAYOUT_CONFIG) \
  $(wildcard syn/*.sdc) $(wildcard tools/*.mk tools/*.tcl)

$(SYNTH_NETLIST): $(SYNTH_INPUTS)
	{ $(call SYNTH_CMD,full,$(SYNTH_DIR)); } || { rm -f $@; exit 1; }

$(PNR_DIR)/%/synth/1_2_yosys.v: $(SYNTH_INPUTS)
	{ $(call SYNTH_CMD,$*,$(PNR_DIR)/$*/synth); } || { rm -f $@; exit 1; }

LAYOUT_NETLISTS = $(foreach block,$(LAYOUT_BLOCKS),$(call LAYOUT_NETLIST,$(block)))

# Period of clk_i that synthesis and layout must meet, 320 MHz in the
# reference flow, and the uncertainties that syn/sgi.sdc gives every clock
override CLOCK_PERIOD_PS := 3125
override CLOCK_SETUP_UNCERTAINTY_PS := 80
override CLOCK_HOLD_UNCERTAINTY_PS := 40

empty :=
space := $(empty) $(empty)

# Commands that relax or cut timing, none of which the constraints may hold,
# and the Tcl commands that would run constraints from elsewhere
override TIMING_EXCEPTIONS := set_false_path set_multicycle_path set_max_delay set_min_delay \
  set_disable_timing set_case_analysis set_clock_groups set_timing_derate set_clock_latency \
  set_clock_transition set_max_time_borrow set_sense set_clock_sense set_data_check \
  set_clock_gating_check set_ideal_network set_ideal_latency set_ideal_transition \
  set_annotated_delay set_annotated_check set_logic_zero set_logic_one set_logic_dc \
  set_resistance set_load_unit read_sdf
override SDC_INDIRECTIONS := source read_sdc eval uplevel

# Stop when the constraints that a synthesis read hold a timing exception or
# read constraints from elsewhere: $(call SYNTH_SDC_CHECK,folder)
SYNTH_SDC_CHECK = sdc=$(1)/1_synth.sdc; \
  test -f $$sdc && test -s $$sdc || { echo "synth: no constraints $$sdc" >&2; exit 1; }; \
  status=0; exceptions=$$(grep -a -n -w -E '$(subst $(space),|,$(strip $(TIMING_EXCEPTIONS)))' $$sdc) || status=$$?; \
  test $$status -le 1 || { echo "synth: cannot read $$sdc" >&2; exit 1; }; \
  status=0; indirections=$$(grep -a -n -E '(^|[;[{])[[:space:]]*(::)?($(subst $(space),|,$(strip $(SDC_INDIRECTIONS))))([[:space:]]|$$)' $$sdc) || status=$$?; \
  test $$status -le 1 || { echo "synth: cannot read $$sdc" >&2; exit 1; }; \
  found=$$(printf '%s\n%s\n' "$$exceptions" "$$indirections" | grep -v -E '^([0-9]+:[[:space:]]*\#|$$)' || true); \
  if test -n "$$found"; then printf '%s\n' "$$found"; \
    echo "synth: the constraints hold a timing exception or read other constraints" >&2; exit 1; \
  else echo "synth: no timing exception in the constraints"; fi

# RAM macros of the full build, as name:count
override SYNTH_MACROS := fakeram_256x128:4 fakeram7_256x32:4

# Count the macros of a synthesis in its cell list: $(call SYNTH_MACRO_CHECK,folder)
SYNTH_MACRO_CHECK = status=0; \
  test -s $(1)/synth_stat.txt || { echo "synth: no cell list $(1)/synth_stat.txt" >&2; exit 1; }; \
  for entry in $(SYNTH_MACROS); do \
    macro=$${entry%%:*}; expected=$${entry\#*:}; \
    found=$$(awk -v macro=$$macro '$$NF == macro && $$1 ~ /^[0-9]+$$/ { sum += $$1 } END { print sum + 0 }' \
      $(1)/synth_stat.txt); \
    echo "synth: $$found of $$expected $$macro macros in the netlist"; \
    test "$$found" -eq "$$expected" || status=1; \
  done; \
  test $$status -eq 0 || { echo "synth: the netlist lacks RAM macros or has too many" >&2; exit 1; }

# Synthesis of the full design at the slow corner, its slack and its macros
synth: $(SYNTH_NETLIST)
	@status=0; \
	( $(call SYNTH_CHECK,$(SYNTH_DIR)) ) || status=1; \
	( $(call SYNTH_MACRO_CHECK,$(SYNTH_DIR)) ) || status=1; \
	( $(call SYNTH_SDC_CHECK,$(SYNTH_DIR)) ) || status=1; \
	exit $$status

# Stop unless a list of blocks is given and every block is one that
# syn/config.mk knows and that has a macro count below: $(call LAYOUT_BLOCK_CHECK,target,blocks)
LAYOUT_BLOCK_CHECK = \
  test -n "$(strip $(2))" || { echo "$(1): no layout block given (LAYOUT_BLOCKS is empty)" >&2; exit 1; }; \
  for block in $(2); do \
    $(MAKE) --no-print-directory -s -f $(LAYOUT_CONFIG) --eval 'sgi-block-known: ; @:' \
      SGI_BLOCK=$$block sgi-block-known > /dev/null 2>&1 || \
      { echo "$(1): $$block is not a block of $(LAYOUT_CONFIG)" >&2; exit 1; }; \
  done; \
  $(foreach block,$(2),test -n "$(LAYOUT_MACROS_$(block))" || \
    { echo "$(1): $(block) has no macro count (LAYOUT_MACROS_$(block)), so it is no layout block" >&2; exit 1; };)

# Layout of every block, then one result line each; a failed block does not
# stop the others
pnr:
	@$(call LAYOUT_BLOCK_CHECK,pnr,$(LAYOUT_BLOCKS))
	@status=0; \
	for block in $(LAYOUT_BLOCKS); do \
	  rm -f $(PNR_DIR)/$$block/result.txt; \
	  $(MAKE) --no-print-directory pnr-block LAYOUT_BLOCK=$$block || status=1; \
	done; \
	echo "pnr: results"; \
	for block in $(LAYOUT_BLOCKS); do \
	  if [ -s $(PNR_DIR)/$$block/result.txt ]; then cat $(PNR_DIR)/$$block/result.txt; \
	  else echo "pnr: $$block: FAIL (no result)"; status=1; fi; \
	done; \
	exit $$status

# Layout, timing at both corners, and equivalence of the routed netlist, of
# the block LAYOUT_BLOCK
LAYOUT_BLOCK ?= top
pnr-block: $(call LAYOUT_NETLIST,$(LAYOUT_BLOCK))
	@$(call LAYOUT_BLOCK_CHECK,pnr-block,$(LAYOUT_BLOCK))
	@echo "pnr: $(LAYOUT_BLOCK): synthesized, $$(grep -m1 -o '[0-9]* *[0-9.]* cells' \
	  $(call LAYOUT_SYNTH_DIR,$(LAYOUT_BLOCK))/synth_stat.txt)"
	@( $(call SYNTH_CHECK,$(call LAYOUT_SYNTH_DIR,$(LAYOUT_BLOCK))) ) || \
	  echo "pnr: $(LAYOUT_BLOCK): synthesis slack is negative or unreadable before layout; the routed timing is the check"
	@echo "pnr: $(LAYOUT_BLOCK): layout started at $$(date -u +%H:%M:%S), log $(PNR_DIR)/$(LAYOUT_BLOCK)/flow.log"; \
	start=$$(date +%s); flow_status=0; \
	( $(call LAYOUT_CMD,$(LAYOUT_BLOCK)) ) > $(PNR_DIR)/$(LAYOUT_BLOCK)/flow.log 2>&1 || flow_status=$$?; \
	echo "pnr: $(LAYOUT_BLOCK): layout took $$(( $$(date +%s) - start )) s, exit status $$flow_status"; \
	if [ $$flow_status -ne 0 ]; then tail -n 30 $(PNR_DIR)/$(LAYOUT_BLOCK)/flow.log; fi; \
	equivalence=not-run; \
	if [ -s $(call LAYOUT_ROUTED,$(LAYOUT_BLOCK)) ]; then \
	  start=$$(date +%s); \
	  if ( $(call EQ_CMD,$(LAYOUT_BLOCK)) ) > $(PNR_DIR)/$(LAYOUT_BLOCK)/eq.log 2>&1; \
	  then equivalence=pass; else equivalence=fail; fi; \
	  $(call EQ_SUMMARY,$(PNR_DIR)/$(LAYOUT_BLOCK)/eq.log); \
	  echo "pnr: $(LAYOUT_BLOCK): equivalence $$equivalence in $$(( $$(date +%s) - start )) s, log $(PNR_DIR)/$(LAYOUT_BLOCK)/eq.log"; \
	fi; \
	$(PYTHON) syn/check_layout.py --block $(LAYOUT_BLOCK) --flow-status $$flow_status \
	  --equivalence $$equivalence --reports $(call LAYOUT_REPORTS,$(LAYOUT_BLOCK)) \
	  --logs $(call LAYOUT_LOGS,$(LAYOUT_BLOCK)) --results $(call LAYOUT_RESULTS,$(LAYOUT_BLOCK)) \
	  --macros $(LAYOUT_MACROS_$(LAYOUT_BLOCK)) --period $(CLOCK_PERIOD_PS) \
	  --setup-uncertainty $(CLOCK_SETUP_UNCERTAINTY_PS) --hold-uncertainty $(CLOCK_HOLD_UNCERTAINTY_PS) \
	  --summary $(PNR_DIR)/$(LAYOUT_BLOCK)/result.txt

# RAM macros that each block must place
override LAYOUT_MACROS_top   := 0
override LAYOUT_MACROS_fetch := 8
override LAYOUT_MACROS_chan  := 0

# Check the block of pnr-block before anything of it is synthesized
ifneq ($(filter pnr-block,$(MAKECMDGOALS)),)
  ifeq ($(LAYOUT_MACROS_$(LAYOUT_BLOCK)),)
    $(error pnr-block: '$(LAYOUT_BLOCK)' is no layout block (it has no LAYOUT_MACROS_$(LAYOUT_BLOCK)))
  endif
endif

# One gate-level run, judged by its exit status and its result lines:
# $(call GATE_RUN,name,file list,netlist,top,plusargs)
GATE_DIR = $(BUILD)/gate
GATE_RUN = echo "gate: $(1) on $(3)"; status=0; \
  $(call GATE_CMD,$(2),$(3),$(4),$(5)) > $(GATE_DIR)/$(1).log 2>&1 || status=$$?; \
  grep -E '^(gate:|ERROR|RESULT|TEST)|checks' $(GATE_DIR)/$(1).log || true; \
  test $$status -eq 0 && grep -q '^TEST PASSED' $(GATE_DIR)/$(1).log && \
  ! grep -q -E '^(TEST FAILED|ERROR)' $(GATE_DIR)/$(1).log

# Testbench file list and top of each block's reset check
GATE_F_full   = $(GATE_F)
GATE_F_top    = dv/gate/gate_small.f
GATE_F_fetch  = dv/gate/gate_fetch.f
GATE_F_chan   = dv/gate/gate_chan.f
GATE_TB_full  = tb_sgi_gate
GATE_TB_top   = tb_sgi_gate
GATE_TB_fetch = tb_sgi_fetch_gate
GATE_TB_chan  = tb_sgi_chan_gate

# Synthesized netlists from unknown state: reset of the full build and of
# every layout block, then one top-level test on the full build; every run
# goes ahead even when one before it fails
gate: $(SYNTH_NETLIST) $(LAYOUT_NETLISTS)
	@$(call LAYOUT_BLOCK_CHECK,gate,$(LAYOUT_BLOCKS))
	@mkdir -p $(GATE_DIR); failed=""; \
	{ $(call GATE_RUN,reset_full,$(GATE_F_full),$(SYNTH_NETLIST),$(GATE_TB_full),); } || failed="$$failed reset_full"; \
	$(foreach block,$(LAYOUT_BLOCKS),{ $(call GATE_RUN,reset_$(block),$(GATE_F_$(block)),$(call LAYOUT_NETLIST,$(block)),$(GATE_TB_$(block)),); } || failed="$$failed reset_$(block)"; ) \
	{ $(call GATE_RUN,$(GATE_TEST),$(GATE_F),$(SYNTH_NETLIST),tb_sgi_top,+TEST=$(GATE_TEST)); } || failed="$$failed $(GATE_TEST)"; \
	if [ -n "$$failed" ]; then echo "gate: FAIL:$$failed"; exit 1; fi; \
	echo "gate: pass"

# Line and branch coverage of the RTL and the cover points, from the test list
COVERAGE_DIR    = $(BUILD)/coverage
COVERAGE_POINTS = dv/tb/sgi_coverage.svh
# Leave the model's C++ unoptimized: compiling the top-level testbench takes longer than all its runs
COVERAGE_BUILD  = verilator --binary --timing --assert --coverage-line --coverage-user \
  -Wno-lint -Wno-style --quiet-exit -MAKEFLAGS OPT_FAST=-O0
COVERAGE_RUN    = $(PYTHON) $(abspath dv/scripts/coverage_run.py) run \
  --out $(abspath $(COVERAGE_DIR)) --root $(CURDIR) --top {top} --filelist {filelist} --seed {seed} \
  -- {plusargs}
COVERAGE_ONLY   = $(if $(TESTS),--only '$(TESTS)')
# Solve randomize() with yices: the simulator's default z3 takes about three times as long here
COVERAGE_SOLVER = yices-smt2 --incremental

coverage:
	@command -v $(firstword $(COVERAGE_SOLVER)) >/dev/null || \
	  { echo "coverage: the constraint solver $(firstword $(COVERAGE_SOLVER)) is not installed" >&2; exit 1; }
	@rm -rf $(COVERAGE_DIR)/runs; status=0; \
	$(PYTHON) dv/scripts/coverage_run.py build --verilator '$(COVERAGE_BUILD)' --list $(TEST_LIST) \
	  --out $(COVERAGE_DIR) --jobs $(JOBS) $(COVERAGE_ONLY) || status=1; \
	VERILATOR_SOLVER='$(COVERAGE_SOLVER)' \
	$(PYTHON) dv/scripts/run_tests.py --sim '$(COVERAGE_RUN)' --list $(TEST_LIST) \
	  --known $(KNOWN_FAILING),$(COVERAGE_KNOWN_FAILING) --out $(COVERAGE_DIR)/runs --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  --random-state '+verilator+rand+reset+2' $(COVERAGE_ONLY) || status=1; \
	$(PYTHON) dv/scripts/coverage_check.py --runs $(COVERAGE_DIR)/runs --list $(TEST_LIST) \
	  --known $(KNOWN_FAILING),$(COVERAGE_KNOWN_FAILING) --expect $(RTL_F) --cover-points $(COVERAGE_POINTS) \
	  --min $(COVERAGE_MIN) $(COVERAGE_ONLY) || status=1; \
	exit $$status

# Proofs on the small build
formal:
	@jobs="$(wildcard $(FORMAL_DIR)/*.sby)"; \
	if [ -z "$$jobs" ]; then echo "formal: no proof job (*.sby) in $(FORMAL_DIR)" >&2; exit 1; fi; \
	mkdir -p $(BUILD)/formal; \
	for job in $$jobs; do \
	  name=$$(basename $$job .sby); \
	  echo "formal: $$name started"; \
	  ( status=0; timeout $(FORMAL_TIMEOUT) sby -f -d $(BUILD)/formal/$$name $$job \
	      > $(BUILD)/formal/$$name.log 2>&1 || status=$$?; \
	    echo $$status > $(BUILD)/formal/$$name.status ) & \
	done; \
	wait; \
	failed=0; \
	for job in $$jobs; do \
	  name=$$(basename $$job .sby); \
	  status=$$(cat $(BUILD)/formal/$$name.status); \
	  grep -h "summary: Elapsed clock\|DONE" $(BUILD)/formal/$$name.log | sed "s/^/formal: $$name: /"; \
	  if [ "$$status" = 124 ]; then echo "formal: $$name ran out of time ($(FORMAL_TIMEOUT) s)" >&2; failed=1; \
	  elif [ "$$status" != 0 ] || ! grep -q "DONE (PASS" $(BUILD)/formal/$$name.log; then \
	    echo "formal: $$name did not pass" >&2; failed=1; fi; \
	done; \
	exit $$failed

# Planted faults, each run against the test that should catch it
mutants:
	@test -f $(MUTANT_TABLE) || { echo "mutants: no mutant table $(MUTANT_TABLE)" >&2; exit 1; }
	@test -f $(MUTANT_SCRIPT) || { echo "mutants: no mutant runner $(MUTANT_SCRIPT)" >&2; exit 1; }
	$(PYTHON) $(MUTANT_SCRIPT) --table $(MUTANT_TABLE) --sim '$(SIM_CMD)' --list $(TEST_LIST) \
	  --out $(BUILD)/mutants --jobs $(JOBS)

# Deliberate faults of the compare datapath against the self-test's known
# answer, outside CI: each must change the answer
selftest-faults:
	@test -f $(SELFTEST_FAULTS) || { echo "selftest-faults: no table $(SELFTEST_FAULTS)" >&2; exit 1; }
	$(PYTHON) $(MUTANT_SCRIPT) --table $(SELFTEST_FAULTS) --sim '$(SIM_CMD)' --list $(TEST_LIST) \
	  --out $(BUILD)/selftest_faults --jobs $(JOBS)

# Gate-level scan cores: map each with Yosys into $(BUILD)/cores, with kyupy in its own venv
CORES_MAP = mkdir -p $(BUILD)/cores; \
  $(CORES_VENV)/bin/python -c 'import kyupy' 2>/dev/null || { \
    echo "cores: installing $(KYUPY) into $(CORES_VENV)"; \
    $(PYTHON) -m venv $(CORES_VENV) && $(CORES_VENV)/bin/pip install -q '$(KYUPY)'; }; \
  for core in $(CORES) $(CODECS); do \
    echo "cores: mapping dv/cores/$$core.v"; \
    yosys -q -l $(BUILD)/cores/$$core.log -p "read_verilog dv/cores/$$core.v; \
      hierarchy -top $$core; script dv/cores/map.ys; \
      write_verilog -noattr $(BUILD)/cores/$$core.v" || exit 1; \
  done

# The test cases of the cores from kyupy, stored patterns and logic BIST
cores:
	@$(CORES_MAP)
	$(CORES_VENV)/bin/python dv/scripts/gen_core_cases.py --netlists $(BUILD)/cores \
	  --out dv/tests/cases $(CORES)
	$(CORES_VENV)/bin/python dv/scripts/gen_lbist_cases.py --netlists $(BUILD)/cores \
	  --out dv/tests/cases $(CORES)

# Every detected fault of every core in bit mode, FAULT_SLICES simulations of
# sixteen channels a round; every fault must match kyupy
FAULT_CASES = $(abspath $(FAULTS_DIR)/cases)
FAULT_LIST  = $(FAULTS_DIR)/faults.list

faults:
	@$(CORES_MAP)
	$(CORES_VENV)/bin/python dv/scripts/gen_core_cases.py --netlists $(BUILD)/cores \
	  --out $(FAULT_CASES) --all-faults $(CORES)
	@for slice in $$(seq 0 $$(($(FAULT_SLICES) - 1))); do \
	  echo "faults_$$slice tb_sgi_top dv/tb/tb.f $$((slice + 1)) +TEST=cores_bit_faults" \
	    "+CASES=$(FAULT_CASES) +SLICE=$$slice +SLICES=$(FAULT_SLICES)"; \
	done > $(FAULT_LIST)
	@rm -rf $(FAULTS_DIR)/runs; status=0; start=$$(date +%s); \
	$(PYTHON) dv/scripts/run_tests.py --sim '$(SIM_CMD)' --list $(FAULT_LIST) --known /dev/null \
	  --out $(FAULTS_DIR)/runs --jobs $(JOBS) --timeout $(FAULT_TIMEOUT) || status=1; \
	echo "faults: simulations took $$(( $$(date +%s) - start )) s"; \
	for core in $(CORES); do \
	  total=$$(grep -c '^fault ' $(FAULT_CASES)/$$core.case); \
	  matched=$$({ cat $(FAULTS_DIR)/runs/faults_*/sim.log 2>/dev/null || true; } | awk -v core="$$core:" \
	    '$$1 == "RESULT" && $$3 == core && $$5 == "of" { sum += $$4 } END { print sum + 0 }'); \
	  echo "faults: $$core: $$matched of $$total detected faults matched kyupy"; \
	  test "$$matched" -eq "$$total" || status=1; \
	  all_total=$$(( $${all_total:-0} + total )); all_matched=$$(( $${all_matched:-0} + matched )); \
	done; \
	echo "faults: $$all_matched of $$all_total detected faults matched kyupy in all"; \
	exit $$status

# The core-mode logic BIST block of every core with every fault that changes a
# capture, FAULT_SLICES simulations; every signature must match the generator
LBIST_FAULTS_DIR  ?= $(BUILD)/lbist_faults
LBIST_PATTERNS    ?= 256
LBIST_FAULT_CASES  = $(abspath $(LBIST_FAULTS_DIR)/cases)
LBIST_FAULT_LIST   = $(LBIST_FAULTS_DIR)/faults.list

lbist-faults:
	@$(CORES_MAP)
	$(CORES_VENV)/bin/python dv/scripts/gen_lbist_cases.py --netlists $(BUILD)/cores \
	  --out $(LBIST_FAULT_CASES) --all-faults --core-patterns $(LBIST_PATTERNS) $(CORES)
	@for slice in $$(seq 0 $$(($(FAULT_SLICES) - 1))); do \
	  echo "lbist_faults_$$slice tb_sgi_top dv/tb/tb.f $$((slice + 1)) +TEST=cores_lbist_faults" \
	    "+CASES=$(LBIST_FAULT_CASES) +SLICE=$$slice +SLICES=$(FAULT_SLICES)"; \
	done > $(LBIST_FAULT_LIST)
	@rm -rf $(LBIST_FAULTS_DIR)/runs; status=0; start=$$(date +%s); \
	$(PYTHON) dv/scripts/run_tests.py --sim '$(SIM_CMD)' --list $(LBIST_FAULT_LIST) --known /dev/null \
	  --out $(LBIST_FAULTS_DIR)/runs --jobs $(JOBS) --timeout $(FAULT_TIMEOUT) || status=1; \
	echo "lbist-faults: simulations took $$(( $$(date +%s) - start )) s"; \
	for core in $(CORES); do \
	  case_file=$(LBIST_FAULT_CASES)/$${core}_lbist.case; \
	  total=$$(grep -c '^fault ' $$case_file); \
	  matched=$$({ cat $(LBIST_FAULTS_DIR)/runs/lbist_faults_*/sim.log 2>/dev/null || true; } | awk -v core="$$core:" \
	    '$$1 == "RESULT" && $$3 == core && $$5 == "of" { sum += $$4 } END { print sum + 0 }'); \
	  awk -v core=$$core -v matched=$$matched -v total=$$total '$$1 == "coverage" { \
	    printf "lbist-faults: %s: K %d, L %d: %d of %d faults (%.1f%%) change the signature, %d of the %d " \
	      "that the stored patterns detect; %d of %d matched the generator at the top level\n", \
	      core, $$2, $$3, $$5, $$4, 100 * $$5 / $$4, $$7, $$6, matched, total }' $$case_file; \
	  test "$$matched" -eq "$$total" || status=1; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)
