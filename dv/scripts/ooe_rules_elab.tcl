yosys -import

# Run after syn/ooe_elab.tcl in the same Yosys process, on its elaborated and
# flattened design. Each query lists its objects in one file for
# ooe_rules_elab.py, and an empty file is a pass.
set out $::env(OOE_RULES_DIR)
yosys select -clear

# Cell queries also dump their cells, so that a violation is reported with
# its source line.
proc cell_query {out name args} {
  yosys tee -q -o $out/$name.txt select -list {*}$args
  yosys tee -q -o $out/$name.dump dump {*}$args
}

# RESET AND CLOCKS
cell_query $out async_reset {t:$adff} {t:$adffe} {t:$aldff} {t:$aldffe} {t:$dffsr} {t:$dffsre} {t:$sr}
cell_query $out negedge {t:$dff} r:CLK_POLARITY=0 %i {t:$memwr_v2} {t:$memrd_v2} %u \
  r:CLK_ENABLE=1 %i r:CLK_POLARITY=0 %i %u
yosys tee -q -o $out/clock_nets.txt select -list {t:$dff} {t:$memwr_v2} {t:$memrd_v2} %u %u {%x:+[CLK]} \
  t:ooe_clock_gate {%x:+[clk]} %u {t:*} %d w:clk %d t:ooe_clock_gate {%x:+[gated_clk]} %d

# OPERATORS AND SIMULATION-ONLY CELLS
cell_query $out divide {t:$div} {t:$mod} {t:$divfloor} {t:$modfloor}
cell_query $out assertion {t:$assert} {t:$assume} {t:$cover} {t:$live} {t:$fair} {t:$check} {t:$print}
cell_query $out memory_init {t:$meminit} {t:$meminit_v2}

# NAMES
yosys tee -q -o $out/flop_names.txt select -list {t:$dff} {%x:+[Q]} {t:$dff} %d {w:*_reg} %d
yosys tee -q -o $out/top_ports.txt select -list {x:*} {w:s_*} %d {w:m_*} %d

# MEMORIES
yosys tee -q -o $out/memories.txt select -list {m:*} {a:src=rtl/common/ooe_ram_*} %d
yosys tee -q -o $out/memory_writes.txt dump {m:*} {t:$memwr_v2}
