# GATE-LEVEL RUNS
# The top Makefile provides RTL_FILES, and mk/dv.mk the testbench files and programs.

GATE_BUILD := $(BUILD_DIR)/gate
GATE_SCRIPT := syn/ooe_gate_netlist.tcl
GATE_MODELS := rtl/common/ooe_clock_gate.v rtl/common/ooe_ram_1p.v rtl/common/ooe_ram_1r1w.v
GATE_PROGRAM := mem_loadstore
GATE_ARGS := +fe_noisy=30
GATE_RESET_TB := dv/tb/ooe_tb_gate_reset.sv
IVERILOG ?= iverilog
VVP ?= vvp

.PHONY: test-gate gate-netlist gate-program gate-reset

gate-netlist: $(GATE_BUILD)/netlist.v

$(GATE_BUILD)/netlist.v: $(GATE_SCRIPT) $(RTL_FILES)
	@mkdir -p $(dir $@)
	@rm -f $@
	OOE_GATE_NETLIST=$@ OOE_GATE_STAT=$(GATE_BUILD)/stat.txt TMPDIR=/tmp \
		$(YOSYS) -q -l $(GATE_BUILD)/yosys.log -c $(GATE_SCRIPT)

# The testbench leaves out what reaches inside the engine when OOE_NETLIST is defined.
$(GATE_BUILD)/ooe_tb: $(GATE_BUILD)/netlist.v $(DV_TB_FILES) $(GATE_MODELS)
	@rm -f $@
	$(VERILATOR) $(DV_VFLAGS) -j $(DV_BUILD_JOBS) +define+OOE_NETLIST +incdir+rtl/include \
		$(GATE_BUILD)/netlist.v $(GATE_MODELS) --top-module ooe_tb_top -Mdir $(GATE_BUILD)/obj \
		-o ../ooe_tb $(DV_TB_FILES) > $(GATE_BUILD)/verilator.log 2>&1 || { tail -n 20 $(GATE_BUILD)/verilator.log; exit 1; }

# Icarus keeps every flop at X until it is written, so nothing is randomized.
$(GATE_BUILD)/reset.vvp: $(GATE_BUILD)/netlist.v $(GATE_RESET_TB) $(GATE_MODELS)
	$(IVERILOG) -g2012 -I rtl/include -s ooe_tb_gate_reset -o $@ $(GATE_RESET_TB) \
		$(GATE_BUILD)/netlist.v $(GATE_MODELS)

# Each run writes its last line as the count that test-gate sums, so a run
# that cannot build or start counts as failed.
gate-program:
	@mkdir -p $(GATE_BUILD)
	@$(MAKE) --no-print-directory $(DV_BUILD)/progs/$(GATE_PROGRAM).hex
	@rm -f $(GATE_BUILD)/program.result
	@if ! $(MAKE) --no-print-directory $(GATE_BUILD)/ooe_tb; then \
	  echo "gate-program: netlist or testbench build failed"; echo "0 passed, 1 failed" > $(GATE_BUILD)/program.result; exit 1; fi
	@log=$(GATE_BUILD)/program.log; \
	timeout 1800 $(GATE_BUILD)/ooe_tb +image=$(DV_BUILD)/progs/$(GATE_PROGRAM).hex \
		+commit_log=$(GATE_BUILD)/program.commits +seed=1 +verilator+rand+reset+2 +verilator+seed+1 \
		$(GATE_ARGS) > $$log 2>&1; code=$$?; \
	if [ $$code -ne 0 ] || ! grep -q "TEST PASSED" $$log || grep -q -e "TEST FAILED" -e "%Error" $$log; then \
	  grep -m 5 -e ERROR -e FAILED -e %Error $$log; \
	  echo "gate-program: $(GATE_PROGRAM) failed on the netlist (exit $$code)"; \
	  echo "0 passed, 1 failed" > $(GATE_BUILD)/program.result; exit 1; fi; \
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

# Outside CI. The netlist is built once and both runs use it.
test-gate:
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory $(GATE_BUILD)/netlist.v || true; \
	$(MAKE) --no-print-directory -k gate-program gate-reset; \
	passed=0; failed=0; \
	for run in program reset; do \
	  line=$$(cat $(GATE_BUILD)/$$run.result 2>/dev/null || echo "0 passed, 1 failed"); \
	  set -- $$line; passed=$$((passed + $$1)); failed=$$((failed + $$3)); \
	done; \
	echo "test-gate: $$(( $$(date +%s) - start )) s"; \
	echo "test-gate: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
