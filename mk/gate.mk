# GATE-LEVEL RUNS
# The top Makefile provides RTL_FILES, and mk/dv.mk the testbench files and
# programs. Both runs use the engine netlist that make synth-core links from
# the units' ASAP7 netlists, so the units and the top must be synthesized first.

GATE_BUILD ?= $(BUILD_DIR)/gate
GATE_NETLIST ?= $(abspath $(BUILD_DIR))/syn/core/ooe_core_linked.v
GATE_PLATFORM = $(FLOW_HOME)/platforms/asap7
GATE_ICARUS_CELLS = $(wildcard $(GATE_PLATFORM)/verilog/stdcell/*RVT*.v) $(GATE_PLATFORM)/verilog/stdcell/empty.v
GATE_MACROS := dv/tb/ooe_tb_gate_macros.v
GATE_ICG := dv/tb/ooe_tb_gate_icg.v
GATE_PROGRAM := irq_mem_burst
GATE_ARGS := +fe_noisy=30
GATE_TIMEOUT ?= 3600
# Spike is compared only where the test list says so. An interrupt arrives at
# a cycle that Spike cannot reproduce, so irq_mem_burst is checked by the ISA
# model alone, as in the RTL runs.
GATE_SPIKE := $(shell awk '$$1 == "$(GATE_PROGRAM)" { print $$3 }' dv/tests/ooe_tests.txt)
GATE_RESET_TB := dv/tb/ooe_tb_gate_reset.sv
IVERILOG ?= iverilog
VVP ?= vvp

.PHONY: test-gate gate-netlist gate-program gate-reset

# The netlist is never built here, because it needs every unit's synthesis.
gate-netlist: $(GATE_NETLIST)

$(GATE_NETLIST):
	@echo "gate-netlist: $@ is missing, so make synth must run first"; exit 1

$(GATE_BUILD)/cells.v: syn/ooe_gate_cells.tcl
	@mkdir -p $(dir $@)
	OOE_GATE_LIBS="$(SYN_CELL_LIBS)" OOE_GATE_CELLS=$@ TMPDIR=/tmp $(YOSYS) -q -l $(GATE_BUILD)/cells.log -c syn/ooe_gate_cells.tcl

# UNIT LIBRARIES
# A flat Verilator build of the engine netlist does not fit in memory, so
# every unit module of the netlist is verilated on its own into a library
# (--lib-create), children first, and the testbench links the libraries
# under the glue of ooe_core. The sixteen register-file slices share one
# library. The split writes units.mk, which gives the unit order and each
# unit's children, so the libraries are built by a second make run.
GATE_UNITS := $(GATE_BUILD)/units
GATE_LIBS := $(abspath $(GATE_BUILD))/libs
GATE_MODELS := $(GATE_BUILD)/cells.v $(GATE_ICG) $(GATE_MACROS)
GATE_JOBS ?= 2

# Libraries are compiled by clang at -O0 to keep the build short. The
# register-file slice is instantiated sixteen times, so its library alone is
# compiled at -O1.
GATE_CXX ?= clang++-14
GATE_LIB_OPT ?= -O0
GATE_LIB_OPT_ooe_regfile_slice ?= -O1
GATE_LIB_VFLAGS := --cc -O2 --output-split 20000 --output-split-cfuncs 2000 --x-initial unique \
	--x-assign unique -Wno-fatal -Wno-lint -Wno-style

-include $(GATE_UNITS)/units.mk

gate_reverse = $(if $(1),$(call gate_reverse,$(wordlist 2,$(words $(1)),$(1))) $(firstword $(1)))
GATE_STAMPS = $(foreach unit,$(GATE_UNIT_MODULES),$(GATE_LIBS)/$(unit).stamp)
GATE_WRAPPERS = $(foreach unit,$(GATE_UNIT_MODULES),$(GATE_LIBS)/$(unit)/$(unit).sv)
# parents ahead of their children, for the static link
GATE_ARCHIVES = $(foreach unit,$(call gate_reverse,$(GATE_UNIT_MODULES)),$(GATE_LIBS)/$(unit)/lib$(unit).a)

$(GATE_UNITS)/split.stamp: $(GATE_NETLIST) dv/scripts/ooe_gate_split.py
	@mkdir -p $(GATE_UNITS)
	python3 dv/scripts/ooe_gate_split.py --netlist $(GATE_NETLIST) --top ooe_core --out $(GATE_UNITS) \
		--deps $(GATE_UNITS)/units.mk
	@touch $@

# A library is rebuilt in an empty folder, because the dependency files of a
# previous build name the cell models by a path relative to the top folder.
$(GATE_LIBS)/%.stamp: $(GATE_UNITS)/%.v $(GATE_MODELS)
	@rm -rf $(GATE_LIBS)/$* $@
	@mkdir -p $(GATE_LIBS)/$*
	$(VERILATOR) $(GATE_LIB_VFLAGS) --lib-create $* --prefix V$* --top-module $* -Mdir $(GATE_LIBS)/$* $< \
		$(foreach child,$(GATE_CHILDREN_$*),$(GATE_LIBS)/$(child)/$(child).sv) $(GATE_MODELS) \
		> $(GATE_LIBS)/$*.log 2>&1 || { tail -n 20 $(GATE_LIBS)/$*.log; exit 1; }
	+$(MAKE) --no-print-directory -C $(GATE_LIBS)/$* -f V$*.mk lib$*.a CXX=$(GATE_CXX) \
		OPT_FAST=$(or $(GATE_LIB_OPT_$*),$(GATE_LIB_OPT)) \
		OPT_SLOW=-O0 >> $(GATE_LIBS)/$*.log 2>&1 || { tail -n 20 $(GATE_LIBS)/$*.log; exit 1; }
	@touch $@

# The testbench leaves out what reaches inside the engine when OOE_NETLIST is defined.
$(GATE_BUILD)/ooe_tb: $(GATE_UNITS)/split.stamp $(GATE_STAMPS) $(DV_TB_FILES) $(GATE_MODELS)
	@test -n "$(GATE_UNIT_MODULES)" || { echo "gate: $(GATE_UNITS)/units.mk names no unit"; exit 1; }
	@rm -f $@
	$(VERILATOR) $(DV_VFLAGS) -j $(DV_BUILD_JOBS) +define+OOE_NETLIST +incdir+rtl/include \
		$(GATE_UNITS)/ooe_core.v $(GATE_WRAPPERS) $(GATE_MODELS) --top-module ooe_tb_top \
		-Mdir $(GATE_BUILD)/obj -o ../ooe_tb $(DV_TB_FILES) $(GATE_ARCHIVES) > $(GATE_BUILD)/verilator.log 2>&1 \
		|| { tail -n 20 $(GATE_BUILD)/verilator.log; exit 1; }

# Icarus keeps every flop at X until it is written, so nothing is randomized.
$(GATE_BUILD)/reset.vvp: $(GATE_RESET_TB) $(GATE_MACROS) $(GATE_NETLIST)
	@mkdir -p $(dir $@)
	$(IVERILOG) -g2012 -I rtl/include -s ooe_tb_gate_reset -o $@ $(GATE_RESET_TB) \
		$(GATE_NETLIST) $(GATE_MACROS) $(GATE_ICARUS_CELLS) > $(GATE_BUILD)/iverilog.log 2>&1 \
		|| { tail -n 20 $(GATE_BUILD)/iverilog.log; exit 1; }

# Each run writes its last line as the count that test-gate sums, so a run
# that cannot build or start counts as failed.
gate-program:
	@mkdir -p $(GATE_BUILD)
	@$(MAKE) --no-print-directory $(DV_BUILD)/progs/$(GATE_PROGRAM).hex
	@rm -f $(GATE_BUILD)/program.result
	@if ! $(MAKE) --no-print-directory $(GATE_UNITS)/split.stamp || \
	    ! $(MAKE) --no-print-directory -j$(GATE_JOBS) $(GATE_BUILD)/ooe_tb; then \
	  echo "gate-program: netlist or testbench build failed"; echo "0 passed, 1 failed" > $(GATE_BUILD)/program.result; exit 1; fi
	@log=$(GATE_BUILD)/program.log; \
	timeout $(GATE_TIMEOUT) $(GATE_BUILD)/ooe_tb +image=$(DV_BUILD)/progs/$(GATE_PROGRAM).hex \
		+commit_log=$(GATE_BUILD)/program.commits +seed=1 +verilator+rand+reset+2 +verilator+seed+1 \
		$(GATE_ARGS) > $$log 2>&1; code=$$?; \
	if [ $$code -eq 124 ]; then \
	  echo "gate-program: $(GATE_PROGRAM) did not finish within $(GATE_TIMEOUT) s on the netlist"; \
	  echo "0 passed, 1 failed" > $(GATE_BUILD)/program.result; exit 1; fi; \
	if [ $$code -ne 0 ] || ! grep -q "TEST PASSED" $$log || grep -q -e "TEST FAILED" -e "%Error" $$log; then \
	  grep -m 5 -e ERROR -e FAILED -e %Error $$log; \
	  echo "gate-program: $(GATE_PROGRAM) failed on the netlist (exit $$code)"; \
	  echo "0 passed, 1 failed" > $(GATE_BUILD)/program.result; exit 1; fi; \
	if [ "$(GATE_SPIKE)" != yes ]; then \
	  echo "gate-program: $(GATE_PROGRAM) passed on the netlist against the ISA model (not compared with Spike, as in the test list)"; \
	  echo "1 passed, 0 failed" > $(GATE_BUILD)/program.result; exit 0; fi; \
	if ! python3 dv/scripts/ooe_compare_spike.py $(DV_BUILD)/progs/$(GATE_PROGRAM).elf $(GATE_BUILD)/program.commits \
	    --spike-log $(GATE_BUILD)/program.spike > $(GATE_BUILD)/program.compare 2>&1; then \
	  head -n 5 $(GATE_BUILD)/program.compare; \
	  echo "gate-program: $(GATE_PROGRAM) commit trace differs from Spike"; \
	  echo "0 passed, 1 failed" > $(GATE_BUILD)/program.result; exit 1; fi; \
	echo "gate-program: $(GATE_PROGRAM) passed on the netlist, ISA model and Spike"; \
	echo "1 passed, 0 failed" > $(GATE_BUILD)/program.result

gate-reset:
	@mkdir -p $(GATE_BUILD)
	@rm -f $(GATE_BUILD)/reset.result
	@if ! $(MAKE) --no-print-directory $(GATE_BUILD)/reset.vvp; then \
	  echo "gate-reset: netlist or Icarus build failed"; echo "0 passed, 1 failed" > $(GATE_BUILD)/reset.result; exit 1; fi
	@log=$(GATE_BUILD)/reset.log; \
	timeout 1800 $(VVP) -n $(GATE_BUILD)/reset.vvp > $$log 2>&1; code=$$?; \
	grep "^gate_reset" $$log; \
	if [ $$code -ne 0 ] || ! grep -q "^gate_reset: 1 passed, 0 failed" $$log; then \
	  echo "gate-reset: failed (exit $$code)"; echo "0 passed, 1 failed" > $(GATE_BUILD)/reset.result; exit 1; fi; \
	echo "1 passed, 0 failed" > $(GATE_BUILD)/reset.result

# Outside CI. Both runs use the one linked netlist.
test-gate:
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory gate-netlist || true; \
	for run in program reset; do \
	  run_start=$$(date +%s); \
	  $(MAKE) --no-print-directory gate-$$run; \
	  echo "test-gate: gate-$$run $$(( $$(date +%s) - run_start )) s"; \
	done; \
	passed=0; failed=0; \
	for run in program reset; do \
	  line=$$(cat $(GATE_BUILD)/$$run.result 2>/dev/null || echo "0 passed, 1 failed"); \
	  set -- $$line; passed=$$((passed + $$1)); failed=$$((failed + $$3)); \
	done; \
	echo "test-gate: $$(( $$(date +%s) - start )) s"; \
	echo "test-gate: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
