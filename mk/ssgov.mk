# STORE SETS AND GOVERNOR
# Lint and elaboration of the store-set predictor and the speculation
# governor, which the engine does not instantiate yet.

BUILD_DIR ?= build
SSGOV_BUILD := $(BUILD_DIR)/ssgov
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

STORE_SET_RTL := $(shell cat rtl/predict/store_set.f)
GOVERNOR_RTL := $(shell cat rtl/predict/governor.f)
SSGOV_CHECKERS := -f rtl/predict/checkers_ssgov.f

# The checker list reads both units, because a bind to a module that is not
# read fails in slang, and the two tops are linted in turn. The clear interval
# and the governor's window are linted at the default and at a small value for
# unit tests, and the governor at both ends of each queue depth.
SSGOV_STORE_SET_PARAMS := CLEAR_INTERVAL=262144 CLEAR_INTERVAL=64
SSGOV_GOVERNOR_PARAMS := WINDOW_ISSUES=1024 WINDOW_ISSUES=64 INT_IQ_DEPTH=16 INT_IQ_DEPTH=32 \
	MEM_IQ_DEPTH=16 MEM_IQ_DEPTH=32
SSGOV_ELAB_CHECK := proc; check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr

.PHONY: lint-ssgov

lint-ssgov:
	@mkdir -p $(SSGOV_BUILD)
	@set -e; \
	for param in $(SSGOV_STORE_SET_PARAMS); do \
	  $(VERILATOR) --lint-only -Wall -Irtl/include $(STORE_SET_RTL) --top-module ooe_store_set -G$$param; \
	  $(VERILATOR) --lint-only -Wall --assert -Irtl/include $(SSGOV_CHECKERS) \
	    --top-module ooe_store_set -G$$param; \
	  $(SLANG) -q -Werror -Irtl/include $(SSGOV_CHECKERS) --top ooe_store_set --top ooe_governor \
	    -G$$param; \
	  echo "lint clean: ooe_store_set $$param"; \
	done; \
	for param in $(SSGOV_GOVERNOR_PARAMS); do \
	  $(VERILATOR) --lint-only -Wall -Irtl/include $(GOVERNOR_RTL) --top-module ooe_governor -G$$param; \
	  $(VERILATOR) --lint-only -Wall --assert -Irtl/include $(SSGOV_CHECKERS) \
	    --top-module ooe_governor -G$$param; \
	  $(SLANG) -q -Werror -Irtl/include $(SSGOV_CHECKERS) --top ooe_store_set --top ooe_governor \
	    -G$$param; \
	  echo "lint clean: ooe_governor $$param"; \
	done; \
	TMPDIR=/tmp $(YOSYS) -q -l $(SSGOV_BUILD)/elab_store_set.log \
	  -p "read_verilog -sv -Irtl/include $(STORE_SET_RTL); blackbox ooe_clock_gate; hierarchy -check -top ooe_store_set; $(SSGOV_ELAB_CHECK)"; \
	TMPDIR=/tmp $(YOSYS) -q -l $(SSGOV_BUILD)/elab_governor.log \
	  -p "read_verilog -sv -Irtl/include $(GOVERNOR_RTL); hierarchy -check -top ooe_governor; $(SSGOV_ELAB_CHECK)"; \
	echo "elab clean: ooe_store_set, ooe_governor"

LINT_TARGETS += lint-ssgov
