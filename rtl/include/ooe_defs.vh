// Shared widths, encodings and field positions of the Suncheon-OOE engine.
`ifndef OOE_DEFS_VH
`define OOE_DEFS_VH

// ---------------------------------------------------------------------------
// MACHINE WIDTHS
// ---------------------------------------------------------------------------
`define OOE_XLEN            64
`define OOE_PADDR_W         40      // physical address bits; higher bits set fault
`define OOE_ILEN            32
`define OOE_WIDTH           4       // dispatch, retire and trace slots
`define OOE_AREG_W          5
`define OOE_NUM_PREGS       160
`define OOE_PREG_W          8
`define OOE_NUM_FREE_PREGS  128     // physical registers not mapped at reset
`define OOE_NUM_CKPT        12      // branch checkpoints
`define OOE_CKPT_W          4
`define OOE_BRMASK_W        12      // one bit per checkpoint
`define OOE_LQ_DEPTH        48
`define OOE_LQ_IDX_W        6
`define OOE_LAP_ENTRY_W     10      // pc[11:2], bank and index of a LAP entry
`define OOE_SQ_DEPTH        32
`define OOE_SQ_IDX_W        5
`define OOE_CSR_ADDR_W      12

// ---------------------------------------------------------------------------
// ISSUE PORTS
// ---------------------------------------------------------------------------
`define OOE_NUM_PORTS       7
`define OOE_PORT_W          3
`define OOE_PORT_ALU0       3'd0    // IQ0: ALU, branches, jumps, CSR
`define OOE_PORT_MUL        3'd1    // IQ0: multiply
`define OOE_PORT_ALU1       3'd2    // IQ1
`define OOE_PORT_ALU2       3'd3    // IQ1
`define OOE_PORT_DIV        3'd4    // IQ1: divide and remainder
`define OOE_PORT_LOAD       3'd5    // MQ: loads, LR, AMO
`define OOE_PORT_STORE      3'd6    // MQ: stores, SC

// result buses, also register-file write ports
`define OOE_NUM_WB          5
`define OOE_WB_ALU0         0
`define OOE_WB_ALU1         1
`define OOE_WB_ALU2         2
`define OOE_WB_MULDIV       3
`define OOE_WB_LOAD         4

// register-file read ports, two per port except the load port
`define OOE_NUM_RF_READ     13

// ---------------------------------------------------------------------------
// OP CLASSES
// ---------------------------------------------------------------------------
`define OOE_OPC_W           4
`define OOE_OPC_ALU         4'd0
`define OOE_OPC_BRANCH      4'd1
`define OOE_OPC_JAL         4'd2
`define OOE_OPC_JALR        4'd3
`define OOE_OPC_MUL         4'd4
`define OOE_OPC_DIV         4'd5
`define OOE_OPC_LOAD        4'd6
`define OOE_OPC_STORE       4'd7
`define OOE_OPC_AMO         4'd8    // LR, SC and AMOs
`define OOE_OPC_CSR         4'd9
`define OOE_OPC_FENCE       4'd10
`define OOE_OPC_FENCE_I     4'd11
`define OOE_OPC_SYSTEM      4'd12   // ecall, ebreak, mret, wfi
`define OOE_OPC_ILLEGAL     4'd13

