`include "ooe_defs.vh"

// SMALL RENAME CONFIGURATION
`undef OOE_AREG_W
`undef OOE_NUM_PREGS
`undef OOE_PREG_W
`undef OOE_NUM_FREE_PREGS
`undef OOE_NUM_CKPT
`undef OOE_CKPT_W
`undef OOE_BRMASK_W
`ifdef OOE_RENAME_ONE_REG
// One renamed register keeps the unbounded proof with three checkpoints
// cheap. The list stays at 8 because the free-list pointer sums pad
// INDEX_W - 3 bits.
`define OOE_AREG_W          1
`define OOE_NUM_PREGS       10
`define OOE_PREG_W          4
`define OOE_NUM_FREE_PREGS  8
`define OOE_NUM_CKPT        3
`define OOE_CKPT_W          2
`define OOE_BRMASK_W        3
`elsif OOE_RENAME_TWO_CKPT
// Four architectural registers and two checkpoints keep k-induction within
// a few minutes.
`define OOE_AREG_W          2
`define OOE_NUM_PREGS       12
`define OOE_PREG_W          4
`define OOE_NUM_FREE_PREGS  8
`define OOE_NUM_CKPT        2
`define OOE_CKPT_W          1
`define OOE_BRMASK_W        2
`else
`define OOE_AREG_W          3
`define OOE_NUM_PREGS       16
`define OOE_PREG_W          4
`define OOE_NUM_FREE_PREGS  8
`define OOE_NUM_CKPT        3
`define OOE_CKPT_W          2
`define OOE_BRMASK_W        3
`endif
