[tasks]
rows4_tags4_pdr

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I . ooe_tag_pool.v ooe_viq.v ooe_viq_formal.sv --top ooe_viq_formal -G DEPTH=4 -G NUM_TAGS=4
prep -top ooe_viq_formal
flatten
memory_map
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/ooe_defs.vh
rtl/viq/ooe_tag_pool.v
rtl/viq/ooe_viq.v
formal/ooe_viq_formal.sv
