# SCHEDULER AND OPERAND PATH
# Issue-queue unit test over the queue sizes, lint and unit synthesis.

BUILD_DIR ?= build
ISSUE_BUILD := $(BUILD_DIR)/issue
ISSUE_JOBS ?= 2
ISSUE_CYCLES ?= 20000
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

ISSUE_RTL := $(shell cat rtl/issue/issue.f)
REGFILE_RTL := $(shell cat rtl/regfile/regfile.f)
ISSUE_CHECKERS := $(shell cat rtl/issue/checkers.f)
REGFILE_CHECKERS := $(shell cat rtl/regfile/checkers.f)
ISSUE_TB := dv/unit/issue_queue/ooe_issue_queue_tb.sv
ISSUE_QUEUE_RTL := rtl/common/ooe_ram_multiport.v rtl/issue/ooe_issue_matrix.v rtl/issue/ooe_issue_queue.v
ISSUE_QUEUE_CHECKERS := rtl/issue/ooe_issue_matrix_checker.sv rtl/issue/ooe_issue_queue_checker.sv

# depth_ports_seed; both integer queues, the memory queue and the depth limits
ISSUE_CONFIGS := 24_2_1 24_3_2 20_2_3 16_2_4 16_3_5 32_2_6 32_3_7

ISSUE_VFLAGS := --binary --timing --assert -j $(ISSUE_JOBS) $(UNIT_OPT_FLAGS) -Irtl/include \
	-Wno-fatal -Wno-WIDTH -Wno-UNUSED -Wno-DECLFILENAME

issue_depth = $(word 1,$(subst _, ,$(1)))
issue_ports = $(word 2,$(subst _, ,$(1)))
issue_seed = $(word 3,$(subst _, ,$(1)))

OPERAND_TB := dv/unit/issue_queue/ooe_operand_path_tb.sv
OPERAND_SEEDS := 11 12
OPERAND_BIN := $(ISSUE_BUILD)/operand_path/Vooe_operand_path_tb
# The register-file read trees make very large C++ functions, which gcc
# compiles far faster without optimization.
OPERAND_VFLAGS := --binary --timing --assert -j $(ISSUE_JOBS) -Irtl/include -MAKEFLAGS OPT_FAST=-O0 \
	-MAKEFLAGS OPT_SLOW=-O0 -Wno-fatal -Wno-WIDTH -Wno-UNUSED -Wno-DECLFILENAME

$(ISSUE_BUILD)/tb_%/Vooe_issue_queue_tb: $(ISSUE_TB) $(ISSUE_RTL) $(ISSUE_CHECKERS) rtl/include/ooe_defs.vh
	@mkdir -p $(@D)
	$(VERILATOR) $(ISSUE_VFLAGS) --Mdir $(@D) --top-module ooe_issue_queue_tb \
		-GDEPTH=$(call issue_depth,$*) -GNUM_PORTS=$(call issue_ports,$*) \
		$(ISSUE_TB) $(ISSUE_QUEUE_RTL) $(ISSUE_QUEUE_CHECKERS) \
		> $(@D)/build.log 2>&1 || (tail -20 $(@D)/build.log; exit 1)

$(OPERAND_BIN): $(OPERAND_TB) $(ISSUE_RTL) $(REGFILE_RTL) $(ISSUE_CHECKERS) $(REGFILE_CHECKERS) rtl/include/ooe_defs.vh
	@mkdir -p $(@D)
	$(VERILATOR) $(OPERAND_VFLAGS) --Mdir $(@D) --top-module ooe_operand_path_tb \
		$(OPERAND_TB) rtl/issue/ooe_scoreboard.v $(REGFILE_RTL) \
		rtl/issue/ooe_scoreboard_checker.sv $(REGFILE_CHECKERS) \
		> $(@D)/build.log 2>&1 || (tail -20 $(@D)/build.log; exit 1)

