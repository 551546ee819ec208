# STORE-SET PREDICTOR AND GOVERNOR UNIT TESTS
# Each testbench runs its directed cases and a random run on every seed against its model.

BUILD_DIR ?= build
SSGOV_DV_BUILD := $(BUILD_DIR)/ssgov_dv
SSGOV_RTL_ROOT ?= .
SSGOV_SEEDS ?= 1 7 23
SSGOV_CYCLES ?= 20000

SSGOV_VFLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-WIDTH -Wno-UNUSED \
	-Wno-DECLFILENAME -I$(SSGOV_RTL_ROOT)/rtl/include

STORE_SET_LIST := $(shell cat $(SSGOV_RTL_ROOT)/rtl/predict/store_set.f 2>/dev/null)
STORE_SET_RTL := $(addprefix $(SSGOV_RTL_ROOT)/,$(STORE_SET_LIST))
STORE_SET_TB := dv/unit/store_set/ooe_store_set_model.sv dv/unit/store_set/ooe_store_set_tb.sv
STORE_SET_BIN := $(SSGOV_DV_BUILD)/store_set/ooe_store_set_tb

GOVERNOR_LIST := $(shell cat $(SSGOV_RTL_ROOT)/rtl/predict/governor.f 2>/dev/null)
GOVERNOR_RTL := $(addprefix $(SSGOV_RTL_ROOT)/,$(GOVERNOR_LIST))
GOVERNOR_TB := dv/unit/governor/ooe_governor_model.sv dv/unit/governor/ooe_governor_tb.sv
GOVERNOR_BIN := $(SSGOV_DV_BUILD)/governor/ooe_governor_tb

.PHONY: test-store-set test-governor

$(STORE_SET_BIN): $(STORE_SET_RTL) $(STORE_SET_TB)
	@mkdir -p $(@D)
	@test -n "$(STORE_SET_LIST)" || { echo "no file list rtl/predict/store_set.f"; exit 1; }
	$(VERILATOR) $(SSGOV_VFLAGS) $(STORE_SET_RTL) $(STORE_SET_TB) --top-module ooe_store_set_tb \
		-Mdir $(@D) -o ooe_store_set_tb > $(@D)/build.log 2>&1 || (tail -30 $(@D)/build.log; exit 1)

$(GOVERNOR_BIN): $(GOVERNOR_RTL) $(GOVERNOR_TB)
	@mkdir -p $(@D)
	@test -n "$(GOVERNOR_LIST)" || { echo "no file list rtl/predict/governor.f"; exit 1; }
	$(VERILATOR) $(SSGOV_VFLAGS) $(GOVERNOR_RTL) $(GOVERNOR_TB) --top-module ooe_governor_tb \
		-Mdir $(@D) -o ooe_governor_tb > $(@D)/build.log 2>&1 || (tail -30 $(@D)/build.log; exit 1)

# A binary that fails to build, or stops without its closing line (an assertion
# or a crash), counts as one more failure.
define ssgov_run_seeds
	@passed=0; failed=0; \
	if ! $(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -s $(2); then \
	  echo "0 passed, 1 failed"; exit 1; \
	fi; \
	for seed in $(SSGOV_SEEDS); do \
	  log=$(dir $(2))run_$$seed.log; \
	  $(2) +seed=$$seed +cycles=$(SSGOV_CYCLES) > $$log 2>&1; rc=$$?; \
	  grep -E "^(PASS|FAIL) |^MISMATCH|Assertion failed|%Error" $$log | sed "s/^/[$(1) seed $$seed] /" | head -40; \
	  p=$$(grep -c "^PASS " $$log); f=$$(grep -c "^FAIL " $$log); \
	  if ! grep -q -E "^[0-9]+ passed, [0-9]+ failed$$" $$log; then \
	    f=$$((f + 1)); echo "[$(1) seed $$seed] stopped early (exit $$rc)"; \
	  fi; \
	  passed=$$((passed + p)); failed=$$((failed + f)); \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]
endef

test-store-set:
	$(call ssgov_run_seeds,store_set,$(STORE_SET_BIN))

test-governor:
	$(call ssgov_run_seeds,governor,$(GOVERNOR_BIN))

UNIT_TEST_TARGETS += test-store-set test-governor
