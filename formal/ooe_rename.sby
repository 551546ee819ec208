# The formal size is bounded, because k-induction and every bounded engine
# tried there stall a step or two past these depths.
[tasks]
bmc4
ckpt2_kind
ckpt2_cover7
ckpt3_bmc8
ckpt3_cover7
reg1_kind
reg1_cover7
reg1_rob8_kind

[options]
bmc4: mode bmc
bmc4: depth 4
ckpt2_kind: mode prove
ckpt2_kind: depth 2
ckpt2_cover7: mode cover
ckpt2_cover7: depth 7
ckpt3_bmc8: mode bmc
ckpt3_bmc8: depth 8
ckpt3_cover7: mode cover
ckpt3_cover7: depth 7
reg1_kind: mode prove
reg1_kind: depth 2
reg1_cover7: mode cover
reg1_cover7: depth 7
reg1_rob8_kind: mode prove
reg1_rob8_kind: depth 2

[engines]
bmc4: smtbmc yices
ckpt2_kind: smtbmc bitwuzla
ckpt2_cover7: smtbmc bitwuzla
ckpt3_bmc8: smtbmc yices
ckpt3_cover7: smtbmc yices
reg1_kind: smtbmc bitwuzla
reg1_cover7: smtbmc bitwuzla
reg1_rob8_kind: smtbmc bitwuzla

[script]
bmc4: read_slang --single-unit -D FORMAL -I . ooe_rename_sizes.vh ooe_clock_gate.v ooe_free_list.v ooe_rename_checkpoint.v ooe_rename.v ooe_rename_formal.sv --top ooe_rename_formal
ckpt2_kind: read_slang --single-unit -D FORMAL -D OOE_RENAME_TWO_CKPT -I . ooe_rename_sizes.vh ooe_clock_gate.v ooe_free_list.v ooe_rename_checkpoint.v ooe_rename.v ooe_rename_formal.sv --top ooe_rename_formal -G ROB_W=2
ckpt2_cover7: read_slang --single-unit -D FORMAL -D OOE_RENAME_TWO_CKPT -I . ooe_rename_sizes.vh ooe_clock_gate.v ooe_free_list.v ooe_rename_checkpoint.v ooe_rename.v ooe_rename_formal.sv --top ooe_rename_formal -G ROB_W=2
ckpt3_bmc8: read_slang --single-unit -D FORMAL -D OOE_RENAME_BOOKKEEPING -I . ooe_rename_sizes.vh ooe_clock_gate.v ooe_free_list.v ooe_rename_checkpoint.v ooe_rename.v ooe_rename_formal.sv --top ooe_rename_formal
ckpt3_cover7: read_slang --single-unit -D FORMAL -D OOE_RENAME_BOOKKEEPING -I . ooe_rename_sizes.vh ooe_clock_gate.v ooe_free_list.v ooe_rename_checkpoint.v ooe_rename.v ooe_rename_formal.sv --top ooe_rename_formal
reg1_kind: read_slang --single-unit -D FORMAL -D OOE_RENAME_ONE_REG -I . ooe_rename_sizes.vh ooe_clock_gate.v ooe_free_list.v ooe_rename_checkpoint.v ooe_rename.v ooe_rename_formal.sv --top ooe_rename_formal -G ROB_W=2
reg1_cover7: read_slang --single-unit -D FORMAL -D OOE_RENAME_ONE_REG -I . ooe_rename_sizes.vh ooe_clock_gate.v ooe_free_list.v ooe_rename_checkpoint.v ooe_rename.v ooe_rename_formal.sv --top ooe_rename_formal -G ROB_W=2
reg1_rob8_kind: read_slang --single-unit -D FORMAL -D OOE_RENAME_ONE_REG -I . ooe_rename_sizes.vh ooe_clock_gate.v ooe_free_list.v ooe_rename_checkpoint.v ooe_rename.v ooe_rename_formal.sv --top ooe_rename_formal -G ROB_W=3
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
