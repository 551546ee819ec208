[tasks]
rows4_tags4_pdr
rows4_tags4_bmc

[options]
rows4_tags4_pdr: mode prove
rows4_tags4_bmc: mode bmc
rows4_tags4_bmc: depth 24

[engines]
rows4_tags4_pdr: abc pdr
rows4_tags4_bmc: smtbmc yices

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
