# Bounded at 4 cycles from reset. Every engine tried, abc pdr included,
# stalls at the fifth step, so no unbounded proof is run.
[tasks]
bmc4

[options]
mode bmc
depth 4

[engines]
smtbmc yices

[script]
read_slang --single-unit -D FORMAL -I . ooe_rename_sizes.vh ooe_clock_gate.v ooe_free_list.v ooe_rename_checkpoint.v ooe_rename.v ooe_rename_formal.sv --top ooe_rename_formal
prep -top ooe_rename_formal
flatten
memory_map
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/ooe_defs.vh
formal/ooe_rename_sizes.vh
rtl/common/ooe_clock_gate.v
rtl/front/ooe_free_list.v
rtl/front/ooe_rename_checkpoint.v
rtl/front/ooe_rename.v
formal/ooe_rename_formal.sv
