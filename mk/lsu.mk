BUILD_DIR ?= build

LSU_BUILD    := $(BUILD_DIR)/lsu
LSU_RTL      := $(shell cat rtl/lsu/lsu.f)
LSU_CHECKERS := $(shell cat rtl/lsu/checkers.f)
LSU_TB       := dv/unit/lsu/ooe_lsu_tb_dcache.sv dv/unit/lsu/ooe_lsu_tb.sv
LSU_BIN      := $(LSU_BUILD)/obj/ooe_lsu_tb

.PHONY: test-lsu lint-lsu

$(LSU_BIN): $(LSU_RTL) $(LSU_CHECKERS) $(LSU_TB) rtl/include/ooe_defs.vh
	@mkdir -p $(LSU_BUILD)
	$(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style $(UNIT_OPT_FLAGS) \
	    -Irtl/include $(LSU_RTL) $(LSU_CHECKERS) $(LSU_TB) --top-module ooe_lsu_tb \
	    -Mdir $(LSU_BUILD)/obj -o ooe_lsu_tb > $(LSU_BUILD)/build.log 2>&1 \
	    || { cat $(LSU_BUILD)/build.log; echo "0 passed, 1 failed"; exit 1; }

# Tests listed in dv/known_issues.txt are shown as XFAIL and not counted.
test-lsu: $(LSU_BIN)
	@$(LSU_BIN) +verilator+quiet > $(LSU_BUILD)/test.log 2>&1; \
	python3 dv/scripts/ooe_unit_known.py $(LSU_BUILD)/test.log dv/known_issues.txt

lint-lsu:
	$(VERILATOR) --lint-only -Wall -Irtl/include $(LSU_RTL) --top-module ooe_lsu
	$(VERILATOR) --lint-only -Wall --assert -Irtl/include $(LSU_RTL) $(LSU_CHECKERS) --top-module ooe_lsu
	$(SLANG) -Irtl/include $(LSU_RTL) --top ooe_lsu -Weverything

UNIT_TEST_TARGETS += test-lsu

# Ordering speculation and store-set waits, with no address prediction
LSU_ORDER_TB  := dv/unit/lsu/ooe_lsu_tb_dcache.sv dv/unit/lsu/ooe_lsu_order_tb.sv
LSU_ORDER_BIN := $(LSU_BUILD)/order_obj/ooe_lsu_order_tb

.PHONY: test-lsu-order

$(LSU_ORDER_BIN): $(LSU_RTL) $(LSU_CHECKERS) $(LSU_ORDER_TB) rtl/include/ooe_defs.vh
	@mkdir -p $(LSU_BUILD)
	$(VERILATOR) --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style $(UNIT_OPT_FLAGS) \
	    -Irtl/include $(LSU_RTL) $(LSU_CHECKERS) $(LSU_ORDER_TB) --top-module ooe_lsu_order_tb \
	    -Mdir $(LSU_BUILD)/order_obj -o ooe_lsu_order_tb > $(LSU_BUILD)/order_build.log 2>&1 \
	    || { cat $(LSU_BUILD)/order_build.log; echo "0 passed, 1 failed"; exit 1; }

test-lsu-order: $(LSU_ORDER_BIN)
	@$(LSU_ORDER_BIN) +verilator+quiet > $(LSU_BUILD)/order_test.log 2>&1; rc=$$?; \
	grep -v -E '^[0-9]+ passed, [0-9]+ failed$$' $(LSU_BUILD)/order_test.log; \
	line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(LSU_BUILD)/order_test.log | tail -1); \
	if [ -z "$$line" ]; then echo "0 passed, 1 failed"; exit 1; fi; \
	echo "$$line"; \
	case "$$line" in *" 0 failed") exit $$rc ;; *) exit 1 ;; esac

UNIT_TEST_TARGETS += test-lsu-order
