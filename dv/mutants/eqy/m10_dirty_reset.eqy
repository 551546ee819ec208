# Mutant M10 (dirty-bit reset value) against the original data cache.
# make mutant-eqy-m10 writes the mutated tag array to build/eqy/m10 and runs
# this from the repository root.
#
# The fill buffers, the writeback buffer and the data array are the same
# modules on both sides, so they are read as black boxes. Valid and dirty bits
# start at their reset values on each side, because the flow has no reset
# sequence, and they are left unmatched so that the proof carries them as state.

[gold]
read_slang -Irtl/include rtl/dcache/ooe_dcache_plru.v rtl/dcache/ooe_dcache_tags.v rtl/dcache/ooe_dcache_data.v rtl/dcache/ooe_dcache_mshr.v rtl/dcache/ooe_dcache_writeback.v rtl/dcache/ooe_dcache_ctrl.v rtl/dcache/ooe_dcache.v rtl/common/ooe_ram_1p.v --top ooe_dcache -G NUM_MSHRS=8 --blackboxed-module ooe_dcache_mshr --blackboxed-module ooe_dcache_writeback --blackboxed-module ooe_dcache_data
prep -top ooe_dcache -flatten
memory_map
opt_clean
setattr -set init 512'h0 w:u_tags.valid_reg
setattr -set init 512'h0 w:u_tags.dirty_reg

[gate]
read_slang -Irtl/include rtl/dcache/ooe_dcache_plru.v build/eqy/m10/ooe_dcache_tags.v rtl/dcache/ooe_dcache_data.v rtl/dcache/ooe_dcache_mshr.v rtl/dcache/ooe_dcache_writeback.v rtl/dcache/ooe_dcache_ctrl.v rtl/dcache/ooe_dcache.v rtl/common/ooe_ram_1p.v --top ooe_dcache -G NUM_MSHRS=8 --blackboxed-module ooe_dcache_mshr --blackboxed-module ooe_dcache_writeback --blackboxed-module ooe_dcache_data
prep -top ooe_dcache -flatten
memory_map
opt_clean
setattr -set init 512'h0 w:u_tags.valid_reg
setattr -set init 512'hffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffff w:u_tags.dirty_reg

[match *]
gold-nomatch u_tags.valid_reg
gold-nomatch u_tags.dirty_reg
gold-nomatch *job_dirty*
gate-nomatch u_tags.valid_reg
gate-nomatch u_tags.dirty_reg
gate-nomatch *job_dirty*

[strategy pdr]
use sby
engine abc pdr
