BUILD_DIR ?= build
COMMIT_BUILD := $(BUILD_DIR)/commit
COMMIT_RTL := $(shell cat rtl/common/common.f rtl/commit/commit.f | sort -u)
COMMIT_CHECKERS := $(shell cat rtl/commit/checkers.f)
COMMIT_TB := dv/unit/commit/ooe_commit_tb.sv
COMMIT_DEPTHS ?= 64 128 192
COMMIT_SIMS := $(foreach depth,$(COMMIT_DEPTHS),$(COMMIT_BUILD)/rob$(depth)/Vooe_commit_tb)

UNIT_TEST_TARGETS += test-commit

.PHONY: test-commit lint-commit elab-commit

$(COMMIT_BUILD)/rob%/Vooe_commit_tb: $(COMMIT_RTL) $(COMMIT_CHECKERS) $(COMMIT_TB) rtl/include/ooe_defs.vh
	mkdir -p $(@D)
	verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style $(UNIT_OPT_FLAGS) \
	  -Irtl/include --top-module ooe_commit_tb -GROB_DEPTH=$* --Mdir $(@D)/obj \
	  -o ../Vooe_commit_tb $(COMMIT_RTL) $(COMMIT_CHECKERS) $(COMMIT_TB) > $(@D)/build.log

# One run per ROB depth; the closing line sums them.
test-commit: $(COMMIT_SIMS)
	@total_passed=0; total_failed=0; \
	for sim in $(COMMIT_SIMS); do \
	  $$sim +verilator+quiet > $$sim.log 2>&1; \
	  status=$$?; \
	  grep -Ev '^[0-9]+ passed, [0-9]+ failed$$' $$sim.log; \
	  summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$sim.log | tail -n 1); \
	  if [ -z "$$summary" ]; then summary="0 passed, 1 failed"; fi; \
	  run_passed=$${summary%% passed*}; \
	  run_failed=$${summary##*passed, }; \
	  run_failed=$${run_failed%% failed}; \
	  if [ $$status -ne 0 ] && [ $$run_failed -eq 0 ]; then run_failed=1; fi; \
	  echo "$$sim: $$run_passed passed, $$run_failed failed"; \
	  total_passed=$$((total_passed + run_passed)); \
	  total_failed=$$((total_failed + run_failed)); \
	done; \
	echo "$$total_passed passed, $$total_failed failed"; \
	[ $$total_failed -eq 0 ]

lint-commit:
	for depth in $(COMMIT_DEPTHS); do \
	  verilator --lint-only -Wall -Irtl/include -GROB_DEPTH=$$depth $(COMMIT_RTL) \
	    --top-module ooe_commit || exit 1; \
	done
	verilator --lint-only -Wall -Irtl/include rtl/common/ooe_sleep_ctrl.v --top-module ooe_sleep_ctrl
	verilator --lint-only -Wall rtl/common/ooe_clock_gate.v --top-module ooe_clock_gate
	verilator --lint-only -Wall rtl/common/ooe_ram_1r1w.v --top-module ooe_ram_1r1w
	verilator --lint-only -Wall -GREAD_REG=1 -GBYPASS=1 rtl/common/ooe_ram_1r1w.v --top-module ooe_ram_1r1w
	slang -Irtl/include $(COMMIT_RTL) $(COMMIT_CHECKERS) --top ooe_commit
	slang -Irtl/include rtl/common/ooe_sleep_ctrl.v --top ooe_sleep_ctrl

COMMIT_ELAB_RTL := $(shell cat rtl/common/common.f rtl/commit/commit.f | sort -u)
COMMIT_ELAB_CHECK := proc; check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	select -assert-none a:init

elab-commit:
	mkdir -p $(COMMIT_BUILD)
	TMPDIR=/tmp yosys -q -l $(COMMIT_BUILD)/elab.log -p "read_verilog -sv -Irtl/include $(COMMIT_ELAB_RTL); hierarchy -check -top ooe_commit; $(COMMIT_ELAB_CHECK)"
	TMPDIR=/tmp yosys -q -p "read_verilog -sv -Irtl/include rtl/common/ooe_sleep_ctrl.v; hierarchy -check -top ooe_sleep_ctrl; $(COMMIT_ELAB_CHECK)"
