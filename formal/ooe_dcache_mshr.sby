[tasks]
mshr4_pdr

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I . ooe_dcache_mshr.v ooe_dcache_mshr_formal.sv --top ooe_dcache_mshr_formal -G NUM_MSHRS=4 -G LINE_W=3
prep -top ooe_dcache_mshr_formal
flatten
memory_map
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/ooe_defs.vh
rtl/dcache/ooe_dcache_mshr.v
formal/ooe_dcache_mshr_formal.sv
