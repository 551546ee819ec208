# COLLAPSED GRAPH TABLE AND LOAD-ADDRESS PREDICTOR
# Unit testbenches against their transaction-level models, on fixed seeds.

BUILD_DIR ?= build
VERILATOR ?= verilator
PREDICT_DV_BUILD := $(BUILD_DIR)/predict_dv
PREDICT_DV_MAKEFILE := $(firstword $(MAKEFILE_LIST))

# Tree whose .f lists give the RTL under test; the repository itself by default.
PREDICT_RTL_ROOT ?= .

CGT_DV_RTL = $(addprefix $(PREDICT_RTL_ROOT)/,$(shell cat $(PREDICT_RTL_ROOT)/rtl/common/common.f \
	$(PREDICT_RTL_ROOT)/rtl/cgt/cgt.f 2>/dev/null | sort -u))
LAP_DV_RTL = $(addprefix $(PREDICT_RTL_ROOT)/,$(shell cat $(PREDICT_RTL_ROOT)/rtl/common/common.f \
	$(PREDICT_RTL_ROOT)/rtl/predict/predict.f 2>/dev/null | sort -u))
CGT_DV_TB := dv/unit/cgt/ooe_cgt_model.sv dv/unit/cgt/ooe_cgt_tb.sv
LAP_DV_TB := dv/unit/lap/ooe_lap_model.sv dv/unit/lap/ooe_lap_tb.sv

# tags_seed
CGT_DV_CONFIGS := 8_11 16_12 16_14 32_13
CGT_DV_CYCLES ?= 50000
# seed
LAP_DV_CONFIGS := 21 22
LAP_DV_CYCLES ?= 80000

PREDICT_DV_HEADERS = $(wildcard $(PREDICT_RTL_ROOT)/rtl/include/*.vh rtl/include/*.vh)

PREDICT_DV_VFLAGS := --binary --timing --assert -j 2 --timescale 1ns/1ps $(UNIT_OPT_FLAGS) \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	-I$(PREDICT_RTL_ROOT)/rtl/include -Irtl/include

UNIT_TEST_TARGETS += test-cgt test-lap

.PHONY: test-cgt test-lap

$(PREDICT_DV_BUILD)/cgt_tags%/Vooe_cgt_tb: $(CGT_DV_TB) $(CGT_DV_RTL) $(PREDICT_DV_HEADERS)
	@mkdir -p $(@D)
	@$(VERILATOR) $(PREDICT_DV_VFLAGS) --top-module ooe_cgt_tb -GNUM_TAGS=$* \
	  --Mdir $(@D)/obj -o ../Vooe_cgt_tb $(CGT_DV_TB) $(CGT_DV_RTL) > $(@D)/build.log 2>&1 \
	  || (tail -20 $(@D)/build.log; exit 1)

$(PREDICT_DV_BUILD)/lap/Vooe_lap_tb: $(LAP_DV_TB) $(LAP_DV_RTL) $(PREDICT_DV_HEADERS)
	@mkdir -p $(@D)
	@$(VERILATOR) $(PREDICT_DV_VFLAGS) --top-module ooe_lap_tb \
	  --Mdir $(@D)/obj -o ../Vooe_lap_tb $(LAP_DV_TB) $(LAP_DV_RTL) > $(@D)/build.log 2>&1 \
	  || (tail -20 $(@D)/build.log; exit 1)

# Adds one run's closing line to the totals. A run that does not build, crashes,
# times out or prints no closing line counts as one failure.
define predict_dv_run
  if [ $$built -eq 0 ]; then \
    status=1; echo "FAIL $$name (build, see $$dir/build.log)"; summary=""; \
  else \
    timeout 600 $$sim +seed=$$seed +cycles=$$cycles +verilator+seed+$$seed \
      +verilator+rand+reset+2 > $$dir/seed$$seed.log 2>&1; \
    status=$$?; \
    grep -E '^(PASS|FAIL|ERROR)' $$dir/seed$$seed.log | grep -v '^ERROR' ; \
    grep -E '^ERROR' $$dir/seed$$seed.log | head -n 5; \
    grep -E '^(cgt|lap|  )' $$dir/seed$$seed.log; \
    summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$dir/seed$$seed.log | tail -n 1); \
  fi; \
  if [ -z "$$summary" ]; then summary="0 passed, 1 failed"; fi; \
  run_passed=$${summary%% passed*}; \
  run_failed=$${summary##*passed, }; \
  run_failed=$${run_failed%% failed}; \
  if [ $$status -ne 0 ] && [ $$run_failed -eq 0 ]; then run_failed=1; fi; \
  total_passed=$$((total_passed + run_passed)); \
  total_failed=$$((total_failed + run_failed));
endef

test-cgt:
	@total_passed=0; total_failed=0; \
	for config in $(CGT_DV_CONFIGS); do \
	  tags=$${config%%_*}; seed=$${config#*_}; cycles=$(CGT_DV_CYCLES); \
	  name="cgt NUM_TAGS=$$tags seed $$seed"; \
	  dir=$(PREDICT_DV_BUILD)/cgt_tags$$tags; sim=$$dir/Vooe_cgt_tb; built=1; \
	  $(MAKE) -s --no-print-directory -f $(PREDICT_DV_MAKEFILE) $$sim || built=0; \
	  $(predict_dv_run) \
	done; \
	echo "$$total_passed passed, $$total_failed failed"; \
	[ $$total_failed -eq 0 ]

test-lap:
	@total_passed=0; total_failed=0; \
	dir=$(PREDICT_DV_BUILD)/lap; sim=$$dir/Vooe_lap_tb; built=1; \
	$(MAKE) -s --no-print-directory -f $(PREDICT_DV_MAKEFILE) $$sim || built=0; \
	for seed in $(LAP_DV_CONFIGS); do \
	  cycles=$(LAP_DV_CYCLES); name="lap seed $$seed"; \
	  $(predict_dv_run) \
	done; \
	echo "$$total_passed passed, $$total_failed failed"; \
	[ $$total_failed -eq 0 ]
