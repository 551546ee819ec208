# VERIFICATION ISSUE QUEUE
# Unit testbench of one VIQ slice and the tag pool against the reference model.

BUILD_DIR ?= build
VERILATOR ?= verilator
VIQ_DV_BUILD := $(BUILD_DIR)/viq_dv
VIQ_RTL ?= $(shell cat rtl/viq/viq.f 2>/dev/null)
VIQ_CHECKERS ?= $(shell cat rtl/viq/checkers.f 2>/dev/null)
VIQ_DV_TB := dv/unit/viq/ooe_viq_model.sv dv/unit/viq/ooe_viq_monitors.sv dv/unit/viq/ooe_viq_tb.sv
VIQ_DV_SEEDS ?= 1 2 3
VIQ_DV_CYCLES ?= 20000
VIQ_DV_MAKEFILE := $(firstword $(MAKEFILE_LIST))

# depth_tags: the tag-count end points at the default depth, then the depth end points
VIQ_DV_CONFIGS := 24_8 24_16 24_32 16_16 32_16

viq_dv_depth = $(word 1,$(subst _, ,$(1)))
viq_dv_tags = $(word 2,$(subst _, ,$(1)))

# The directed tests inline into one large initial block, which gcc compiles
# several times faster without optimization.
VIQ_DV_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -j 2 -Irtl/include \
	-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -Wno-fatal -Wno-lint -Wno-style

UNIT_TEST_TARGETS += test-viq

.PHONY: test-viq

$(VIQ_DV_BUILD)/tb_%/Vooe_viq_tb: $(VIQ_DV_TB) $(VIQ_RTL) $(VIQ_CHECKERS)
	@mkdir -p $(@D)
	@echo "building viq testbench with DEPTH=$(call viq_dv_depth,$*) NUM_TAGS=$(call viq_dv_tags,$*)"
	@test -n "$(VIQ_RTL)" || { echo "viq: no RTL file list (rtl/viq/viq.f)"; exit 1; }
	@$(VERILATOR) $(VIQ_DV_VFLAGS) --Mdir $(@D) --top-module ooe_viq_tb \
		-GDEPTH=$(call viq_dv_depth,$*) -GNUM_TAGS=$(call viq_dv_tags,$*) \
		-GRANDOM_CYCLES=$(VIQ_DV_CYCLES) -o Vooe_viq_tb \
		$(VIQ_RTL) $(VIQ_CHECKERS) $(VIQ_DV_TB) > $(@D)/build.log 2>&1 \
		|| { tail -30 $(@D)/build.log; exit 1; }

# One run per configuration and seed. A configuration that does not build
# counts every one of its seeds as failed.
test-viq:
	@pass=0; fail=0; \
	for config in $(VIQ_DV_CONFIGS); do \
	  sim=$(VIQ_DV_BUILD)/tb_$$config/Vooe_viq_tb; \
	  if ! $(MAKE) -s --no-print-directory -f $(VIQ_DV_MAKEFILE) $$sim; then \
	    for seed in $(VIQ_DV_SEEDS); do \
	      fail=$$((fail+1)); echo "FAIL viq $$config seed=$$seed (build)"; \
	    done; \
	    continue; \
	  fi; \
	  for seed in $(VIQ_DV_SEEDS); do \
	    log=$(VIQ_DV_BUILD)/tb_$$config/seed$$seed.log; \
	    if timeout 600 $$sim +seed=$$seed > $$log 2>&1 \
	         && grep -q '^[0-9]* passed, 0 failed$$' $$log && ! grep -q '%Error' $$log; then \
	      pass=$$((pass+1)); echo "PASS viq $$config seed=$$seed"; \
	    else \
	      fail=$$((fail+1)); echo "FAIL viq $$config seed=$$seed (see $$log)"; \
	      grep -m8 '^FAIL\|^ERROR\|%Error' $$log; \
	    fi; \
	  done; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0