// ---------------------------------------------------------------------------
// FUNCTION CODES
// ---------------------------------------------------------------------------
`define OOE_FUNC_W          6

// ALU, with the word flag selecting the 32-bit form where one exists
`define OOE_ALU_ADD         6'd0
`define OOE_ALU_SUB         6'd1
`define OOE_ALU_SLL         6'd2
`define OOE_ALU_SLT         6'd3
`define OOE_ALU_SLTU        6'd4
`define OOE_ALU_XOR         6'd5
`define OOE_ALU_SRL         6'd6
`define OOE_ALU_SRA         6'd7
`define OOE_ALU_OR          6'd8
`define OOE_ALU_AND         6'd9
`define OOE_ALU_SH1ADD      6'd10
`define OOE_ALU_SH2ADD      6'd11
`define OOE_ALU_SH3ADD      6'd12
`define OOE_ALU_ADD_UW      6'd13
`define OOE_ALU_SH1ADD_UW   6'd14
`define OOE_ALU_SH2ADD_UW   6'd15
`define OOE_ALU_SH3ADD_UW   6'd16
`define OOE_ALU_SLL_UW      6'd17
`define OOE_ALU_ANDN        6'd18
`define OOE_ALU_ORN         6'd19
`define OOE_ALU_XNOR        6'd20
`define OOE_ALU_CLZ         6'd21
`define OOE_ALU_CTZ         6'd22
`define OOE_ALU_CPOP        6'd23
`define OOE_ALU_MAX         6'd24
`define OOE_ALU_MAXU        6'd25
`define OOE_ALU_MIN         6'd26
`define OOE_ALU_MINU        6'd27
`define OOE_ALU_SEXT_B      6'd28
`define OOE_ALU_SEXT_H      6'd29
`define OOE_ALU_ZEXT_H      6'd30
`define OOE_ALU_ROL         6'd31
`define OOE_ALU_ROR         6'd32
`define OOE_ALU_ORC_B       6'd33
`define OOE_ALU_REV8        6'd34

// conditional branches, RISC-V funct3
`define OOE_BR_BEQ          6'd0
`define OOE_BR_BNE          6'd1
`define OOE_BR_BLT          6'd4
`define OOE_BR_BGE          6'd5
`define OOE_BR_BLTU         6'd6
`define OOE_BR_BGEU         6'd7

// multiply, RISC-V funct3; MULW is MUL with the word flag
`define OOE_MUL_MUL         6'd0
`define OOE_MUL_MULH        6'd1
`define OOE_MUL_MULHSU      6'd2
`define OOE_MUL_MULHU       6'd3

// divide, RISC-V funct3 less 4; the W forms set the word flag
`define OOE_DIV_DIV         6'd0
`define OOE_DIV_DIVU        6'd1
`define OOE_DIV_REM         6'd2
`define OOE_DIV_REMU        6'd3

// loads and stores, RISC-V funct3 (bit 2 is zero extension on loads)
`define OOE_MEM_B           6'd0
`define OOE_MEM_H           6'd1
`define OOE_MEM_W           6'd2
`define OOE_MEM_D           6'd3
`define OOE_MEM_BU          6'd4
`define OOE_MEM_HU          6'd5
`define OOE_MEM_WU          6'd6

// atomics: func[4:0] is funct5, and the word flag selects .W
`define OOE_AMO_ADD         6'd0
`define OOE_AMO_SWAP        6'd1
`define OOE_AMO_LR          6'd2
`define OOE_AMO_SC          6'd3
`define OOE_AMO_XOR         6'd4
`define OOE_AMO_OR          6'd8
`define OOE_AMO_AND         6'd12
`define OOE_AMO_MIN         6'd16
`define OOE_AMO_MAX         6'd20
`define OOE_AMO_MINU        6'd24
`define OOE_AMO_MAXU        6'd28

// CSR ops, RISC-V funct3; the I forms take zimm from the rs1 field
`define OOE_CSR_RW          6'd1
`define OOE_CSR_RS          6'd2
`define OOE_CSR_RC          6'd3
`define OOE_CSR_RWI         6'd5
`define OOE_CSR_RSI         6'd6
`define OOE_CSR_RCI         6'd7

// system ops
`define OOE_SYS_ECALL       6'd0
`define OOE_SYS_EBREAK      6'd1
`define OOE_SYS_MRET        6'd2
`define OOE_SYS_WFI         6'd3

