# FLOP HOLD
# The top Makefile provides RTL_FILES, and mk/dv.mk the testbench files and programs.

POWER_BUILD := $(BUILD_DIR)/power
POWER_SCRIPT := dv/scripts/ooe_flop_hold.py
POWER_PLAIN := dv/scripts/ooe_flop_hold_plain.txt
POWER_WFI_RUNS := wfi_wake wfi_sleep_reset
POWER_STALL_RUN := miss_chain
POWER_ARGS_wfi_wake :=
POWER_ARGS_wfi_sleep_reset := +reset_in_sleep
POWER_ARGS_miss_chain := +l2_lat_min=40 +l2_lat_max=200 +l2_ready=40
POWER_PROG_wfi_wake := wfi_wake
POWER_PROG_wfi_sleep_reset := wfi_sleep_reset
POWER_PROG_miss_chain := kernel_pointer_chase

.PHONY: test-flop-hold flop-hold-netlist flop-hold-force

flop-hold-netlist: $(POWER_BUILD)/netlist.v

$(POWER_BUILD)/core.il: syn/ooe_flop_hold.tcl $(RTL_FILES)
	@mkdir -p $(dir $@)
	OOE_FLOP_HOLD_RTLIL=$@ TMPDIR=/tmp $(YOSYS) -q -l $(POWER_BUILD)/yosys.log -c syn/ooe_flop_hold.tcl

# The probe fails on a register without an enable that POWER_PLAIN does not list.
$(POWER_BUILD)/probed.il $(POWER_BUILD)/flops.json &: $(POWER_BUILD)/core.il $(POWER_SCRIPT) $(POWER_PLAIN)
	python3 $(POWER_SCRIPT) probe $< --out $(POWER_BUILD)/probed.il --table $(POWER_BUILD)/flops.json \
		--plain $(POWER_PLAIN)

# Clock gates stay black boxes, and their own model is compiled beside the netlist.
$(POWER_BUILD)/netlist.v: $(POWER_BUILD)/probed.il $(POWER_BUILD)/flops.json $(POWER_SCRIPT) mk/power.mk
	TMPDIR=/tmp $(YOSYS) -q -p "read_rtlil $<; bwmuxmap; write_verilog -noattr $(POWER_BUILD)/netlist_plain.v"
	python3 $(POWER_SCRIPT) netlist $(POWER_BUILD)/netlist_plain.v --table $(POWER_BUILD)/flops.json --out $@

# The testbench leaves out what reaches inside the engine when OOE_NETLIST is defined.
$(POWER_BUILD)/ooe_tb: $(POWER_BUILD)/netlist.v $(DV_TB_FILES) rtl/common/ooe_clock_gate.v
	@rm -f $@
	$(VERILATOR) $(DV_VFLAGS) -j $(DV_BUILD_JOBS) +define+OOE_NETLIST +incdir+rtl/include $(POWER_BUILD)/netlist.v \
		rtl/common/ooe_clock_gate.v --top-module ooe_tb_top -Mdir $(POWER_BUILD)/obj -o ../ooe_tb $(DV_TB_FILES)

# The runs are repeated on every call, and a failed run fails the report.
$(POWER_BUILD)/%.out: $(POWER_BUILD)/ooe_tb flop-hold-force
	@$(MAKE) --no-print-directory $(DV_BUILD)/progs/$(POWER_PROG_$*).hex
	-$(POWER_BUILD)/ooe_tb +image=$(DV_BUILD)/progs/$(POWER_PROG_$*).hex +commit_log=$(POWER_BUILD)/$*.commits \
		+seed=1 +verilator+rand+reset+2 +verilator+seed+1 $(POWER_ARGS_$*) > $@ 2>&1

test-flop-hold: $(foreach run,$(POWER_WFI_RUNS) $(POWER_STALL_RUN),$(POWER_BUILD)/$(run).out)
	python3 $(POWER_SCRIPT) report --table $(POWER_BUILD)/flops.json \
		--wfi $(foreach run,$(POWER_WFI_RUNS),$(POWER_BUILD)/$(run).out) --stall $(POWER_BUILD)/$(POWER_STALL_RUN).out

flop-hold-force:
