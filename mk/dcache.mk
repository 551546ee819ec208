BUILD_DIR ?= build
DCACHE_BUILD := $(BUILD_DIR)/dcache
DCACHE_RTL := $(shell cat rtl/dcache/dcache.f)
DCACHE_CHECKERS := $(shell cat rtl/dcache/checkers.f)
DCACHE_TB := dv/unit/dcache/ooe_dcache_tb_pkg.sv dv/unit/dcache/ooe_dcache_tb_l2.sv \
	dv/unit/dcache/ooe_dcache_tb.sv
DCACHE_DIRECTED_TB := dv/unit/dcache/ooe_dcache_tb_pkg.sv dv/unit/dcache/ooe_dcache_tb_l2.sv \
	dv/unit/dcache/ooe_dcache_directed_tb.sv
DCACHE_DIRECTED_BIN := $(DCACHE_BUILD)/directed/Vooe_dcache_directed_tb
DCACHE_MSHRS := 4 8 16
DCACHE_SEEDS := 1 2
DCACHE_MAKEFILE := $(firstword $(MAKEFILE_LIST))

UNIT_TEST_TARGETS += test-dcache

.PHONY: test-dcache test-dcache-random test-dcache-directed lint-dcache elab-dcache

$(DCACHE_BUILD)/m%/Vooe_dcache_tb: $(DCACHE_RTL) $(DCACHE_CHECKERS) $(DCACHE_TB)
	@mkdir -p $(@D)
	@echo "building dcache testbench with NUM_MSHRS=$*"
	@verilator --binary --timing --assert --timescale 1ns/1ps -j 2 -Wno-fatal $(UNIT_OPT_FLAGS) -Irtl/include \
		--top-module ooe_dcache_tb -GNUM_MSHRS=$* -Mdir $(@D) -o Vooe_dcache_tb \
		$(DCACHE_RTL) $(DCACHE_CHECKERS) $(DCACHE_TB) > $(@D)/build.log 2>&1 \
		|| (tail -30 $(@D)/build.log; exit 1)

$(DCACHE_DIRECTED_BIN): $(DCACHE_RTL) $(DCACHE_CHECKERS) $(DCACHE_DIRECTED_TB)
	@mkdir -p $(@D)
	@echo "building dcache directed testbench"
	@verilator --binary --timing --assert --timescale 1ns/1ps -j 2 -Wno-fatal $(UNIT_OPT_FLAGS) -Irtl/include \
		--top-module ooe_dcache_directed_tb -Mdir $(@D) -o Vooe_dcache_directed_tb \
		$(DCACHE_RTL) $(DCACHE_CHECKERS) $(DCACHE_DIRECTED_TB) > $(@D)/build.log 2>&1 \
		|| (tail -30 $(@D)/build.log; exit 1)

test-dcache:
	@mkdir -p $(DCACHE_BUILD)
	@$(MAKE) -s --no-print-directory -f $(DCACHE_MAKEFILE) test-dcache-random > $(DCACHE_BUILD)-random.out 2>&1; \
	random_rc=$$?; cat $(DCACHE_BUILD)-random.out; \
	$(MAKE) -s --no-print-directory -f $(DCACHE_MAKEFILE) test-dcache-directed > $(DCACHE_BUILD)-directed.out 2>&1; \
	directed_rc=$$?; cat $(DCACHE_BUILD)-directed.out; \
	pass=0; fail=0; \
	for out in $(DCACHE_BUILD)-random.out $(DCACHE_BUILD)-directed.out; do \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$out | tail -1); \
	  if [ -z "$$line" ]; then fail=$$((fail+1)); continue; fi; \
	  pass=$$((pass+$${line%% passed*})); f=$${line#*passed, }; fail=$$((fail+$${f%% failed})); \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0 && test $$random_rc -eq 0 && test $$directed_rc -eq 0

# A build failure counts as one failed test.
test-dcache-directed:
	@mkdir -p $(DCACHE_BUILD)/directed
	@if ! $(MAKE) -s --no-print-directory -f $(DCACHE_MAKEFILE) $(DCACHE_DIRECTED_BIN); then \
	  echo "FAIL dcache directed (build)"; echo "0 passed, 1 failed"; exit 1; \
	fi; \
	log=$(DCACHE_BUILD)/directed/test.log; \
	timeout 600 $(DCACHE_DIRECTED_BIN) > $$log 2>&1; \
	grep -E '^(PASS|FAIL|TB ERROR|L2 ERROR|%Error)' $$log | head -40; \
	line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -1); \
	if [ -z "$$line" ] || grep -q '%Error' $$log; then echo "0 passed, 1 failed"; exit 1; fi; \
	echo "$$line"; \
	case "$$line" in *" 0 failed") ;; *) exit 1 ;; esac

# A configuration that does not build counts every one of its seeds as failed.
test-dcache-random:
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
	TMPDIR=/tmp yosys -q -p "read_verilog -sv -Irtl/include $(DCACHE_RTL); hierarchy -top ooe_dcache; proc; check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; select -assert-none a:init"
