# Suncheon-OOE build, lint and test entry points.

BUILD_DIR   ?= build
JOBS        ?= $(shell nproc)
TOP         := ooe_core
RTL_F       := rtl/ooe_core.f
CHECKERS_F  := $(wildcard rtl/*/checkers.f)
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys

UNIT_TEST_TARGETS :=
TOP_TEST_TARGETS  :=

.PHONY: all ci lint lint-verilator lint-slang elab test unit-tests clean help

all: lint elab test

ci: lint elab test

help:
	@echo "make lint    Verilator -Wall and slang on the default build"
	@echo "make elab    Yosys elaboration: no latch, loop, undriven or multiply driven net"
	@echo "make test    unit and top-level tests"
	@echo "make model   Murphi models of the replay protocol (outside CI)"

# ---------------------------------------------------------------------------
# LINT
# ---------------------------------------------------------------------------
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module $(TOP)
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) $(addprefix -f ,$(CHECKERS_F)) --top-module $(TOP) -Wno-fatal --assert > /dev/null

lint-slang:
	$(SLANG) -f $(RTL_F) --top $(TOP) -Weverything -Wno-unused-but-set-variable --error-limit=50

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

unit-tests: $(UNIT_TEST_TARGETS)

test: unit-tests $(TOP_TEST_TARGETS)

clean:
	rm -rf $(BUILD_DIR)
