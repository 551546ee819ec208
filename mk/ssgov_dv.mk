# STORE-SET PREDICTOR AND GOVERNOR UNIT TESTS
# Each testbench runs its directed cases and a random run on fixed seeds against its model.

BUILD_DIR ?= build
SSGOV_DV_BUILD := $(BUILD_DIR)/ssgov_dv
SSGOV_DV_RTL_ROOT ?= .
SSGOV_DV_SEEDS ?= 1 7 23
SSGOV_DV_CYCLES ?= 20000

SSGOV_DV_VFLAGS := --binary --timing --assert -j 2 $(UNIT_OPT_FLAGS) -Wno-fatal -Wno-WIDTH -Wno-UNUSED \
	-Wno-DECLFILENAME -I$(SSGOV_DV_RTL_ROOT)/rtl/include

SSGOV_DV_STORE_SET_LIST := $(shell cat $(SSGOV_DV_RTL_ROOT)/rtl/predict/store_set.f 2>/dev/null)
SSGOV_DV_STORE_SET_RTL := $(addprefix $(SSGOV_DV_RTL_ROOT)/,$(SSGOV_DV_STORE_SET_LIST))
SSGOV_DV_STORE_SET_TB := dv/unit/store_set/ooe_store_set_model.sv dv/unit/store_set/ooe_store_set_tb.sv

# CLEAR_INTERVAL of each build: the default and one short enough for many clears
SSGOV_DV_STORE_SET_CONFIGS := 262144 64

SSGOV_DV_GOVERNOR_LIST := $(shell cat $(SSGOV_DV_RTL_ROOT)/rtl/predict/governor.f 2>/dev/null)
SSGOV_DV_GOVERNOR_RTL := $(addprefix $(SSGOV_DV_RTL_ROOT)/,$(SSGOV_DV_GOVERNOR_LIST))
SSGOV_DV_GOVERNOR_TB := dv/unit/governor/ooe_governor_model.sv dv/unit/governor/ooe_governor_tb.sv

# intdepth_memdepth_window_highwater_lowwater: the default and both queue-depth ends
SSGOV_DV_GOVERNOR_CONFIGS := 24_20_1024_48_16 16_16_64_4_1 32_32_1024_48_16

# Both units are read into each build, because the checker list binds into both.
SSGOV_DV_CHECKERS := $(addprefix $(SSGOV_DV_RTL_ROOT)/,$(filter-out -f %.f,$(shell cat \
	$(SSGOV_DV_RTL_ROOT)/rtl/predict/checkers_ssgov.f 2>/dev/null)))
SSGOV_DV_UNITS := $(SSGOV_DV_STORE_SET_RTL) $(SSGOV_DV_GOVERNOR_RTL) $(SSGOV_DV_CHECKERS)

ssgov_dv_field = $(word $(2),$(subst _, ,$(1)))

.PHONY: test-store-set test-governor

$(SSGOV_DV_BUILD)/store_set_%/ooe_store_set_tb: $(SSGOV_DV_UNITS) $(SSGOV_DV_STORE_SET_TB)
	@mkdir -p $(@D)
	@test -n "$(SSGOV_DV_STORE_SET_LIST)" || { echo "no file list rtl/predict/store_set.f"; exit 1; }
	$(VERILATOR) $(SSGOV_DV_VFLAGS) -GCLEAR_INTERVAL=$* $(SSGOV_DV_UNITS) $(SSGOV_DV_STORE_SET_TB) \
		--top-module ooe_store_set_tb -Mdir $(@D) -o ooe_store_set_tb > $(@D)/build.log 2>&1 \
		|| (tail -30 $(@D)/build.log; exit 1)

$(SSGOV_DV_BUILD)/governor_%/ooe_governor_tb: $(SSGOV_DV_UNITS) $(SSGOV_DV_GOVERNOR_TB)
	@mkdir -p $(@D)
	@test -n "$(SSGOV_DV_GOVERNOR_LIST)" || { echo "no file list rtl/predict/governor.f"; exit 1; }
	$(VERILATOR) $(SSGOV_DV_VFLAGS) -GINT_IQ_DEPTH=$(call ssgov_dv_field,$*,1) \
		-GMEM_IQ_DEPTH=$(call ssgov_dv_field,$*,2) -GWINDOW_ISSUES=$(call ssgov_dv_field,$*,3) \
		-GHIGH_WATER=$(call ssgov_dv_field,$*,4) -GLOW_WATER=$(call ssgov_dv_field,$*,5) \
		$(SSGOV_DV_UNITS) $(SSGOV_DV_GOVERNOR_TB) --top-module ooe_governor_tb -Mdir $(@D) \
		-o ooe_governor_tb > $(@D)/build.log 2>&1 || (tail -30 $(@D)/build.log; exit 1)

# Every build runs every seed. A build that fails, or a run that stops without
# its closing line (an assertion, a crash or the time limit), counts as one more failure.
define ssgov_dv_run
	@passed=0; failed=0; \
	for cfg in $(2); do \
	  bin=$(SSGOV_DV_BUILD)/$(1)_$$cfg/ooe_$(1)_tb; \
	  if ! $(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -s $$bin; then \
	    failed=$$((failed + 1)); echo "FAIL $(1) $$cfg does not build"; continue; \
	  fi; \
	  for seed in $(SSGOV_DV_SEEDS); do \
	    log=$(SSGOV_DV_BUILD)/$(1)_$$cfg/run_$$seed.log; \
	    timeout 300 $$bin +seed=$$seed +cycles=$(SSGOV_DV_CYCLES) > $$log 2>&1; rc=$$?; \
	    grep -E "^(PASS|FAIL|MISMATCH) |Assertion failed|%Error" $$log | head -40 | \
	      sed "s/^/[$(1) $$cfg seed $$seed] /"; \
	    p=$$(grep -c "^PASS " $$log); f=$$(grep -c "^FAIL " $$log); \
	    if ! grep -q -E "^[0-9]+ passed, [0-9]+ failed$$" $$log; then \
	      f=$$((f + 1)); echo "[$(1) $$cfg seed $$seed] stopped early (exit $$rc)"; \
	    fi; \
	    passed=$$((passed + p)); failed=$$((failed + f)); \
	  done; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]
endef

# A binary left from another tree must not stand in for a missing file list.
test-store-set:
	@test -n "$(SSGOV_DV_STORE_SET_LIST)" || { echo "no file list rtl/predict/store_set.f"; echo "0 passed, 1 failed"; exit 1; }
	$(call ssgov_dv_run,store_set,$(SSGOV_DV_STORE_SET_CONFIGS))

test-governor:
	@test -n "$(SSGOV_DV_GOVERNOR_LIST)" || { echo "no file list rtl/predict/governor.f"; echo "0 passed, 1 failed"; exit 1; }
	$(call ssgov_dv_run,governor,$(SSGOV_DV_GOVERNOR_CONFIGS))

UNIT_TEST_TARGETS += test-store-set test-governor
