# Bounded. Every engine tried, k-induction and abc pdr included, stalls a step
# or two past these depths, on the list positions more than on any other check.
[tasks]
bmc4
ckpt2_bmc5
ckpt3_bmc8
ckpt3_cover7

[options]
bmc4: mode bmc
bmc4: depth 4
ckpt2_bmc5: mode bmc
ckpt2_bmc5: depth 5
ckpt3_bmc8: mode bmc
ckpt3_bmc8: depth 8
ckpt3_cover7: mode cover
ckpt3_cover7: depth 7

[engines]
smtbmc yices

[script]
bmc4: read_slang --single-unit -D FORMAL -I . ooe_rename_sizes.vh ooe_clock_gate.v ooe_free_list.v ooe_rename_checkpoint.v ooe_rename.v ooe_rename_formal.sv --top ooe_rename_formal
ckpt2_bmc5: read_slang --single-unit -D FORMAL -D OOE_RENAME_TWO_CKPT -I . ooe_rename_sizes.vh ooe_clock_gate.v ooe_free_list.v ooe_rename_checkpoint.v ooe_rename.v ooe_rename_formal.sv --top ooe_rename_formal -G ROB_W=2
ckpt3_bmc8: read_slang --single-unit -D FORMAL -D OOE_RENAME_BOOKKEEPING -I . ooe_rename_sizes.vh ooe_clock_gate.v ooe_free_list.v ooe_rename_checkpoint.v ooe_rename.v ooe_rename_formal.sv --top ooe_rename_formal
ckpt3_cover7: read_slang --single-unit -D FORMAL -D OOE_RENAME_BOOKKEEPING -I . ooe_rename_sizes.vh ooe_clock_gate.v ooe_free_list.v ooe_rename_checkpoint.v ooe_rename.v ooe_rename_formal.sv --top ooe_rename_formal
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