// operand selects
`define OOE_SRC1_REG        2'd0
`define OOE_SRC1_PC         2'd1
`define OOE_SRC1_ZERO       2'd2
`define OOE_SRC2_REG        1'b0
`define OOE_SRC2_IMM        1'b1

// ---------------------------------------------------------------------------
// DECODED OP (front end to engine), one slot
// ---------------------------------------------------------------------------
`define OOE_DOP_OPC_LSB       0
`define OOE_DOP_OPC_MSB       3
`define OOE_DOP_FUNC_LSB      4
`define OOE_DOP_FUNC_MSB      9
`define OOE_DOP_WORD          10
`define OOE_DOP_SRC1_SEL_LSB  11
`define OOE_DOP_SRC1_SEL_MSB  12
`define OOE_DOP_SRC2_SEL      13
`define OOE_DOP_RS1_LSB       14
`define OOE_DOP_RS1_MSB       18
`define OOE_DOP_RS1_VALID     19
`define OOE_DOP_RS2_LSB       20
`define OOE_DOP_RS2_MSB       24
`define OOE_DOP_RS2_VALID     25
`define OOE_DOP_RD_LSB        26
`define OOE_DOP_RD_MSB        30
`define OOE_DOP_RD_VALID      31
`define OOE_DOP_IMM_LSB       32
`define OOE_DOP_IMM_MSB       63
`define OOE_DOP_INSN_LSB      64
`define OOE_DOP_INSN_MSB      95
`define OOE_DOP_PC_LSB        96
`define OOE_DOP_PC_MSB        159
`define OOE_DOP_NPC_LSB       160
`define OOE_DOP_NPC_MSB       223
`define OOE_DOP_FETCH_FAULT   224
`define OOE_DOP_W             225

// ---------------------------------------------------------------------------
// REDIRECT REASONS
// ---------------------------------------------------------------------------
`define OOE_RDR_W           3
`define OOE_RDR_BRANCH      3'd0
`define OOE_RDR_TRAP        3'd1
`define OOE_RDR_MRET        3'd2
`define OOE_RDR_FENCE_I     3'd3
`define OOE_RDR_SERIAL      3'd4    // CSR write
`define OOE_RDR_ORDER       3'd5    // memory-ordering violation
`define OOE_RDR_WAKE        3'd6    // resume after WFI

