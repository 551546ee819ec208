[tasks]
depth4_pdr
depth6_pdr
depth4_progress_pdr

[options]
mode prove

[engines]
abc pdr

[script]
depth4_pdr: read_slang -D FORMAL -I . ooe_ram_multiport.v ooe_issue_matrix.v ooe_issue_queue.v ooe_issue_release.v ooe_issue_queue_formal.sv --top ooe_issue_queue_formal -G DEPTH=4 -G REISSUE=1
depth6_pdr: read_slang -D FORMAL -I . ooe_ram_multiport.v ooe_issue_matrix.v ooe_issue_queue.v ooe_issue_release.v ooe_issue_queue_formal.sv --top ooe_issue_queue_formal -G DEPTH=6 -G REISSUE=1
depth4_progress_pdr: read_slang -D FORMAL -I . ooe_ram_multiport.v ooe_issue_matrix.v ooe_issue_queue.v ooe_issue_release.v ooe_issue_queue_formal.sv --top ooe_issue_queue_formal -G DEPTH=4 -G REISSUE=0
prep -top ooe_issue_queue_formal
flatten
memory_map
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/ooe_defs.vh
rtl/common/ooe_ram_multiport.v
rtl/issue/ooe_issue_matrix.v
rtl/issue/ooe_issue_queue.v
rtl/issue/ooe_issue_release.v
formal/ooe_issue_queue_formal.sv
