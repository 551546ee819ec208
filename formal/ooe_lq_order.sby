# k-induction of depth 2, because a clocked assertion checks the values of the
# step before and a depth of 1 would assume nothing about the first state.
[tasks]
lq3_sq4_kind
lq4_sq4_kind

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
lq3_sq4_kind: read_slang --single-unit -D FORMAL -I . ooe_lq_order_sizes.vh ooe_lq_order_check.v ooe_lq_order_formal.sv --top ooe_lq_order_formal -G DEPTH=3 -G IDX_W=2
lq4_sq4_kind: read_slang --single-unit -D FORMAL -I . ooe_lq_order_sizes.vh ooe_lq_order_check.v ooe_lq_order_formal.sv --top ooe_lq_order_formal -G DEPTH=4 -G IDX_W=2
prep -top ooe_lq_order_formal
flatten
memory_map
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/ooe_defs.vh
formal/ooe_lq_order_sizes.vh
rtl/lsu/ooe_lq_order_check.v
formal/ooe_lq_order_formal.sv
