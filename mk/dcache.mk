BUILD_DIR ?= build
DCACHE_BUILD := $(BUILD_DIR)/dcache
DCACHE_RTL := $(shell cat rtl/dcache/dcache.f)
DCACHE_CHECKERS := $(shell cat rtl/dcache/checkers.f)
DCACHE_TB := dv/unit/dcache/ooe_dcache_tb_pkg.sv dv/unit/dcache/ooe_dcache_tb_l2.sv \
	dv/unit/dcache/ooe_dcache_tb.sv
DCACHE_MSHRS := 4 8 16
DCACHE_SEEDS := 1 2
DCACHE_MAKEFILE := $(firstword $(MAKEFILE_LIST))

UNIT_TEST_TARGETS += test-dcache

.PHONY: test-dcache lint-dcache elab-dcache

$(DCACHE_BUILD)/m%/Vooe_dcache_tb: $(DCACHE_RTL) $(DCACHE_CHECKERS) $(DCACHE_TB)
	@mkdir -p $(@D)
	@echo "building dcache testbench with NUM_MSHRS=$*"
	@verilator --binary --timing --assert --timescale 1ns/1ps -j 2 -Wno-fatal -Irtl/include \
		--top-module ooe_dcache_tb -GNUM_MSHRS=$* -Mdir $(@D) -o Vooe_dcache_tb \
		$(DCACHE_RTL) $(DCACHE_CHECKERS) $(DCACHE_TB) > $(@D)/build.log 2>&1 \
		|| (tail -30 $(@D)/build.log; exit 1)

# A configuration that does not build counts every one of its seeds as failed.
test-dcache:
	@pass=0; fail=0; \
	for m in $(DCACHE_MSHRS); do \
	  if ! $(MAKE) -s --no-print-directory -f $(DCACHE_MAKEFILE) $(DCACHE_BUILD)/m$$m/Vooe_dcache_tb; then \
	    for s in $(DCACHE_SEEDS); do \
	      fail=$$((fail+1)); echo "FAIL dcache NUM_MSHRS=$$m seed=$$s (build)"; \
	    done; \
	    continue; \
	  fi; \
	  for s in $(DCACHE_SEEDS); do \
	    log=$(DCACHE_BUILD)/m$$m/seed$$s.log; \
	    if timeout 600 $(DCACHE_BUILD)/m$$m/Vooe_dcache_tb +seed=$$s > $$log 2>&1 \
	         && grep -q '^RESULT PASS' $$log && ! grep -q '%Error' $$log; then \
	      pass=$$((pass+1)); echo "PASS dcache NUM_MSHRS=$$m seed=$$s"; \
	    else \
	      fail=$$((fail+1)); echo "FAIL dcache NUM_MSHRS=$$m seed=$$s (see $$log)"; \
	      grep -m5 'ERROR\|%Error' $$log; \
	    fi; \
	  done; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

lint-dcache:
	@for m in $(DCACHE_MSHRS); do \
	  verilator --lint-only -Wall -Irtl/include -GNUM_MSHRS=$$m $(DCACHE_RTL) $(DCACHE_CHECKERS) \
	    --top-module ooe_dcache || exit 1; \
	done
	slang -Irtl/include $(DCACHE_RTL) $(DCACHE_CHECKERS) --top ooe_dcache

elab-dcache:
	TMPDIR=/tmp yosys -q -p 'read_verilog -sv -Irtl/include $(DCACHE_RTL); hierarchy -top ooe_dcache; proc; check -assert'
