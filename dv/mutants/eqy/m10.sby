# k-induction of depth 2, because a clocked assertion checks the values of the
# step before. yices had not finished the induction at 64 sets after 11
# minutes, where bitwuzla takes about 35 s.
[tasks]
sets4_kind
sets64_kind

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
sets4_kind: read_slang --single-unit -D FORMAL -D OOE_DC_SMALL -I . ooe_dcache_tags_sizes.vh ooe_ram_1p.v ooe_dcache_tags.v ooe_dcache_tags_mutant.v ooe_dcache_tags_miter.sv --top ooe_dcache_tags_miter
sets64_kind: read_slang --single-unit -D FORMAL -I . ooe_dcache_tags_sizes.vh ooe_ram_1p.v ooe_dcache_tags.v ooe_dcache_tags_mutant.v ooe_dcache_tags_miter.sv --top ooe_dcache_tags_miter
prep -top ooe_dcache_tags_miter
flatten
memory_map
opt -fast
setundef -anyseq

[files]
rtl/include/ooe_defs.vh
dv/mutants/eqy/ooe_dcache_tags_sizes.vh
rtl/common/ooe_ram_1p.v
rtl/dcache/ooe_dcache_tags.v
build/eqy/m10/ooe_dcache_tags_mutant.v
dv/mutants/eqy/ooe_dcache_tags_miter.sv
