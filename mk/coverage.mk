# COVERAGE
# Line and branch coverage of the RTL over the top-level group and the unit tests.

BUILD_DIR ?= build
COVERAGE_BUILD := $(BUILD_DIR)/coverage
COVERAGE_GOAL := 90
COVERAGE_SETS ?= top front commit issue exec lsu dcache
COVERAGE_VFLAGS := --coverage-line --coverage-user $(abspath dv/coverage/ooe_coverage.vlt)

# Each set runs its own test target unchanged, with BUILD_DIR moved under the coverage folder
# and the coverage wrapper first on PATH, so the builds use the same sources and flags.
COVERAGE_VERILATOR = $(shell command -v $(VERILATOR))
COVERAGE_ENV = PATH=$(abspath $(COVERAGE_BUILD)/bin):$$PATH \
	OOE_COVERAGE_VERILATOR=$(COVERAGE_VERILATOR) \
	OOE_COVERAGE_VFLAGS="$(COVERAGE_VFLAGS)"

# Called through a variable so that make -n lists the steps without deleting data.
COVERAGE_MAKE = $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))

.PHONY: coverage coverage-run coverage-report

coverage:
	@$(COVERAGE_MAKE) coverage-run; \
	$(COVERAGE_MAKE) coverage-report

# Sets run one after another, so the job limit of each test target holds.
coverage-run:
	@test -n "$(COVERAGE_VERILATOR)" || { echo "coverage: $(VERILATOR) not found"; exit 1; }
	@mkdir -p $(COVERAGE_BUILD)/bin
	@ln -sf $(abspath dv/coverage/ooe_coverage_verilator.sh) $(COVERAGE_BUILD)/bin/verilator
	@for set in $(COVERAGE_SETS); do \
	  rm -rf $(COVERAGE_BUILD)/data/$$set; \
	  mkdir -p $(COVERAGE_BUILD)/data/$$set; \
	  echo "coverage: test-$$set"; \
	  $(COVERAGE_ENV) OOE_COVERAGE_DATA=$(abspath $(COVERAGE_BUILD)/data)/$$set \
	    $(COVERAGE_MAKE) test-$$set BUILD_DIR=$(COVERAGE_BUILD)/$$set \
	    > $(COVERAGE_BUILD)/data/$$set/test.log 2>&1; \
	  echo $$? > $(COVERAGE_BUILD)/data/$$set/status; \
	  tail -n 1 $(COVERAGE_BUILD)/data/$$set/test.log; \
	done

coverage-report:
	python3 dv/coverage/ooe_coverage_report.py --sets "$(COVERAGE_SETS)" \
	  --builds $(COVERAGE_BUILD) --data $(COVERAGE_BUILD)/data --out $(COVERAGE_BUILD) \
	  --exclusions dv/coverage/exclusions.txt --goal $(COVERAGE_GOAL)
