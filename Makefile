# Suncheon-OOE build, lint and test entry points.

BUILD_DIR   ?= build
JOBS        ?= $(shell nproc)
TOP         := ooe_core
RTL_F       := rtl/ooe_core.f
CHECKERS_F  := $(wildcard rtl/*/checkers.f)
RTL_FILES   := $(wildcard rtl/*/*.v rtl/*/*.sv rtl/include/*.vh rtl/*.f rtl/*/*.f)
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys

UNIT_TEST_TARGETS :=
LINT_TARGETS      :=
TOP_TEST_TARGETS  := test-top

.PHONY: all ci lint lint-verilator lint-slang elab test unit-tests clean help

all: lint elab test

# The test targets build several simulators each, so they run in parallel.
ci:
	$(MAKE) lint
	$(MAKE) elab
	$(MAKE) -j3 test
	$(MAKE) formal
	$(MAKE) mutants

help:
	@echo "make lint    Verilator -Wall and slang on the default build"
	@echo "make elab    Yosys elaboration: no latch, loop, undriven or multiply driven net"
	@echo "make test    unit and top-level tests"
	@echo "make mutants one-line RTL faults against the tests of the units listed in dv/mutants/ci_units.txt"
	@echo "make model   Murphi models of the replay protocol (outside CI)"

# ---------------------------------------------------------------------------
# LINT
# ---------------------------------------------------------------------------
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module $(TOP)
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) $(addprefix -f ,$(CHECKERS_F)) --top-module $(TOP) -Wno-fatal --assert > /dev/null

lint-slang:
	$(SLANG) -f $(RTL_F) --top $(TOP) -Werror
	$(SLANG) -f $(RTL_F) $(addprefix -f ,$(CHECKERS_F)) --top $(TOP) > /dev/null

# ---------------------------------------------------------------------------
# ELABORATION
# ---------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD_DIR)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD_DIR)/elab/elab.log -c syn/ooe_elab.tcl
	@echo "elab: no latch, combinational loop, undriven or multiply driven net in $(TOP)"

# ---------------------------------------------------------------------------
# TESTS
# ---------------------------------------------------------------------------
-include mk/*.mk

# unit lint targets that the included files add
lint: $(LINT_TARGETS)

unit-tests: $(UNIT_TEST_TARGETS)

test: unit-tests $(TOP_TEST_TARGETS)

clean:
	rm -rf $(BUILD_DIR)

# ---------------------------------------------------------------------------
# MUTANTS
# ---------------------------------------------------------------------------
.PHONY: mutants mutants-draw mutant-eqy-m10

# Draws new rows into the committed table; run only to extend the table, and
# commit the table before any of the new rows is run.
MUTANT_COUNT ?= 30
MUTANT_UNITS ?=

mutants-draw:
	python3 dv/mutants/ooe_draw_mutants.py --count $(MUTANT_COUNT) $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS))

mutants:
	python3 dv/mutants/ooe_run_mutants.py --jobs 4 --timeout 2400 --work $(BUILD_DIR)/mutants

# M10 changes only the reset value of dirty bits, which are never read while
# their line is invalid, so it is checked for equivalence by eqy rather than
# by a test. The configuration reads the mutated file from build/eqy/m10.
mutant-eqy-m10:
	@mkdir -p build/eqy/m10
	python3 dv/mutants/ooe_run_mutants.py --write M10 build/eqy/m10/ooe_dcache_tags.v
	rm -f build/eqy/m10/work/PASS
	TMPDIR=/tmp eqy -f -j 2 -d build/eqy/m10/work dv/mutants/eqy/m10_dirty_reset.eqy > build/eqy/m10/eqy.log 2>&1 \
	  || { tail -n 20 build/eqy/m10/eqy.log; echo "mutant-eqy-m10: 0 passed, 1 failed"; exit 1; }
	@if [ -f build/eqy/m10/work/PASS ]; then echo "mutant-eqy-m10: 1 passed, 0 failed"; \
	  else tail -n 20 build/eqy/m10/eqy.log; echo "mutant-eqy-m10: 0 passed, 1 failed"; exit 1; fi
