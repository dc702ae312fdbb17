# Sweetgum-IST build and checks

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

# Design
TOP          ?= sgi_top
RTL_F        ?= rtl/sgi.f
RTL_SMALL_F  ?= rtl/sgi_small.f
LINT_WAIVERS ?= rtl/lint/verilator.vlt
MACROS       ?= fakeram_256x128
MACRO_MODELS ?= $(addprefix dv/models/,$(addsuffix .sv,$(MACROS)))

# Tests
TEST_LIST     ?= dv/tests/tests.list
KNOWN_FAILING ?= dv/tests/known_failing.txt
TEST_TIMEOUT  ?= 600
TESTS         ?=
JOBS          ?= $(shell nproc)

# Checks outside CI
MODEL_DIR       ?= dv/murphi
MODEL_TIMEOUT   ?= 300
FORMAL_DIR      ?= dv/formal
MUTANT_TABLE    ?= dv/mutants/mutants.tsv
MUTANT_SCRIPT   ?= dv/scripts/run_mutants.py
COVERAGE_MIN    ?= 90
LAYOUT_CONFIG   ?= syn/config.mk

BUILD  ?= build
PYTHON ?= python3

include tools/flow.mk

.PHONY: all check-tools lint test elab model synth pnr coverage formal mutants clean

all: lint test elab

# Tools of the machine image, which no package manager installs
CI_TOOLS = verilator slang $(CI_TEAM_TOOLS)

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

# Murphi models of the read protocol
model:
	@models="$(wildcard $(MODEL_DIR)/*.m)"; \
	if [ -z "$$models" ]; then echo "model: no Murphi model in $(MODEL_DIR)" >&2; exit 1; fi; \
	command -v rumur >/dev/null || { echo "model: rumur is not installed (Debian package rumur)" >&2; exit 1; }; \
	mkdir -p $(BUILD)/model; \
	for model in $$models; do \
	  name=$$(basename $$model .m); \
	  echo "model: $$name"; \
	  rumur --output $(BUILD)/model/$$name.c $$model; \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  status=0; timeout $(MODEL_TIMEOUT) $(BUILD)/model/$$name > $(BUILD)/model/$$name.log 2>&1 || status=$$?; \
	  tail -n 5 $(BUILD)/model/$$name.log; echo; \
	  if [ $$status -ne 0 ]; then echo "model: $$name failed (exit $$status, 124 is a time-out)" >&2; exit 1; fi; \
	done

# Synthesis of the full design at the slow corner
synth:
	@test -f rtl/$(TOP).sv || { echo "synth: rtl/$(TOP).sv does not exist" >&2; exit 1; }
	$(SYNTH_CMD)

# Layout, timing at both corners, and equivalence of the routed netlist
pnr: synth
	$(LAYOUT_CMD)
	$(PYTHON) syn/check_layout.py --reports $(LAYOUT_REPORTS) --logs $(LAYOUT_LOGS) \
	  --results $(LAYOUT_RESULTS)
	$(EQ_CMD)

# Line and branch coverage of the RTL from the test list
COVERAGE_SIM_CMD = verilator --binary --timing --assert --coverage-line --coverage-user \
  -Wno-lint -Wno-style -F {filelist} --top-module {top} -Mdir obj --quiet-exit \
  && ./obj/V{top} +verilator+seed+{seed} {plusargs}

coverage:
	$(PYTHON) dv/scripts/run_tests.py --sim '$(COVERAGE_SIM_CMD)' --list $(TEST_LIST) \
	  --known $(KNOWN_FAILING) --out $(BUILD)/coverage --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  --random-state '+verilator+rand+reset+2'
	verilator_coverage --write-info $(BUILD)/coverage/merged.info $(BUILD)/coverage/*/coverage.dat
	$(PYTHON) dv/scripts/coverage_check.py --info $(BUILD)/coverage/merged.info --under rtl \
	  --expect $(RTL_F) \
	  --min $(COVERAGE_MIN)

# Proofs on the small build
formal:
	@jobs="$(wildcard $(FORMAL_DIR)/*.sby)"; \
	if [ -z "$$jobs" ]; then echo "formal: no proof job (*.sby) in $(FORMAL_DIR)" >&2; exit 1; fi; \
	mkdir -p $(BUILD)/formal; \
	for job in $$jobs; do \
	  name=$$(basename $$job .sby); \
	  echo "formal: $$name"; \
	  sby -f -d $(BUILD)/formal/$$name $$job || { echo "formal: $$name did not pass" >&2; exit 1; }; \
	done

# Planted faults, each run against the test that should catch it
mutants:
	@test -f $(MUTANT_TABLE) || { echo "mutants: no mutant table $(MUTANT_TABLE)" >&2; exit 1; }
	@test -f $(MUTANT_SCRIPT) || { echo "mutants: no mutant runner $(MUTANT_SCRIPT)" >&2; exit 1; }
	$(PYTHON) $(MUTANT_SCRIPT) --table $(MUTANT_TABLE) --sim '$(SIM_CMD)' --list $(TEST_LIST) \
	  --out $(BUILD)/mutants --jobs $(JOBS)

clean:
	rm -rf $(BUILD)
