`include "ooe_defs.vh"

// SMALL TAG BLOCK
`ifdef OOE_DC_SMALL
`undef OOE_DC_SETS
`undef OOE_DC_INDEX_W
`undef OOE_DC_TAG_W
`define OOE_DC_SETS     4
`define OOE_DC_INDEX_W  2
`define OOE_DC_TAG_W    4
`endif
