BUILD_DIR ?= build
EXEC_BUILD := $(BUILD_DIR)/exec
EXEC_RTL := $(shell cat rtl/exec/exec.f)
EXEC_CHECKERS := $(shell cat rtl/exec/checkers.f)
EXEC_TB := dv/unit/int_cluster/ooe_int_cluster_tb.sv
EXEC_SEEDS ?= 1 2 3
EXEC_VERILATOR ?= verilator

UNIT_TEST_TARGETS += test-exec

.PHONY: test-exec lint-exec elab-exec

$(EXEC_BUILD)/tb/ooe_int_cluster_tb: $(EXEC_RTL) $(EXEC_CHECKERS) $(EXEC_TB) rtl/include/ooe_defs.vh
	@mkdir -p $(EXEC_BUILD)/tb
	$(EXEC_VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique -j 2 -Wno-fatal -Wno-lint -Wno-style \
	  $(UNIT_OPT_FLAGS) -Irtl/include --top-module ooe_int_cluster_tb -Mdir $(EXEC_BUILD)/tb \
	  -o ooe_int_cluster_tb $(EXEC_RTL) $(EXEC_CHECKERS) $(EXEC_TB) > $(EXEC_BUILD)/tb/build.log 2>&1 \
	  || { cat $(EXEC_BUILD)/tb/build.log; exit 1; }

# Each seed prints one RESULT line with its passed and failed check groups. A run that ends
# without that line (assertion stop, crash, time-out) counts as one failure.
test-exec: $(EXEC_BUILD)/tb/ooe_int_cluster_tb
	@passed=0; failed=0; \
	for seed in $(EXEC_SEEDS); do \
	  log=$(EXEC_BUILD)/tb/seed$$seed.log; \
	  timeout 600 $(EXEC_BUILD)/tb/ooe_int_cluster_tb +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 > $$log 2>&1; \
	  line=$$(grep '^RESULT seed' $$log); \
	  if [ -z "$$line" ]; then \
	    tail -n 20 $$log; echo "seed $$seed: no result line"; failed=$$((failed + 1)); \
	  else \
	    grep -E '^(ERROR|\[|%Error)' $$log | head -n 20; echo "$$line"; \
	    p=$$(echo "$$line" | sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed/\1/'); \
	    f=$$(echo "$$line" | sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed/\2/'); \
	    if grep -qE '%Error|Assertion failed' $$log; then f=$$((f + 1)); fi; \
	    passed=$$((passed + p)); failed=$$((failed + f)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

lint-exec:
	verilator --lint-only -Wall -Irtl/include $(EXEC_RTL) $(EXEC_CHECKERS) --top-module ooe_int_cluster
	slang -Irtl/include $(EXEC_RTL) $(EXEC_CHECKERS) --top ooe_int_cluster

# The branch unit's loop index is shared by several processes and read by none
# once the loops are unrolled, so its unused drivers are removed before the check.
elab-exec:
	@mkdir -p $(EXEC_BUILD)
	TMPDIR=/tmp yosys -q -l $(EXEC_BUILD)/yosys.log -p "read_verilog -sv -Irtl/include $(EXEC_RTL); \
	  hierarchy -top ooe_int_cluster; proc; opt_clean; check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; select -assert-none a:init"