// ---------------------------------------------------------------------------
// EXCEPTION CAUSES (mcause code, interrupt bit clear)
// ---------------------------------------------------------------------------
`define OOE_CAUSE_W                 5
`define OOE_EXC_INSN_MISALIGNED     5'd0
`define OOE_EXC_INSN_ACCESS         5'd1
`define OOE_EXC_ILLEGAL             5'd2
`define OOE_EXC_BREAKPOINT          5'd3
`define OOE_EXC_LOAD_MISALIGNED     5'd4
`define OOE_EXC_LOAD_ACCESS         5'd5
`define OOE_EXC_STORE_MISALIGNED    5'd6
`define OOE_EXC_STORE_ACCESS        5'd7
`define OOE_EXC_ECALL_U             5'd8
`define OOE_EXC_ECALL_M             5'd11

// interrupt codes (mcause with the interrupt bit set)
`define OOE_IRQ_MSI                 5'd3
`define OOE_IRQ_MTI                 5'd7
`define OOE_IRQ_MEI                 5'd11
`define OOE_IRQ_BUS_ERROR           5'd16

// privilege levels
`define OOE_PRIV_U          2'b00
`define OOE_PRIV_M          2'b11

// ---------------------------------------------------------------------------
// CSR ADDRESSES
// ---------------------------------------------------------------------------
`define OOE_CSR_CYCLE       12'hC00
`define OOE_CSR_TIME        12'hC01
`define OOE_CSR_INSTRET     12'hC02
`define OOE_CSR_MSTATUS     12'h300
`define OOE_CSR_MISA        12'h301
`define OOE_CSR_MIE         12'h304
`define OOE_CSR_MTVEC       12'h305
`define OOE_CSR_MCOUNTEREN  12'h306
`define OOE_CSR_MCOUNTINHIBIT 12'h320
`define OOE_CSR_MSCRATCH    12'h340
`define OOE_CSR_MEPC        12'h341
`define OOE_CSR_MCAUSE      12'h342
`define OOE_CSR_MTVAL       12'h343
`define OOE_CSR_MIP         12'h344
`define OOE_CSR_MCYCLE      12'hB00
`define OOE_CSR_MINSTRET    12'hB02
`define OOE_CSR_MVENDORID   12'hF11
`define OOE_CSR_MARCHID     12'hF12
`define OOE_CSR_MIMPID      12'hF13
`define OOE_CSR_MHARTID     12'hF14
// engine CSRs in the machine custom read-write space
`define OOE_CSR_MSPECCTL    12'h7C0
`define OOE_CSR_MOOESTATUS  12'h7C1

// mstatus fields
`define OOE_MSTATUS_MIE     3
`define OOE_MSTATUS_MPIE    7
`define OOE_MSTATUS_MPP_LSB 11
`define OOE_MSTATUS_MPP_MSB 12
`define OOE_MSTATUS_MPRV    17
`define OOE_MSTATUS_TW      21

// mspecctl fields
`define OOE_SPECCTL_NO_ADDR_PRED    0
`define OOE_SPECCTL_NO_HIT_SPEC     1
`define OOE_SPECCTL_RESERVE_LSB     4
`define OOE_SPECCTL_RESERVE_MSB     7

// mooestatus fields
`define OOE_STATUS_WRITE_ERROR      0
`define OOE_STATUS_FILL_ERROR       1

// ---------------------------------------------------------------------------
// AXI4
// ---------------------------------------------------------------------------
`define OOE_AXI_ADDR_W      40
`define OOE_AXI_DATA_W      128
`define OOE_AXI_STRB_W      16
`define OOE_AXI_ID_W        5
`define OOE_AXI_BURST_INCR  2'b01
`define OOE_AXI_BURST_WRAP  2'b10
`define OOE_AXI_RESP_OKAY   2'b00
`define OOE_AXI_RESP_SLVERR 2'b10
`define OOE_AXI_RESP_DECERR 2'b11

// ---------------------------------------------------------------------------
// DATA CACHE GEOMETRY
// ---------------------------------------------------------------------------
`define OOE_DC_WAYS         8
`define OOE_DC_SETS         64
`define OOE_DC_LINE_BYTES   64
`define OOE_DC_OFFSET_W     6
`define OOE_DC_INDEX_W      6
`define OOE_DC_TAG_W        28      // PADDR_W - INDEX_W - OFFSET_W
`define OOE_DC_WBB_DEPTH    4       // writeback buffer entries

// ---------------------------------------------------------------------------
// MICRO-OP (dispatch to issue queue and down the execution pipes)
// ---------------------------------------------------------------------------
`define OOE_ROB_IDX_W         8       // wide enough for ROB_DEPTH up to 192
`define OOE_MOP_OPC_LSB       0
`define OOE_MOP_OPC_MSB       3
`define OOE_MOP_FUNC_LSB      4
`define OOE_MOP_FUNC_MSB      9
`define OOE_MOP_WORD          10
`define OOE_MOP_SRC1_SEL_LSB  11
`define OOE_MOP_SRC1_SEL_MSB  12
`define OOE_MOP_SRC2_SEL      13
`define OOE_MOP_SRC1_LSB      14
`define OOE_MOP_SRC1_MSB      21
`define OOE_MOP_SRC1_VALID    22
`define OOE_MOP_SRC2_LSB      23
`define OOE_MOP_SRC2_MSB      30
`define OOE_MOP_SRC2_VALID    31
`define OOE_MOP_DST_LSB       32
`define OOE_MOP_DST_MSB       39
`define OOE_MOP_DST_VALID     40
`define OOE_MOP_IMM_LSB       41
`define OOE_MOP_IMM_MSB       72
`define OOE_MOP_PC_LSB        73
`define OOE_MOP_PC_MSB        136
`define OOE_MOP_ROB_LSB       137
`define OOE_MOP_ROB_MSB       144
`define OOE_MOP_CKPT_LSB      145
`define OOE_MOP_CKPT_MSB      148
`define OOE_MOP_LQ_LSB        149
`define OOE_MOP_LQ_MSB        154
`define OOE_MOP_SQ_LSB        155
`define OOE_MOP_SQ_MSB        159
`define OOE_MOP_HEAD_ONLY     160
`define OOE_MOP_PREDICTED     161     // load issued on a predicted address
`define OOE_MOP_W             162

