# Erinys-JET build

SHELL := /bin/bash

TOP ?= ery_l1calo
TOP_LIST ?= rtl/ery_l1calo.f
GL_TOP := ery_l1global
GL_LIST := rtl/ery_l1global.f
PRE_TOP := ery_l1pre
PRE_LIST := rtl/ery_l1pre.f
BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3

include tools/tools.mk
include syn/flow.mk

UNIT_LISTS := $(filter-out $(TOP_LIST) $(GL_LIST) $(PRE_LIST),$(wildcard rtl/ery_*.f)) $(wildcard syn/top/ery_*.f)
WEIGHT_SETS := anomaly_example
CASES := $(filter-out $(WEIGHT_SETS),$(notdir $(basename $(wildcard dv/tests/cases/*.json))))
TEST_LISTS := dv/tb/tests_long.txt dv/tests.txt $(wildcard dv/unit/*/tests.txt) dv/tb/tests.txt \
              dv/tb/tests_ring.txt dv/tb/tests_global.txt dv/tb/tests_chip.txt dv/tb/tests_pre.txt
LONG_LISTS := dv/tb/tests_ring_long.txt dv/tb/tests_chip_long.txt
LINT_WAIVERS := rtl/lint/waivers.vlt

.PHONY: all lint elab elab-one test test-long vectors synth pnr formal coverage mutants mutant-proofs \
	anomaly-scores clean

all: lint elab formal coverage mutants test

# Lint every shipped build and the layout wrappers
lint:
	@echo "lint: $(TOP_LIST)"
	verilator --lint-only -Wall $(LINT_WAIVERS) -f $(TOP_LIST) --top-module $(TOP)
	@echo "lint: $(TOP_LIST) with the bound checkers"
	verilator --lint-only -Wall $(LINT_WAIVERS) rtl/lint/checkers.vlt -f $(TOP_LIST) -f rtl/chk/checkers.f --top-module $(TOP)
	slang --quiet -f $(TOP_LIST) --top $(TOP)
	@echo "lint: $(GL_LIST)"
	verilator --lint-only -Wall $(LINT_WAIVERS) -f $(GL_LIST) --top-module $(GL_TOP)
	@echo "lint: $(GL_LIST) with the bound checkers"
	verilator --lint-only -Wall $(LINT_WAIVERS) rtl/lint/checkers.vlt -f $(GL_LIST) -f rtl/chk/gl_checkers.f --top-module $(GL_TOP)
	slang --quiet -f $(GL_LIST) --top $(GL_TOP)
	@echo "lint: $(PRE_LIST)"
	verilator --lint-only -Wall $(LINT_WAIVERS) -f $(PRE_LIST) --top-module $(PRE_TOP)
	@echo "lint: $(PRE_LIST) with the bound checkers"
	verilator --lint-only -Wall $(LINT_WAIVERS) rtl/lint/checkers.vlt -f $(PRE_LIST) -f rtl/chk/pre_checkers.f --top-module $(PRE_TOP)
	slang --quiet -f $(PRE_LIST) --top $(PRE_TOP)
	@set -e; for list in $(UNIT_LISTS); do \
	  unit=$$(basename $$list .f); \
	  echo "lint: $$list"; \
	  slang --quiet --allow-toplevel-iface-ports -f $$list --top $$unit; \
	done
	@echo "lint: clean"

# Read every top with the rules that refuse latches, loops and bad nets
elab:
	@echo "elab: $(TOP)"
	$(ELAB_CMD)
	@echo "elab: $(GL_TOP)"
	$(MAKE) --no-print-directory TOP=$(GL_TOP) TOP_LIST=$(GL_LIST) elab-one
	@echo "elab: $(PRE_TOP)"
	$(MAKE) --no-print-directory TOP=$(PRE_TOP) TOP_LIST=$(PRE_LIST) elab-one
	@echo "elab: clean"

elab-one:
	$(ELAB_CMD)

# Generate the vectors of every case, one job per case
VECTORS := build/vectors
MODEL_SOURCES := $(wildcard dv/model/*.py)

vectors:
	@$(MAKE) --no-print-directory -j$(JOBS) $(CASES:%=$(VECTORS)/%/expect.txt)

$(VECTORS)/%/expect.txt: dv/tests/cases/%.json $(MODEL_SOURCES)
	$(PYTHON) dv/model/gen_vectors.py --case $< --out $(VECTORS)/$*

# Run every unit, model and top-level test
test: vectors
	$(PYTHON) dv/run_tests.py --sim '$(SIM_CMD)' --jobs $(JOBS) --logs $(BUILD)/test $(TEST_LISTS)

# Run the further ring cases, which CI leaves out
test-long: vectors
	$(PYTHON) dv/run_tests.py --sim '$(SIM_CMD)' --jobs $(JOBS) --logs $(BUILD)/test-long $(LONG_LISTS)

# Prove the sorter, the overlap matrix, the readout path, the global merge, the prescale
# counter and the global crossing queue at small sizes, and the preprocessor's peak finder, link
# frames and spy port
FORMAL_PROOFS := sort olr readout gl_merge gl_prescale gl_input pre_peak pre_frames pre_spy

formal:
	@mkdir -p $(BUILD)
	@status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  BUILD=$(abspath $(BUILD)) sh dv/formal/$$proof/run.sh > $(BUILD)/formal_$$proof.log 2>&1 & \
	done; \
	for proof in $(FORMAL_PROOFS); do wait -n || status=1; done; \
	cat $(addprefix $(BUILD)/formal_,$(addsuffix .log,$(FORMAL_PROOFS))); \
	if [ $$status = 0 ]; then echo "formal: every proof passed"; else echo "formal: a proof failed"; fi; \
	exit $$status

# Measure line, branch and cover-point coverage of the RTL
coverage:
	$(PYTHON) scripts/coverage.py --jobs $(JOBS)

# Run each deliberate test bug of the mutation table against its test (MUTANTS names a few)
mutants:
	$(PYTHON) scripts/run_mutants.py --sim '$(SIM_CMD)' --jobs $(JOBS) $(if $(MUTANTS),--only $(MUTANTS))

# Prove the survivors recorded as equivalent, which CI leaves out (PROOFS names a few)
mutant-proofs:
	ERY_EQ_MUTANT='$(EQ_MUTANT_CMD)' dv/mutants/proofs/run.sh $(PROOFS)

# Regenerate the example anomaly weights, compare them with the committed set and print the score distributions
anomaly-scores:
	@mkdir -p $(BUILD)
	$(PYTHON) scripts/anomaly_weights.py --out $(BUILD)/anomaly_example.json
	@diff -u dv/tests/cases/anomaly_example.json $(BUILD)/anomaly_example.json || \
	  { echo "anomaly-scores: the committed weight set differs from the generator's"; exit 1; }
	@echo "anomaly-scores: the committed weight set matches the generator's"

# Remove the build folder but keep the Python environment in it
clean:
	@if [ -d $(BUILD) ]; then find $(BUILD) -mindepth 1 -maxdepth 1 ! -name venv -exec rm -rf {} +; fi
