# Turangi-LLR build targets

SHELL := /bin/bash
BUILD_DIR ?= build
RTL_FILES := $(shell sed -n 's/^\(rtl\/[^ ]*\.v\)$$/\1/p' rtl/tlr.f)
MACRO_MODELS := dv/models/fakeram7_256x256.v dv/models/fakeram7_256x32.v

.PHONY: all lint lint-verilator lint-slang elab testbench test coverage model formal formal-deep synth budget pnr pnr-top gls mutants clean

all: lint elab test

lint: lint-verilator lint-slang

# Lint the released build and the reduced proof build
lint-verilator:
	@echo "lint: verilator -Wall, SEQ_W=8 WINDOW=64"
	verilator --lint-only -Wall -Irtl --top-module tlr_top $(RTL_FILES) $(MACRO_MODELS)
	@echo "lint: verilator -Wall, SEQ_W=4 WINDOW=4"
	verilator --lint-only -Wall -Irtl --top-module tlr_top -GSEQ_W=4 -GWINDOW=4 $(RTL_FILES) $(MACRO_MODELS)

lint-slang:
	@echo "lint: slang"
	slang --top tlr_top -Irtl $(RTL_FILES) $(MACRO_MODELS)
	slang --top tlr_top -Irtl -GSEQ_W=4 -GWINDOW=4 $(RTL_FILES) $(MACRO_MODELS)

elab:
	@mkdir -p $(BUILD_DIR)/elab
	bash scripts/elab.sh $(BUILD_DIR)/elab

# Build both benches with line and cover point counters, so that make coverage
# reports on this run instead of simulating the lists again. make mutants
# builds with the same flags and object cache, so a mutant recompiles only the
# generated files that its changed line touches.
COVERAGE_FLAGS := --coverage-line --coverage-user
TB_ENV = TB_VERILATOR_FLAGS="$(COVERAGE_FLAGS)" CCACHE_DIR=$(abspath $(BUILD_DIR))/ccache \
  CCACHE_BASEDIR=$(abspath $(BUILD_DIR))

# Build the top-level testbench of make test without running it
testbench:
	$(TB_ENV) BUILD_DIR=$(abspath $(BUILD_DIR))/tb TB_BUILD_ONLY=1 bash scripts/run_tests.sh

test:
	python3 dv/tests/check_regs_header.py
	rm -rf $(BUILD_DIR)/unit_rbuf/coverage $(BUILD_DIR)/tb/coverage
	mkdir -p $(BUILD_DIR)/unit_rbuf/coverage $(BUILD_DIR)/tb/coverage
	BUILD_DIR=$(abspath $(BUILD_DIR))/unit_rbuf UNIT_VERILATOR_FLAGS="$(COVERAGE_FLAGS)" \
	  COVERAGE_DIR=$(abspath $(BUILD_DIR))/unit_rbuf/coverage bash dv/unit/rbuf/run.sh
	$(TB_ENV) BUILD_DIR=$(abspath $(BUILD_DIR))/tb COVERAGE_DIR=$(abspath $(BUILD_DIR))/tb/coverage \
	  bash scripts/run_tests.sh

coverage: test
	BUILD_DIR=$(abspath $(BUILD_DIR)) bash scripts/coverage.sh

model:
	MODEL_BUILD_DIR=$(abspath $(BUILD_DIR))/model bash model/run.sh

formal:
	BUILD_DIR=$(abspath $(BUILD_DIR))/formal bash scripts/formal.sh

# Deep bounded proofs and wrap witnesses, outside CI
formal-deep:
	BUILD_DIR=$(abspath $(BUILD_DIR))/formal-deep FORMAL_SET=deep bash scripts/formal.sh

synth:
	BUILD_DIR=$(abspath $(BUILD_DIR))/synth bash scripts/synth.sh

# Derive the unit port budgets in syn/unit_budget.tcl from the synthesized top,
# with the options of scripts/budget.py in BUDGET_OPTIONS
budget:
	BUILD_DIR=$(abspath $(BUILD_DIR))/budget $(if $(BUDGET_OPTIONS),BUDGET_OPTIONS="$(BUDGET_OPTIONS)") \
	  bash scripts/budget.sh

# Lay out the seven units of tlr_top, or those named in UNITS, and check all seven
pnr:
	BUILD_DIR=$(abspath $(BUILD_DIR))/pnr $(if $(UNITS),UNITS="$(UNITS)") bash scripts/pnr.sh

# Take the flat tlr_top to global routing and measure the nets between units
pnr-top:
	BUILD_DIR=$(abspath $(BUILD_DIR))/pnr-top bash scripts/pnr_top.sh

# Gate-level checks of the synthesized netlist, outside CI
gls:
	BUILD_DIR=$(abspath $(BUILD_DIR))/gls SYNTH_BUILD_DIR=$(abspath $(BUILD_DIR))/synth \
	  bash scripts/gls.sh

mutants:
	$(TB_ENV) BUILD_DIR=$(abspath $(BUILD_DIR))/mutants bash scripts/mutants.sh

clean:
	rm -rf $(BUILD_DIR)
