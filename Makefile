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
VERIBLE_FORMAT       ?= verible-verilog-format
VERIBLE_FORMAT_FLAGS := --column_limit=100
RULES_WAIVERS        := dv/scripts/ooe_rule_waivers.txt

UNIT_TEST_TARGETS :=
LINT_TARGETS      :=
LINT_UNIT_TARGETS :=
TOP_TEST_TARGETS  := test-top test-top-params
CI_TARGETS        := test mutants formal lint elab coverage

# Unit testbenches whose runs take seconds are compiled without optimization,
# which takes about a third of the compile time at the default -Os.
UNIT_OPT_FLAGS := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0

# Runtime objects of the simulators are the same in every Verilator build, so
# ccache compiles them once per run when it is installed.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
endif

.PHONY: all ci lint lint-verilator lint-slang lint-format lint-rules lint-units elab test unit-tests clean help

all: lint elab test

# CI TIER
# Every target runs in parallel under one job limit, even after a failure,
# and the closing line sums their counts. Each target's output is printed
# whole when it ends. The longest targets come first, so that they start
# first when the job limit is low. The test step is make test with coverage
# on, and the coverage step reports from its data once it ends.
CI_GOAL_test     := test-coverage
CI_GOAL_coverage := coverage-report

ci-coverage: ci-test

ci:
	@mkdir -p $(BUILD_DIR)/ci
	@rm -f $(BUILD_DIR)/ci/*.status
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(JOBS) --output-sync=target $(addprefix ci-,$(CI_TARGETS)); \
	status=$$?; \
	passed=0; failed=0; \
	for target in $(CI_TARGETS); do \
	  if [ -f $(BUILD_DIR)/ci/$$target.status ]; then \
	    read code seconds < $(BUILD_DIR)/ci/$$target.status; \
	  else \
	    code=1; seconds=0; \
	  fi; \
	  counts=$$(grep -E '^([a-z]+: )?[0-9]+ passed, [0-9]+ failed' $(BUILD_DIR)/ci/$$target.log 2>/dev/null \
	    | sed -E 's/^([a-z]+: )?([0-9]+) passed, ([0-9]+) failed.*/\2 \3/' \
	    | awk '{ p += $$1; f += $$2 } END { print p + 0, f + 0 }'); \
	  set -- $$counts; p=$$1; f=$$2; \
	  if [ $$p -eq 0 ] && [ $$f -eq 0 ]; then \
	    if [ $$code -eq 0 ]; then p=1; else f=1; fi; \
	  elif [ $$code -ne 0 ] && [ $$f -eq 0 ]; then \
	    f=1; \
	  fi; \
	  printf "ci: %-8s exit %d  %5d s  %d passed, %d failed\n" $$target $$code $$seconds $$p $$f; \
	  passed=$$((passed + p)); failed=$$((failed + f)); \
	done; \
	echo "ci: $$(( $$(date +%s) - start )) s with JOBS=$(JOBS)"; \
	echo "ci: $$passed passed, $$failed failed"; \
	test $$status -eq 0 && test $$failed -eq 0

# A step records its exit code and ends without error, so that the steps
# after it still run, and the closing lines count its failure from the record.
ci-%:
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory $(or $(CI_GOAL_$*),$*) > $(BUILD_DIR)/ci/$*.log 2>&1; \
	code=$$?; \
	echo "$$code $$(( $$(date +%s) - start ))" > $(BUILD_DIR)/ci/$*.status; \
	cat $(BUILD_DIR)/ci/$*.log; \
	echo "ci-$*: exit $$code after $$(( $$(date +%s) - start )) s"

help:
	@echo "make lint    Verilator -Wall and slang on the default build, Verible format, static rules"
	@echo "make elab    Yosys elaboration: no latch, loop, undriven or multiply driven net, and the rule queries"
	@echo "make ci      lint, elab, test with coverage, formal and mutants in parallel, then the coverage report (JOBS=$(JOBS))"
	@echo "make test    unit and top-level tests, and the parameter end points (use make -j)"
	@echo "make coverage  make test with coverage in its own build folder, and the report"
	@echo "make test-perf-params  replay programs at the all-low and all-high builds (outside CI)"
	@echo "make mutants one-line RTL faults against the tests of the units listed in dv/mutants/ci_units.txt"
	@echo "make model   Murphi models of the replay protocol (outside CI)"

# ---------------------------------------------------------------------------
# LINT
# ---------------------------------------------------------------------------
lint: lint-verilator lint-slang lint-format lint-rules

# Every test build compiles the bound checkers with Verilator, so lint reads
# them with slang only.
lint-verilator:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module $(TOP)

