`include "ooe_defs.vh"

// SMALL ORDERING-CHECK CONFIGURATION
`undef OOE_SQ_DEPTH
`undef OOE_SQ_IDX_W
`undef OOE_PADDR_W
`define OOE_SQ_DEPTH  4
`define OOE_SQ_IDX_W  2
`define OOE_PADDR_W   5