.PHONY: test-issue
test-issue:
	@mkdir -p $(ISSUE_BUILD)
	@passed=0; failed=0; \
	for cfg in $(ISSUE_CONFIGS); do \
	  depth=$${cfg%%_*}; rest=$${cfg#*_}; ports=$${rest%%_*}; seed=$${rest#*_}; \
	  log=$(ISSUE_BUILD)/tb_$$cfg/run.log; \
	  if $(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -s $(ISSUE_BUILD)/tb_$$cfg/Vooe_issue_queue_tb && \
	     $(ISSUE_BUILD)/tb_$$cfg/Vooe_issue_queue_tb +seed=$$seed +cycles=$(ISSUE_CYCLES) > $$log 2>&1 && \
	     grep -q '^PASS$$' $$log; then \
	    passed=$$((passed + 1)); echo "PASS issue_queue depth $$depth ports $$ports seed $$seed"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL issue_queue depth $$depth ports $$ports seed $$seed"; \
	    tail -8 $$log 2>/dev/null; \
	  fi; \
	done; \
	for seed in $(OPERAND_SEEDS); do \
	  log=$(ISSUE_BUILD)/operand_path/run_$$seed.log; \
	  if $(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -s $(OPERAND_BIN) && \
	     $(OPERAND_BIN) +seed=$$seed +cycles=$(ISSUE_CYCLES) > $$log 2>&1 && \
	     grep -q '^PASS$$' $$log; then \
	    passed=$$((passed + 1)); echo "PASS operand_path seed $$seed"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL operand_path seed $$seed"; \
	    tail -8 $$log 2>/dev/null; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

UNIT_TEST_TARGETS += test-issue

# LINT
ISSUE_TOPS := ooe_issue_queue ooe_issue_matrix ooe_ram_multiport ooe_issue_release ooe_scoreboard
REGFILE_TOPS := ooe_regfile ooe_bypass

.PHONY: lint-issue
lint-issue:
	@mkdir -p $(ISSUE_BUILD)
	@set -e; \
	for top in $(ISSUE_TOPS); do \
	  $(VERILATOR) --lint-only -Wall -Irtl/include $(ISSUE_RTL) $(ISSUE_CHECKERS) --top-module $$top; \
	  $(SLANG) -q -Irtl/include $(ISSUE_RTL) --top $$top; \
	  TMPDIR=/tmp $(YOSYS) -q -l $(ISSUE_BUILD)/elab_$$top.log \
	    -p "read_verilog -sv -Irtl/include $(ISSUE_RTL); hierarchy -top $$top; proc; check -assert; \
	        select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; select -assert-none a:init"; \
	  echo "lint clean: $$top"; \
	done; \
	for top in $(REGFILE_TOPS); do \
	  $(VERILATOR) --lint-only -Wall -Irtl/include $(REGFILE_RTL) $(REGFILE_CHECKERS) --top-module $$top; \
	  $(SLANG) -q -Irtl/include $(REGFILE_RTL) --top $$top; \
	  TMPDIR=/tmp $(YOSYS) -q -l $(ISSUE_BUILD)/elab_$$top.log \
	    -p "read_verilog -sv -Irtl/include $(REGFILE_RTL); hierarchy -top $$top; proc; check -assert; \
	        select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; select -assert-none a:init"; \
	  echo "lint clean: $$top"; \
	done

LINT_UNIT_TARGETS += lint-issue

# UNIT SYNTHESIS
# Generic Yosys synthesis of one register-file slice and a default issue queue.
.PHONY: synth-units
synth-units:
	@mkdir -p $(ISSUE_BUILD)
	TMPDIR=/tmp $(YOSYS) -q -l $(ISSUE_BUILD)/synth_regfile_slice.log \
		-p "read_verilog -sv -Irtl/include rtl/regfile/ooe_regfile_slice.v; \
		    synth -flatten -top ooe_regfile_slice; \
		    tee -o $(ISSUE_BUILD)/regfile_slice.stat stat"
	TMPDIR=/tmp $(YOSYS) -q -l $(ISSUE_BUILD)/synth_issue_queue.log \
		-p "read_verilog -sv -Irtl/include $(ISSUE_QUEUE_RTL); \
		    synth -flatten -top ooe_issue_queue; \
		    tee -o $(ISSUE_BUILD)/issue_queue.stat stat"
	@for unit in regfile_slice issue_queue; do \
	  cells=$$(grep -E '^ +[0-9]+ +cells$$|Number of cells:' $(ISSUE_BUILD)/$$unit.stat | tail -1 | grep -oE '[0-9]+' | head -1); \
	  test -n "$$cells" || { echo "no cell count for $$unit"; exit 1; }; \
	  echo "$$unit: $$cells cells"; \
	done

# LOAD WAKEUP
# Directed runs of the memory queue and the scoreboard: the wakeup of a
# predicted load against that of a hit-speculated one.
LOAD_WAKEUP_TB := dv/unit/issue_queue/ooe_load_wakeup_tb.sv
LOAD_WAKEUP_BIN := $(ISSUE_BUILD)/load_wakeup/Vooe_load_wakeup_tb

$(LOAD_WAKEUP_BIN): $(LOAD_WAKEUP_TB) $(ISSUE_RTL) $(ISSUE_CHECKERS) rtl/include/ooe_defs.vh
	@mkdir -p $(@D)
	$(VERILATOR) $(ISSUE_VFLAGS) --Mdir $(@D) --top-module ooe_load_wakeup_tb \
		$(LOAD_WAKEUP_TB) $(ISSUE_QUEUE_RTL) rtl/issue/ooe_scoreboard.v $(ISSUE_QUEUE_CHECKERS) \
		rtl/issue/ooe_scoreboard_checker.sv > $(@D)/build.log 2>&1 || (tail -20 $(@D)/build.log; exit 1)

.PHONY: test-load-wakeup
test-load-wakeup: $(LOAD_WAKEUP_BIN)
	@$(LOAD_WAKEUP_BIN) > $(ISSUE_BUILD)/load_wakeup/run.log 2>&1; rc=$$?; \
	grep -E '^(PASS|FAIL)' $(ISSUE_BUILD)/load_wakeup/run.log; \
	if [ $$rc -eq 0 ] && grep -q '^PASS$$' $(ISSUE_BUILD)/load_wakeup/run.log; then \
	  echo "1 passed, 0 failed"; else echo "0 passed, 1 failed"; exit 1; fi

UNIT_TEST_TARGETS += test-load-wakeup