lint-slang:
	$(SLANG) -f $(RTL_F) --top $(TOP) -Werror
	$(SLANG) -f $(RTL_F) $(addprefix -f ,$(CHECKERS_F)) --top $(TOP) > /dev/null

# Every RTL file must come out of Verible unchanged. The bound checkers are
# left out, because Verible splits the arguments of $$past across lines.
lint-format:
	@status=0; count=0; \
	for file in $(wildcard rtl/*/*.v); do \
	  count=$$((count + 1)); \
	  $(VERIBLE_FORMAT) --verify $(VERIBLE_FORMAT_FLAGS) $$file > /dev/null 2>&1 \
	    || { echo "not formatted: $$file"; status=1; }; \
	done; \
	echo "lint-format: $$count files checked"; exit $$status

# Rules of the specification that Verible, Icarus, slang and git decide on the
# tracked files. A rule listed in dv/known_issues.txt is shown as XFAIL.
lint-rules:
	@mkdir -p $(BUILD_DIR)/rules
	@python3 dv/scripts/ooe_rules_lint.py $(BUILD_DIR)/rules $(RULES_WAIVERS) > $(BUILD_DIR)/rules/lint.log 2>&1; \
	  python3 dv/scripts/ooe_unit_known.py $(BUILD_DIR)/rules/lint.log dv/known_issues.txt

# ---------------------------------------------------------------------------
# ELABORATION
# ---------------------------------------------------------------------------
# The rule queries run on the same elaborated design and list their findings
# in $(BUILD_DIR)/elab/rules for ooe_rules_elab.py.
elab:
	@rm -rf $(BUILD_DIR)/elab/rules && mkdir -p $(BUILD_DIR)/elab/rules
	TMPDIR=/tmp OOE_RULES_DIR=$(BUILD_DIR)/elab/rules $(YOSYS) -q -l $(BUILD_DIR)/elab/elab.log \
	  -p 'tcl syn/ooe_elab.tcl; tcl dv/scripts/ooe_rules_elab.tcl'
	@echo "elab: no latch, combinational loop, undriven or multiply driven net in $(TOP)"
	@python3 dv/scripts/ooe_rules_elab.py $(BUILD_DIR)/elab/rules $(RULES_WAIVERS) > $(BUILD_DIR)/elab/rules.log 2>&1; \
	  python3 dv/scripts/ooe_unit_known.py $(BUILD_DIR)/elab/rules.log dv/known_issues.txt

# ---------------------------------------------------------------------------
# TESTS
# ---------------------------------------------------------------------------
# The coverage rules list the test targets of the other files in their
# prerequisites, so they are read last.
-include $(filter-out mk/coverage.mk,$(wildcard mk/*.mk))
-include mk/coverage.mk

# unit lint targets that the included files add: those at parameter values
# that the engine lint does not reach are in make lint, and those that repeat
# it at the default parameters are in make lint-units
lint: $(LINT_TARGETS)

lint-units: $(LINT_UNIT_TARGETS)

unit-tests: $(UNIT_TEST_TARGETS)

# The engine builds are the longest chain, so they start first.
test: $(TOP_TEST_TARGETS) unit-tests

clean:
	rm -rf $(BUILD_DIR)

# ---------------------------------------------------------------------------
# MUTANTS
# ---------------------------------------------------------------------------
.PHONY: mutants mutants-draw mutant-eqy-m03 mutant-eqy-m10

# Draws new rows into the committed table; run only to extend the table, and
# commit the table before any of the new rows is run.
MUTANT_COUNT ?= 30
MUTANT_UNITS ?=

mutants-draw:
	python3 dv/mutants/ooe_draw_mutants.py --count $(MUTANT_COUNT) $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS))

# Each mutant build runs Verilator with two jobs, so half of JOBS mutants run at a time.
MUTANT_JOBS ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))

# Every test run of the mutants, the unmutated ones included, adds these
# variables. A mutant run stops at its first failure, so the simulators are
# compiled without optimization, and Verilator writes ungrouped C++ files so
# that ccache reuses the objects that a mutant leaves unchanged.
MUTANT_MAKE_ARGS := DV_JOBS=1 ISSUE_JOBS=1 OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 \
	VERILATOR="verilator --output-groups 0"

mutants:
	python3 dv/mutants/ooe_run_mutants.py --jobs $(MUTANT_JOBS) --timeout 2400 --work $(BUILD_DIR)/mutants \
	  --make-args '$(MUTANT_MAKE_ARGS)'

# EQUIVALENCE PROOFS
# Mutants that no test can kill are proved equivalent outside CI. M03 is
# proved with yosys-abc dsec on the AIGER netlists of the original and the
# mutated unit.
MUTANT_EQY_FILE_m03 := ooe_rob.v

mutant-eqy-m03: mutant-eqy-%:
	@mkdir -p build/eqy/$*
	@rm -f build/eqy/$*/gold.aig build/eqy/$*/gate.aig
	python3 dv/mutants/ooe_run_mutants.py --write $(shell echo $* | tr a-z A-Z) build/eqy/$*/$(MUTANT_EQY_FILE_$*)
	TMPDIR=/tmp $(YOSYS) -q -l build/eqy/$*/yosys.log -s dv/mutants/eqy/$*.ys > /dev/null \
	  || { tail -n 20 build/eqy/$*/yosys.log; echo "mutant-eqy-$*: 0 passed, 1 failed"; exit 1; }
	cd build/eqy/$* && yosys-abc -c "dsec gold.aig gate.aig" > dsec.log 2>&1; cd $(CURDIR); \
	  cat build/eqy/$*/dsec.log; \
	  if grep -q "Networks are equivalent" build/eqy/$*/dsec.log; then \
	    echo "mutant-eqy-$*: 1 passed, 0 failed"; \
	  else \
	    echo "mutant-eqy-$*: 0 passed, 1 failed"; exit 1; \
	  fi

# M10 is proved in two parts, each at the default geometry and at 4 sets. A
# miter of the tag block and its mutant is proved by k-induction, with every
# output equal except the dirty bits of invalid ways. An equivalence check
# then shows that the sequencer ignores those bits, against a copy of it
# whose job_dirty port is masked with job_valid.
MUTANT_EQY_TIMEOUT ?= 1200
M10_DIR := build/eqy/m10
M10_CTRL_FILES := dv/mutants/eqy/ooe_dcache_tags_sizes.vh rtl/dcache/ooe_dcache_ctrl.v \
	$(M10_DIR)/ooe_dcache_ctrl_masked.v --top ooe_dcache_ctrl --top ooe_dcache_ctrl_masked

mutant-eqy-m10:
	@rm -rf $(M10_DIR) && mkdir -p $(M10_DIR)
	python3 dv/mutants/ooe_run_mutants.py --write M10 $(M10_DIR)/ooe_dcache_tags.v
	sed 's/^module ooe_dcache_tags (/module ooe_dcache_tags_mutant (/' $(M10_DIR)/ooe_dcache_tags.v \
	  > $(M10_DIR)/ooe_dcache_tags_mutant.v
	sed -e 's/^module ooe_dcache_ctrl #(/module ooe_dcache_ctrl_masked #(/' -e 's/ job_dirty,$$/ job_dirty_port,/' \
	  -e '0,/^);$$/s//);\n\n  wire [`OOE_DC_WAYS-1:0] job_dirty = job_dirty_port \& job_valid;/' \
	  rtl/dcache/ooe_dcache_ctrl.v > $(M10_DIR)/ooe_dcache_ctrl_masked.v
	@passed=0; failed=0; \
	for task in sets4_kind sets64_kind; do \
	  start=$$(date +%s); \
	  timeout $(MUTANT_EQY_TIMEOUT) $(SBY) -f -d $(M10_DIR)/$$task dv/mutants/eqy/m10.sby $$task \
	    > $(M10_DIR)/$$task.log 2>&1; \
	  status=$$(awk '{ print $$1; exit }' $(M10_DIR)/$$task/status 2>/dev/null); \
	  echo "$${status:-ERROR} m10.tags_$$task $$(( $$(date +%s) - start ))s"; \
	  if [ "$$status" = PASS ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); tail -n 5 $(M10_DIR)/$$task.log; fi; \
	done; \
	for size in sets4 sets64; do \
	  start=$$(date +%s); \
	  if [ $$size = sets4 ]; then define="-D OOE_DC_SMALL"; else define=""; fi; \
	  if TMPDIR=/tmp timeout $(MUTANT_EQY_TIMEOUT) $(YOSYS) -q -l $(M10_DIR)/ctrl_$$size.log \
	      -p "read_slang --single-unit $$define -I rtl/include $(M10_CTRL_FILES); script dv/mutants/eqy/m10_ctrl.ys" \
	      > /dev/null 2>&1 && grep -q "Equivalence successfully proven" $(M10_DIR)/ctrl_$$size.log; then \
	    echo "PASS m10.ctrl_$$size $$(( $$(date +%s) - start ))s"; passed=$$((passed + 1)); \
	  else \
	    echo "FAIL m10.ctrl_$$size $$(( $$(date +%s) - start ))s"; failed=$$((failed + 1)); \
	    tail -n 5 $(M10_DIR)/ctrl_$$size.log; \
	  fi; \
	done; \
	echo "mutant-eqy-m10: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