// ---------------------------------------------------------------------------
// REORDER-BUFFER ENTRY written at dispatch
// ---------------------------------------------------------------------------
`define OOE_ROBE_PC_LSB       0
`define OOE_ROBE_PC_MSB       63
`define OOE_ROBE_INSN_LSB     64
`define OOE_ROBE_INSN_MSB     95
`define OOE_ROBE_OPC_LSB      96
`define OOE_ROBE_OPC_MSB      99
`define OOE_ROBE_FUNC_LSB     100
`define OOE_ROBE_FUNC_MSB     105
`define OOE_ROBE_RD_LSB       106
`define OOE_ROBE_RD_MSB       110
`define OOE_ROBE_DST_VALID    111
`define OOE_ROBE_DST_LSB      112
`define OOE_ROBE_DST_MSB      119
`define OOE_ROBE_STALE_LSB    120
`define OOE_ROBE_STALE_MSB    127
`define OOE_ROBE_IS_LOAD      128     // holds a load-queue entry
`define OOE_ROBE_IS_STORE     129     // holds a store-queue entry
`define OOE_ROBE_DONE         130     // complete at dispatch, no queue
`define OOE_ROBE_EXC          131
`define OOE_ROBE_CAUSE_LSB    132
`define OOE_ROBE_CAUSE_MSB    136
`define OOE_ROBE_SERIALIZE    137     // redirect to pc + 4 after retiring
`define OOE_ROBE_W            138

// completion ports into the reorder buffer
`define OOE_NUM_CMPL          6
`define OOE_CMPL_ALU0         0
`define OOE_CMPL_ALU1         1
`define OOE_CMPL_ALU2         2
`define OOE_CMPL_MULDIV       3
`define OOE_CMPL_LOAD         4
`define OOE_CMPL_STORE        5

// local port numbers inside each issue queue
`define OOE_IQ_PORT_W         2
`define OOE_IQ0_ALU0          2'd0
`define OOE_IQ0_MUL           2'd1
`define OOE_IQ1_ALU1          2'd0
`define OOE_IQ1_ALU2          2'd1
`define OOE_IQ1_DIV           2'd2
`define OOE_MQ_LOAD           2'd0
`define OOE_MQ_STORE          2'd1

// register-file read ports
`define OOE_NUM_RF_TRACE      4
`define OOE_NUM_RF_PORTS      17

// data-cache load outcomes
`define OOE_DC_STATUS_W       2
`define OOE_DC_HIT            2'd0    // data valid
`define OOE_DC_MISS           2'd1    // wait for the fill of the given MSHR
`define OOE_DC_FULL           2'd2    // no MSHR free, wait for any to free
`define OOE_DC_RETRY          2'd3    // replay the load later

// ---------------------------------------------------------------------------
// STORE-QUEUE SUB-UNITS
// ---------------------------------------------------------------------------
`define OOE_SQ_WORD_W       (`OOE_PADDR_W - 3)  // address of an 8-byte word
`define OOE_SQ_MERGE        4       // entries looked at for one drained word

`endif
