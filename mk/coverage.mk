# COVERAGE
# Line and branch coverage of the RTL over the tests of make test. The test
# targets run unchanged with the coverage wrapper first on PATH, so that every
# simulator is built once, instrumented, and each run writes its own data file.

BUILD_DIR ?= build
COVERAGE_BUILD := $(BUILD_DIR)/coverage
COVERAGE_DATA := $(COVERAGE_BUILD)/data
COVERAGE_GOAL := 90
COVERAGE_VFLAGS := --coverage-line --coverage-user $(abspath dv/coverage/ooe_coverage.vlt)

# One set for each test target of make test
COVERAGE_SETS ?= $(patsubst test-%,%,$(TOP_TEST_TARGETS) $(UNIT_TEST_TARGETS))

COVERAGE_VERILATOR = $(shell command -v $(VERILATOR))
COVERAGE_ENV = PATH=$(abspath $(COVERAGE_BUILD)/bin):$$PATH \
	OOE_COVERAGE_VERILATOR=$(COVERAGE_VERILATOR) \
	OOE_COVERAGE_VFLAGS="$(COVERAGE_VFLAGS)"

# Called through a variable so that make -n lists the steps without deleting data.
COVERAGE_MAKE = $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))

# Simulator folders of each set, which the report checks for sources edited
# after the build
COVERAGE_FOLDERS_top = $(DV_BUILD)/tb_default
COVERAGE_FOLDERS_perf = $(DV_BUILD)/tb_default
COVERAGE_FOLDERS_top-params = $(foreach set,$(DV_PARAM_ENDS),$(DV_BUILD)/tb_$(set))
COVERAGE_FOLDERS_commit = $(COMMIT_BUILD)
COVERAGE_FOLDERS_dcache = $(DCACHE_BUILD)
COVERAGE_FOLDERS_exec = $(EXEC_BUILD)
COVERAGE_FOLDERS_front = $(FRONT_BUILD)
COVERAGE_FOLDERS_issue = $(ISSUE_BUILD)
COVERAGE_FOLDERS_load-wakeup = $(ISSUE_BUILD)/load_wakeup
COVERAGE_FOLDERS_lsu = $(LSU_BUILD)
COVERAGE_FOLDERS_lsu-order = $(LSU_BUILD)
COVERAGE_FOLDERS_cgt = $(PREDICT_DV_BUILD)
COVERAGE_FOLDERS_lap = $(PREDICT_DV_BUILD)
COVERAGE_FOLDERS_store-set = $(SSGOV_DV_BUILD)
COVERAGE_FOLDERS_governor = $(SSGOV_DV_BUILD)
COVERAGE_FOLDERS_viq = $(VIQ_DV_BUILD)

.PHONY: coverage test-coverage coverage-sets coverage-report coverage-wrapper

# Stand-alone, in its own build folder, so that no simulator built without
# coverage is taken for an instrumented one.
coverage:
	@$(COVERAGE_MAKE) -k test-coverage BUILD_DIR=$(COVERAGE_BUILD)/tree; \
	$(COVERAGE_MAKE) coverage-report BUILD_DIR=$(COVERAGE_BUILD)/tree

coverage-wrapper:
	@test -n "$(COVERAGE_VERILATOR)" || { echo "coverage: $(VERILATOR) not found"; exit 1; }
	@mkdir -p $(COVERAGE_BUILD)/bin
	@ln -sf $(abspath dv/coverage/ooe_coverage_verilator.sh) $(COVERAGE_BUILD)/bin/verilator

# make test with coverage: every set is a test target of make test, and its log,
# exit status and data files are kept under the data folder.
test-coverage: coverage-wrapper
	@$(COVERAGE_ENV) $(COVERAGE_MAKE) -k coverage-sets

# The programs and the engine builds are made once here, ahead of the sets
# that share them. The engine builds and their runs are the longest chain, so
# they come first, after the programs, which take seconds.
COVERAGE_TOP_SETS = $(filter top perf top-params,$(COVERAGE_SETS))

coverage-sets: $(if $(COVERAGE_TOP_SETS),dv-programs) $(if $(filter top perf,$(COVERAGE_SETS)),dv-tb-try) \
	$(if $(filter top-params,$(COVERAGE_SETS)),dv-ends-try) $(addprefix coverage-set-,$(COVERAGE_SETS))

$(addprefix coverage-set-,top perf top-params): dv-programs
coverage-set-top coverage-set-perf: dv-tb-try
coverage-set-top-params: dv-ends-try

coverage-set-%:
	@rm -rf $(COVERAGE_DATA)/$* $(COVERAGE_BUILD)/builds/$*
	@mkdir -p $(COVERAGE_DATA)/$* $(COVERAGE_BUILD)/builds/$*
	@$(foreach folder,$(COVERAGE_FOLDERS_$*),ln -sfn $(abspath $(folder)) $(COVERAGE_BUILD)/builds/$*/$(subst /,_,$(folder));)
	@OOE_COVERAGE_DATA=$(abspath $(COVERAGE_DATA)/$*) $(COVERAGE_MAKE) test-$* \
	  > $(COVERAGE_DATA)/$*/test.log 2>&1; \
	status=$$?; echo $$status > $(COVERAGE_DATA)/$*/status; \
	cat $(COVERAGE_DATA)/$*/test.log; \
	if [ $$status -ne 0 ] && ! grep -qE '^([a-z]+: )?[0-9]+ passed, [0-9]+ failed' $(COVERAGE_DATA)/$*/test.log; then \
	  echo "0 passed, 1 failed (test-$* stopped without its count, exit $$status)"; \
	fi; \
	exit $$status

# Reports from the data of the last run, and fails when a set has none.
coverage-report:
	python3 dv/coverage/ooe_coverage_report.py --sets "$(COVERAGE_SETS)" \
	  --builds $(COVERAGE_BUILD)/builds --data $(COVERAGE_DATA) --out $(COVERAGE_BUILD) \
	  --exclusions dv/coverage/exclusions.txt --goal $(COVERAGE_GOAL)
