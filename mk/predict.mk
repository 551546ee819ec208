# SPECULATION UNITS
# Lint and elaboration of the collapsed graph table and the load-address
# predictor, which the engine does not instantiate yet.

BUILD_DIR ?= build
PREDICT_BUILD := $(BUILD_DIR)/predict
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

PREDICT_TAG_COUNTS := 8 16 32
CGT_RTL := rtl/common/ooe_clock_gate.v $(shell cat rtl/cgt/cgt.f)
LAP_RTL := rtl/common/ooe_ram_1r1w.v $(shell cat rtl/predict/predict.f)

# The predictor has no tag-count parameter, so it is linted once. The clock
# gate's latch is its one intended latch, so it is read as a black box in the
# elaboration check.
.PHONY: lint-predict
lint-predict:
	@mkdir -p $(PREDICT_BUILD)
	@set -e; \
	for tags in $(PREDICT_TAG_COUNTS); do \
	  $(VERILATOR) --lint-only -Wall --assert -Irtl/include rtl/common/ooe_clock_gate.v \
	    -f rtl/cgt/cgt.f -f rtl/cgt/checkers.f --top-module ooe_cgt -GNUM_TAGS=$$tags; \
	  $(SLANG) -q -Werror -Irtl/include rtl/common/ooe_clock_gate.v -f rtl/cgt/cgt.f \
	    -f rtl/cgt/checkers.f --top ooe_cgt -GNUM_TAGS=$$tags; \
	  TMPDIR=/tmp $(YOSYS) -q -l $(PREDICT_BUILD)/elab_cgt_$$tags.log \
	    -p "read_verilog -sv -Irtl/include $(CGT_RTL); blackbox ooe_clock_gate; chparam -set NUM_TAGS $$tags ooe_cgt; \
	        hierarchy -top ooe_cgt; proc; check -assert; \
	        select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"; \
	  echo "lint clean: ooe_cgt NUM_TAGS=$$tags"; \
	done; \
	$(VERILATOR) --lint-only -Wall --assert -Irtl/include rtl/common/ooe_ram_1r1w.v \
	  -f rtl/predict/predict.f rtl/predict/ooe_lap_checker.sv --top-module ooe_lap; \
	$(SLANG) -q -Werror -Irtl/include rtl/common/ooe_ram_1r1w.v -f rtl/predict/predict.f \
	  rtl/predict/ooe_lap_checker.sv --top ooe_lap; \
	TMPDIR=/tmp $(YOSYS) -q -l $(PREDICT_BUILD)/elab_lap.log \
	  -p "read_verilog -sv -Irtl/include $(LAP_RTL); hierarchy -top ooe_lap; proc; check -assert; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"; \
	echo "lint clean: ooe_lap"

LINT_TARGETS += lint-predict
