# FRONT END
# Lint, elaboration check and unit test of the decode buffer, rename and dispatch.

BUILD_DIR ?= build
FRONT_BUILD := $(BUILD_DIR)/front
FRONT_RTL := rtl/common/ooe_clock_gate.v rtl/common/ooe_ram_1r1w.v $(shell cat rtl/predict/predict.f \
	rtl/predict/governor.f) rtl/predict/ooe_store_set_ram.v rtl/predict/ooe_store_set.v $(shell cat rtl/front/front.f rtl/cgt/cgt.f)
FRONT_CHECKERS := $(shell cat rtl/front/checkers.f rtl/predict/checkers.f)
FRONT_TB := dv/unit/front/ooe_front_tb.sv
FRONT_PREDICT_TB := dv/unit/front/ooe_front_predict_tb.sv
FRONT_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -j 1 -Wno-fatal -Wno-WIDTH \
	-Wno-UNUSED -Irtl/include --top-module ooe_front_tb $(UNIT_OPT_FLAGS)
FRONT_PREDICT_VFLAGS := $(filter-out --top-module ooe_front_tb,$(FRONT_VFLAGS)) --top-module ooe_front_predict_tb

# The clock gate's latch is its one intended latch, so the wrapper is read as a black box.
FRONT_ELAB_SCRIPT := read_slang -Irtl/include $(FRONT_RTL) --top ooe_front --blackboxed-module ooe_clock_gate; \
	hierarchy -top ooe_front; \
	proc; check -assert; select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr; \
	select -assert-none a:init

.PHONY: test-front lint-front elab-front

$(FRONT_BUILD)/rob%/ooe_front_tb: $(FRONT_RTL) $(FRONT_CHECKERS) $(FRONT_TB)
	@mkdir -p $(@D)
	$(VERILATOR) $(FRONT_VFLAGS) -GROB_DEPTH=$* $(FRONT_RTL) $(FRONT_CHECKERS) $(FRONT_TB) \
		-Mdir $(@D) -o ooe_front_tb > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

$(FRONT_BUILD)/predict/ooe_front_predict_tb: $(FRONT_RTL) $(FRONT_CHECKERS) $(FRONT_PREDICT_TB)
	@mkdir -p $(@D)
	$(VERILATOR) $(FRONT_PREDICT_VFLAGS) $(FRONT_RTL) $(FRONT_CHECKERS) \
		$(FRONT_PREDICT_TB) -Mdir $(@D) -o ooe_front_predict_tb > $(@D)/build.log 2>&1 \
		|| (cat $(@D)/build.log; exit 1)

# Every build runs. A binary that stops without reporting a failed test (an assertion or a crash)
# counts as one more failure. FRONT_BUILDS picks a subset, for example one ROB depth.
FRONT_BUILDS ?= rob128 rob192 predict

test-front: $(foreach build,$(FRONT_BUILDS),$(FRONT_BUILD)/$(build)/ooe_front_$(if $(filter predict,$(build)),predict_)tb)
	@passed=0; failed=0; for build in $(FRONT_BUILDS); do \
		run=$$(ls $(FRONT_BUILD)/$$build/ooe_front_*tb); \
		log=$(FRONT_BUILD)/$$build/run.log; \
		echo "$$build"; \
		$$run > $$log 2>&1; rc=$$?; \
		grep -E "^(PASS|FAIL|ERROR)|Assertion failed" $$log; \
		p=$$(grep -c "^PASS " $$log); f=$$(grep -c "^FAIL " $$log); \
		if [ $$rc -ne 0 ] && [ $$f -eq 0 ]; then f=1; echo "$$build stopped early"; fi; \
		passed=$$((passed + p)); failed=$$((failed + f)); \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

lint-front:
	$(VERILATOR) --lint-only -Wall -Irtl/include $(FRONT_RTL) --top-module ooe_front
	$(VERILATOR) --lint-only -Wall -Irtl/include $(FRONT_RTL) $(FRONT_CHECKERS) --assert \
		--top-module ooe_front
	$(SLANG) -Irtl/include $(FRONT_RTL) --top ooe_front

elab-front:
	@mkdir -p $(FRONT_BUILD)
	TMPDIR=/tmp $(YOSYS) -l $(FRONT_BUILD)/elab.log -p '$(FRONT_ELAB_SCRIPT)' > /dev/null

UNIT_TEST_TARGETS += test-front
