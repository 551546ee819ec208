// Resource check, steering and index allocation at rename, and the dispatch stage.
`include "ooe_defs.vh"

module ooe_dispatch #(
    parameter ROB_DEPTH = 128,
    parameter FREE_W    = 8,
    parameter NUM_TAGS  = 16,
    parameter TAG_W     = $clog2(NUM_TAGS)
) (
    input wire clk,
    input wire rst_n,

    // GROUP FROM THE DECODE BUFFER
    input  wire [           `OOE_WIDTH-1:0] slot_valid,
    input  wire [`OOE_WIDTH*`OOE_DOP_W-1:0] slot_op,
    output reg  [           `OOE_WIDTH-1:0] dst_alloc,
    output reg  [           `OOE_WIDTH-1:0] take,
    output reg  [                      2:0] take_count,
    output reg  [                      2:0] pop_count,

    // RENAME RESULTS
    input wire [`OOE_WIDTH*`OOE_PREG_W-1:0] src1_preg,
    input wire [`OOE_WIDTH*`OOE_PREG_W-1:0] src2_preg,
    input wire [`OOE_WIDTH*`OOE_PREG_W-1:0] dst_preg,
    input wire [`OOE_WIDTH*`OOE_PREG_W-1:0] stale_preg,
    input wire [                FREE_W-1:0] preg_free_count,
    input wire                              ckpt_available,
    input wire [           `OOE_CKPT_W-1:0] ckpt_id,
    input wire [         `OOE_BRMASK_W-1:0] branch_mask,

    // SPECULATION AT RENAME
    input  wire [         `OOE_WIDTH-1:0] tag_want,
    input  wire [         `OOE_WIDTH-1:0] predicted,
    output reg  [         `OOE_WIDTH-1:0] src1_valid,
    output reg  [         `OOE_WIDTH-1:0] src2_valid,
    output wire [         `OOE_WIDTH-1:0] tag_request,
    input  wire [         `OOE_WIDTH-1:0] tag_grant,
    input  wire [   `OOE_WIDTH*TAG_W-1:0] tag_grant_tag,
    input  wire [`OOE_WIDTH*NUM_TAGS-1:0] source_vector,

    // RECOVERY
    input wire                     flush_valid,
    input wire                     kill_valid,
    input wire [`OOE_BRMASK_W-1:0] resolve_mask,

    // REORDER BUFFER
    output reg  [                          2:0] rob_alloc_count,
    input  wire [           `OOE_ROB_IDX_W-1:0] rob_tail,
    input  wire [           `OOE_ROB_IDX_W-1:0] rob_free_count,
    output wire [               `OOE_WIDTH-1:0] rob_write_valid,
    output wire [`OOE_WIDTH*`OOE_ROB_IDX_W-1:0] rob_write_idx,
    output wire [   `OOE_WIDTH*`OOE_ROBE_W-1:0] rob_write_entry,

    // LOAD AND STORE QUEUES
    output reg  [              2:0] lq_alloc_count,
    output reg  [              2:0] sq_alloc_count,
    input  wire [`OOE_LQ_IDX_W-1:0] lq_tail,
    input  wire [`OOE_SQ_IDX_W-1:0] sq_tail,
    input  wire [  `OOE_LQ_IDX_W:0] lq_free_count,
    input  wire [  `OOE_SQ_IDX_W:0] sq_free_count,

    // CHECKPOINT
    output wire                   ckpt_take_valid,
    output wire [`OOE_CKPT_W-1:0] ckpt_take_id,

    // BRANCH UNIT TABLE
    output wire                   bru_write_valid,
    output wire [`OOE_CKPT_W-1:0] bru_write_ckpt,
    output wire [  `OOE_XLEN-1:0] bru_write_npc,

    // SCOREBOARD
    output reg [            `OOE_WIDTH-1:0] sb_alloc_valid,
    output reg [`OOE_WIDTH*`OOE_PREG_W-1:0] sb_alloc_preg,

    // ISSUE QUEUES
    output wire [               `OOE_WIDTH-1:0] iq0_insert_valid,
    output wire [               `OOE_WIDTH-1:0] iq1_insert_valid,
    output wire [               `OOE_WIDTH-1:0] mq_insert_valid,
    output wire [    `OOE_WIDTH*`OOE_MOP_W-1:0] insert_mop,
    output wire [ `OOE_WIDTH*`OOE_BRMASK_W-1:0] insert_br_mask,
    output wire [`OOE_WIDTH*`OOE_IQ_PORT_W-1:0] insert_port,
    output wire [      `OOE_WIDTH*NUM_TAGS-1:0] insert_vector,
    output wire [               `OOE_WIDTH-1:0] insert_own_valid,
    output wire [         `OOE_WIDTH*TAG_W-1:0] insert_own_tag,
    output wire [               `OOE_WIDTH-1:0] insert_branch,
    input  wire [                          5:0] iq0_free_count,
    input  wire [                          5:0] iq1_free_count,
    input  wire [                          5:0] mq_free_count,
    input  wire [                          5:0] iq0_unissued_count,
    input  wire [                          5:0] iq1_unissued_count
);

  localparam COUNT_W = 8;
  localparam SLOT_W = $clog2(`OOE_WIDTH);
  localparam QUEUE_IQ0 = 0;
  localparam QUEUE_IQ1 = 1;
  localparam QUEUE_MQ = 2;
  localparam NUM_QUEUES = 3;
  localparam CAUSE_NONE = 5'd0;

  // ROB fields that the micro-op does not carry
  localparam EXTRA_INSN_LSB = 0;
  localparam EXTRA_RD_LSB = EXTRA_INSN_LSB + `OOE_ILEN;
  localparam EXTRA_STALE_LSB = EXTRA_RD_LSB + `OOE_AREG_W;
  localparam EXTRA_IS_LOAD = EXTRA_STALE_LSB + `OOE_PREG_W;
  localparam EXTRA_IS_STORE = EXTRA_IS_LOAD + 1;
  localparam EXTRA_DONE = EXTRA_IS_STORE + 1;
  localparam EXTRA_EXC = EXTRA_DONE + 1;
  localparam EXTRA_CAUSE_LSB = EXTRA_EXC + 1;
  localparam EXTRA_SERIALIZE = EXTRA_CAUSE_LSB + `OOE_CAUSE_W;
  localparam EXTRA_W = EXTRA_SERIALIZE + 1;

  wire                   recover = flush_valid || kill_valid;

  // ---------------------------------------------------------------------------
  // OP CLASS DECODE
  // ---------------------------------------------------------------------------
  reg  [ `OOE_OPC_W-1:0] opc;
  reg  [`OOE_FUNC_W-1:0] func;
  reg  [`OOE_AREG_W-1:0] rs1;
  reg  [`OOE_AREG_W-1:0] rs2;
  reg  [`OOE_AREG_W-1:0] rd;
  reg                    fetch_fault;
  reg  [ `OOE_WIDTH-1:0] is_alu;
  reg  [ `OOE_WIDTH-1:0] is_ctrl;
  reg  [ `OOE_WIDTH-1:0] is_csr;
  reg  [ `OOE_WIDTH-1:0] is_mul;
  reg  [ `OOE_WIDTH-1:0] is_div;
  reg  [ `OOE_WIDTH-1:0] is_amo;
  reg  [ `OOE_WIDTH-1:0] is_load;
  reg  [ `OOE_WIDTH-1:0] is_store;
  reg  [ `OOE_WIDTH-1:0] is_illegal;
  reg  [ `OOE_WIDTH-1:0] no_queue;
  reg  [ `OOE_WIDTH-1:0] is_plain_load;
  reg  [ `OOE_WIDTH-1:0] serialize;
  reg                    opc_known;

  always @* begin : class_decode_logic
    integer slot;
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      opc = slot_op[slot*`OOE_DOP_W+`OOE_DOP_OPC_LSB+:`OOE_OPC_W];
      func = slot_op[slot*`OOE_DOP_W+`OOE_DOP_FUNC_LSB+:`OOE_FUNC_W];
      rs1 = slot_op[slot*`OOE_DOP_W+`OOE_DOP_RS1_LSB+:`OOE_AREG_W];
      rs2 = slot_op[slot*`OOE_DOP_W+`OOE_DOP_RS2_LSB+:`OOE_AREG_W];
      rd = slot_op[slot*`OOE_DOP_W+`OOE_DOP_RD_LSB+:`OOE_AREG_W];
      fetch_fault = slot_op[slot*`OOE_DOP_W+`OOE_DOP_FETCH_FAULT];

      is_alu[slot] = !fetch_fault && (opc == `OOE_OPC_ALU);
      is_ctrl[slot] = !fetch_fault &&
          ((opc == `OOE_OPC_BRANCH) || (opc == `OOE_OPC_JAL) || (opc == `OOE_OPC_JALR));
      is_csr[slot] = !fetch_fault && (opc == `OOE_OPC_CSR);
      is_mul[slot] = !fetch_fault && (opc == `OOE_OPC_MUL);
      is_div[slot] = !fetch_fault && (opc == `OOE_OPC_DIV);
      is_amo[slot] = !fetch_fault && (opc == `OOE_OPC_AMO);
      is_load[slot] = !fetch_fault && ((opc == `OOE_OPC_LOAD) ||
          ((opc == `OOE_OPC_AMO) && ({1'b0, func[4:0]} == `OOE_AMO_LR)));
      is_plain_load[slot] = !fetch_fault && (opc == `OOE_OPC_LOAD);
      is_store[slot] = !fetch_fault && ((opc == `OOE_OPC_STORE) ||
          ((opc == `OOE_OPC_AMO) && ({1'b0, func[4:0]} != `OOE_AMO_LR)));

      // Class codes past ILLEGAL are undefined and are treated as ILLEGAL.
      opc_known = (opc <= `OOE_OPC_ILLEGAL);
      is_illegal[slot] = !fetch_fault && ((opc == `OOE_OPC_ILLEGAL) || !opc_known);
      no_queue[slot] = !(is_alu[slot] || is_ctrl[slot] || is_csr[slot] || is_mul[slot] ||
          is_div[slot] || is_load[slot] || is_store[slot]);

      dst_alloc[slot] = !no_queue[slot] && slot_op[slot*`OOE_DOP_W+`OOE_DOP_RD_VALID] &&
          (rd != {`OOE_AREG_W{1'b0}});
      src1_valid[slot] = !no_queue[slot] && slot_op[slot*`OOE_DOP_W+`OOE_DOP_RS1_VALID] &&
          (rs1 != {`OOE_AREG_W{1'b0}});
      src2_valid[slot] = !no_queue[slot] && slot_op[slot*`OOE_DOP_W+`OOE_DOP_RS2_VALID] &&
          (rs2 != {`OOE_AREG_W{1'b0}});
      serialize[slot] = is_csr[slot] && ((func == `OOE_CSR_RW) || (func == `OOE_CSR_RWI) ||
          (rs1 != {`OOE_AREG_W{1'b0}}));
    end
  end

  // ---------------------------------------------------------------------------
  // STEERING AND RESOURCE CHECK
  // ---------------------------------------------------------------------------
  reg [2:0] iq0_dispatch_count_reg;  // rows being inserted by D
  reg [2:0] iq1_dispatch_count_reg;
  reg [2:0] mq_dispatch_count_reg;
  reg alu_toggle_reg;  // next IQ1 ALU op goes to ALU2
  reg alu_toggle;
  reg [`OOE_WIDTH-1:0] prefer_iq1_reg;  // by the ALU op's place among the group's ALU ops

  wire [COUNT_W-1:0] iq0_avail;
  wire [COUNT_W-1:0] iq1_avail;
  wire [COUNT_W-1:0] mq_avail;
  reg [COUNT_W-1:0] iq0_used;
  reg [COUNT_W-1:0] iq1_used;
  reg [COUNT_W-1:0] mq_used;
  reg [COUNT_W-1:0] alloc_used;
  reg [COUNT_W-1:0] load_used;
  reg [COUNT_W-1:0] store_used;
  reg [2:0] load_before[0:`OOE_WIDTH-1];
  reg [2:0] store_before[0:`OOE_WIDTH-1];
  reg [`OOE_WIDTH-1:0] to_queue[0:NUM_QUEUES-1];
  reg [`OOE_IQ_PORT_W-1:0] port[0:`OOE_WIDTH-1];
  reg [`OOE_WIDTH-1:0] alu_to_iq1;
  reg prefer_iq1;
  reg [SLOT_W-1:0] alu_before;  // ALU ops in lower slots
  reg [`OOE_WIDTH-1:0] fits;
  reg ctrl_before;
  reg prefix_ok;
  reg queue_fits;

  assign iq0_avail = (iq0_free_count > {3'b000, iq0_dispatch_count_reg}) ?
      {2'b00, iq0_free_count - {3'b000, iq0_dispatch_count_reg}} : {COUNT_W{1'b0}};
  assign iq1_avail = (iq1_free_count > {3'b000, iq1_dispatch_count_reg}) ?
      {2'b00, iq1_free_count - {3'b000, iq1_dispatch_count_reg}} : {COUNT_W{1'b0}};
  assign mq_avail = (mq_free_count > {3'b000, mq_dispatch_count_reg}) ?
      {2'b00, mq_free_count - {3'b000, mq_dispatch_count_reg}} : {COUNT_W{1'b0}};

  // Ops are steered in slot order against the queues' running free rows, so the decision for
  // a slot never depends on whether a later slot is taken. The preferred queue of each ALU op
  // comes from a register (QUEUE LOAD below) and stays off the free-row path.
  always @* begin : steer_logic
    integer slot;
    iq0_used   = {COUNT_W{1'b0}};
    iq1_used   = {COUNT_W{1'b0}};
    mq_used    = {COUNT_W{1'b0}};
    alloc_used = {COUNT_W{1'b0}};
    load_used  = {COUNT_W{1'b0}};
    store_used = {COUNT_W{1'b0}};
    alu_toggle = alu_toggle_reg;
    ctrl_before = 1'b0;
    prefix_ok  = !recover;
    queue_fits = 1'b0;
    alu_before = {SLOT_W{1'b0}};
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      prefer_iq1 = prefer_iq1_reg[alu_before];
      alu_to_iq1[slot] = is_alu[slot] &&
          ((prefer_iq1 && (iq1_used < iq1_avail)) || (iq0_used >= iq0_avail));
      to_queue[QUEUE_IQ0][slot] = is_ctrl[slot] || is_csr[slot] || is_mul[slot] ||
          (is_alu[slot] && !alu_to_iq1[slot]);
      to_queue[QUEUE_IQ1][slot] = is_div[slot] || alu_to_iq1[slot];
      to_queue[QUEUE_MQ][slot] = is_load[slot] || is_store[slot];

      if (is_mul[slot]) begin
        port[slot] = `OOE_IQ0_MUL;
      end else if (is_div[slot]) begin
        port[slot] = `OOE_IQ1_DIV;
      end else if (alu_to_iq1[slot]) begin
        port[slot] = alu_toggle ? `OOE_IQ1_ALU2 : `OOE_IQ1_ALU1;
      end else if (is_store[slot]) begin
        port[slot] = `OOE_MQ_STORE;
      end else if (is_load[slot]) begin
        port[slot] = `OOE_MQ_LOAD;
      end else begin
        port[slot] = `OOE_IQ0_ALU0;
      end

      load_before[slot] = load_used[2:0];
      store_before[slot] = store_used[2:0];

      // running counts include this slot
      iq0_used = iq0_used + {{(COUNT_W - 1) {1'b0}}, to_queue[QUEUE_IQ0][slot]};
      iq1_used = iq1_used + {{(COUNT_W - 1) {1'b0}}, to_queue[QUEUE_IQ1][slot]};
      mq_used = mq_used + {{(COUNT_W - 1) {1'b0}}, to_queue[QUEUE_MQ][slot]};
      alloc_used = alloc_used + {{(COUNT_W - 1) {1'b0}}, dst_alloc[slot]};
      load_used = load_used + {{(COUNT_W - 1) {1'b0}}, is_load[slot]};
      store_used = store_used + {{(COUNT_W - 1) {1'b0}}, is_store[slot]};
      alu_toggle = alu_toggle ^ alu_to_iq1[slot];
      alu_before = alu_before + {{(SLOT_W - 1) {1'b0}}, is_alu[slot]};

      queue_fits = (iq0_used <= iq0_avail) && (iq1_used <= iq1_avail) && (mq_used <= mq_avail);
      fits[slot] = queue_fits &&
          (alloc_used <= preg_free_count) &&
          (slot[`OOE_ROB_IDX_W-1:0] < rob_free_count) &&
          (load_used <= {{(COUNT_W - `OOE_LQ_IDX_W - 1) {1'b0}}, lq_free_count}) &&
          (store_used <= {{(COUNT_W - `OOE_SQ_IDX_W - 1) {1'b0}}, sq_free_count}) &&
          (!is_ctrl[slot] || ckpt_available) && !ctrl_before;

      prefix_ok = prefix_ok && slot_valid[slot] && fits[slot];
      take[slot] = prefix_ok;
      ctrl_before = ctrl_before || is_ctrl[slot];
    end
  end

  // ALLOCATION COUNTS
  reg [2:0] iq0_take_count;
  reg [2:0] iq1_take_count;
  reg [2:0] mq_take_count;
  reg       alu_toggle_next;

  always @* begin : alloc_count_logic
    integer slot;
    take_count      = 3'd0;
    pop_count       = 3'd0;
    lq_alloc_count  = 3'd0;
    sq_alloc_count  = 3'd0;
    iq0_take_count  = 3'd0;
    iq1_take_count  = 3'd0;
    mq_take_count   = 3'd0;
    alu_toggle_next = alu_toggle_reg;
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      if (take[slot]) begin
        take_count      = take_count + 3'd1;
        pop_count       = pop_count + {2'b00, dst_alloc[slot]};
        lq_alloc_count  = lq_alloc_count + {2'b00, is_load[slot]};
        sq_alloc_count  = sq_alloc_count + {2'b00, is_store[slot]};
        iq0_take_count  = iq0_take_count + {2'b00, to_queue[QUEUE_IQ0][slot]};
        iq1_take_count  = iq1_take_count + {2'b00, to_queue[QUEUE_IQ1][slot]};
        mq_take_count   = mq_take_count + {2'b00, to_queue[QUEUE_MQ][slot]};
        alu_toggle_next = alu_toggle_next ^ alu_to_iq1[slot];
      end
    end
    rob_alloc_count = take_count;
  end

  // A load without a grant goes on untagged.
  assign tag_request = take & is_plain_load & tag_want;

  // The prefix ends at its first control op, so at most one slot takes a checkpoint.
  assign ckpt_take_valid = |(take & is_ctrl);
  assign ckpt_take_id    = ckpt_id;

  always @* begin : sb_alloc_logic
    integer slot;
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      sb_alloc_valid[slot] = take[slot] && dst_alloc[slot];
      sb_alloc_preg[slot*`OOE_PREG_W+:`OOE_PREG_W] =
          dst_preg[slot*`OOE_PREG_W+:`OOE_PREG_W] & {`OOE_PREG_W{dst_alloc[slot]}};
    end
  end

  // ---------------------------------------------------------------------------
  // INDEX ALLOCATION AND MICRO-OP
  // ---------------------------------------------------------------------------
  reg [`OOE_ROB_IDX_W:0] rob_sum;
  reg [ `OOE_LQ_IDX_W:0] lq_sum;
  reg [ `OOE_SQ_IDX_W:0] sq_sum;
  reg [  `OOE_MOP_W-1:0] mop     [0:`OOE_WIDTH-1];
  reg [     EXTRA_W-1:0] extra   [0:`OOE_WIDTH-1];
  reg [ `OOE_AREG_W-1:0] zimm;

  always @* begin : mop_logic
    integer slot;
    rob_sum = {(`OOE_ROB_IDX_W + 1) {1'b0}};
    lq_sum  = {(`OOE_LQ_IDX_W + 1) {1'b0}};
    sq_sum  = {(`OOE_SQ_IDX_W + 1) {1'b0}};
    zimm    = {`OOE_AREG_W{1'b0}};
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      rob_sum = {1'b0, rob_tail} + slot[`OOE_ROB_IDX_W:0];
      if (rob_sum >= ROB_DEPTH[`OOE_ROB_IDX_W:0]) begin
        rob_sum = rob_sum - ROB_DEPTH[`OOE_ROB_IDX_W:0];
      end
      lq_sum = {1'b0, lq_tail} + {{(`OOE_LQ_IDX_W - 2) {1'b0}}, load_before[slot]};
      if (lq_sum >= `OOE_LQ_DEPTH) begin
        lq_sum = lq_sum - `OOE_LQ_DEPTH;
      end
      sq_sum = {1'b0, sq_tail} + {{(`OOE_SQ_IDX_W - 2) {1'b0}}, store_before[slot]};
      if (sq_sum >= `OOE_SQ_DEPTH) begin
        sq_sum = sq_sum - `OOE_SQ_DEPTH;
      end

      // The CSR immediate forms carry zimm in the first source field with its valid clear.
      zimm = slot_op[slot*`OOE_DOP_W+`OOE_DOP_RS1_LSB+:`OOE_AREG_W];

      mop[slot] = {`OOE_MOP_W{1'b0}};
      mop[slot][`OOE_MOP_OPC_MSB:`OOE_MOP_OPC_LSB] =
          slot_op[slot*`OOE_DOP_W+`OOE_DOP_OPC_LSB+:`OOE_OPC_W];
      mop[slot][`OOE_MOP_FUNC_MSB:`OOE_MOP_FUNC_LSB] =
          slot_op[slot*`OOE_DOP_W+`OOE_DOP_FUNC_LSB+:`OOE_FUNC_W];
      mop[slot][`OOE_MOP_WORD] = slot_op[slot*`OOE_DOP_W+`OOE_DOP_WORD];
      mop[slot][`OOE_MOP_SRC1_SEL_MSB:`OOE_MOP_SRC1_SEL_LSB] =
          slot_op[slot*`OOE_DOP_W+`OOE_DOP_SRC1_SEL_LSB+:2];
      mop[slot][`OOE_MOP_SRC2_SEL] = slot_op[slot*`OOE_DOP_W+`OOE_DOP_SRC2_SEL];
      if (src1_valid[slot]) begin
        mop[slot][`OOE_MOP_SRC1_MSB:`OOE_MOP_SRC1_LSB] = src1_preg[slot*`OOE_PREG_W+:`OOE_PREG_W];
      end else if (is_csr[slot]) begin
        mop[slot][`OOE_MOP_SRC1_MSB:`OOE_MOP_SRC1_LSB] = {
          {(`OOE_PREG_W - `OOE_AREG_W) {1'b0}}, zimm
        };
      end
      mop[slot][`OOE_MOP_SRC1_VALID] = src1_valid[slot];
      if (src2_valid[slot]) begin
        mop[slot][`OOE_MOP_SRC2_MSB:`OOE_MOP_SRC2_LSB] = src2_preg[slot*`OOE_PREG_W+:`OOE_PREG_W];
      end
      mop[slot][`OOE_MOP_SRC2_VALID] = src2_valid[slot];
      if (dst_alloc[slot]) begin
        mop[slot][`OOE_MOP_DST_MSB:`OOE_MOP_DST_LSB] = dst_preg[slot*`OOE_PREG_W+:`OOE_PREG_W];
      end
      mop[slot][`OOE_MOP_DST_VALID] = dst_alloc[slot];
      mop[slot][`OOE_MOP_IMM_MSB:`OOE_MOP_IMM_LSB] = slot_op[slot*`OOE_DOP_W+`OOE_DOP_IMM_LSB+:32];
      mop[slot][`OOE_MOP_PC_MSB:`OOE_MOP_PC_LSB] =
          slot_op[slot*`OOE_DOP_W+`OOE_DOP_PC_LSB+:`OOE_XLEN];
      mop[slot][`OOE_MOP_ROB_MSB:`OOE_MOP_ROB_LSB] = rob_sum[`OOE_ROB_IDX_W-1:0];
      if (is_ctrl[slot]) begin
        mop[slot][`OOE_MOP_CKPT_MSB:`OOE_MOP_CKPT_LSB] = ckpt_id;
      end
      if (is_load[slot]) begin
        mop[slot][`OOE_MOP_LQ_MSB:`OOE_MOP_LQ_LSB] = lq_sum[`OOE_LQ_IDX_W-1:0];
      end
      if (is_load[slot] || is_store[slot]) begin
        mop[slot][`OOE_MOP_SQ_MSB:`OOE_MOP_SQ_LSB] = sq_sum[`OOE_SQ_IDX_W-1:0];
      end
      mop[slot][`OOE_MOP_HEAD_ONLY] = is_csr[slot] || is_amo[slot];
      mop[slot][`OOE_MOP_PREDICTED] = predicted[slot];

      extra[slot] = {EXTRA_W{1'b0}};
      extra[slot][EXTRA_INSN_LSB+:`OOE_ILEN] = slot_op[slot*`OOE_DOP_W+`OOE_DOP_INSN_LSB+:`OOE_ILEN];
      if (dst_alloc[slot]) begin
        extra[slot][EXTRA_RD_LSB+:`OOE_AREG_W] = slot_op[slot*`OOE_DOP_W+`OOE_DOP_RD_LSB+:`OOE_AREG_W];
        extra[slot][EXTRA_STALE_LSB+:`OOE_PREG_W] = stale_preg[slot*`OOE_PREG_W+:`OOE_PREG_W];
      end
      extra[slot][EXTRA_IS_LOAD] = is_load[slot];
      extra[slot][EXTRA_IS_STORE] = is_store[slot];
      extra[slot][EXTRA_DONE] = no_queue[slot];
      extra[slot][EXTRA_EXC] = slot_op[slot*`OOE_DOP_W+`OOE_DOP_FETCH_FAULT] || is_illegal[slot];
      if (slot_op[slot*`OOE_DOP_W+`OOE_DOP_FETCH_FAULT]) begin
        extra[slot][EXTRA_CAUSE_LSB+:`OOE_CAUSE_W] = `OOE_EXC_INSN_ACCESS;
      end else if (is_illegal[slot]) begin
        extra[slot][EXTRA_CAUSE_LSB+:`OOE_CAUSE_W] = `OOE_EXC_ILLEGAL;
      end else begin
        extra[slot][EXTRA_CAUSE_LSB+:`OOE_CAUSE_W] = CAUSE_NONE;
      end
      extra[slot][EXTRA_SERIALIZE] = serialize[slot];
    end
  end

  // ---------------------------------------------------------------------------
  // RENAME TO DISPATCH REGISTER
  // ---------------------------------------------------------------------------
  reg [    `OOE_WIDTH-1:0] d_valid_reg;
  reg [    `OOE_MOP_W-1:0] d_mop_reg       [0:`OOE_WIDTH-1];
  reg [       EXTRA_W-1:0] d_extra_reg     [0:`OOE_WIDTH-1];
  reg [    `OOE_WIDTH-1:0] d_iq0_reg;
  reg [    `OOE_WIDTH-1:0] d_iq1_reg;
  reg [    `OOE_WIDTH-1:0] d_mq_reg;
  reg [`OOE_IQ_PORT_W-1:0] d_port_reg      [0:`OOE_WIDTH-1];
  reg [      NUM_TAGS-1:0] d_vector_reg    [0:`OOE_WIDTH-1];
  reg [    `OOE_WIDTH-1:0] d_own_valid_reg;
  reg [         TAG_W-1:0] d_own_tag_reg   [0:`OOE_WIDTH-1];
  reg [    `OOE_WIDTH-1:0] d_branch_reg;
  reg [ `OOE_BRMASK_W-1:0] d_mask_reg;
  reg                      d_bru_valid_reg;
  reg [   `OOE_CKPT_W-1:0] d_bru_ckpt_reg;
  reg [     `OOE_XLEN-1:0] d_bru_npc_reg;
  reg [     `OOE_XLEN-1:0] ctrl_npc;

  always @* begin : ctrl_npc_logic
    integer slot;
    ctrl_npc = {`OOE_XLEN{1'b0}};
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      if (take[slot] && is_ctrl[slot]) begin
        ctrl_npc = slot_op[slot*`OOE_DOP_W+`OOE_DOP_NPC_LSB+:`OOE_XLEN];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg            <= {`OOE_WIDTH{1'b0}};
      d_bru_valid_reg        <= 1'b0;
      iq0_dispatch_count_reg <= 3'd0;
      iq1_dispatch_count_reg <= 3'd0;
      mq_dispatch_count_reg  <= 3'd0;
      alu_toggle_reg         <= 1'b0;
    end else begin
      d_valid_reg            <= take;
      d_bru_valid_reg        <= ckpt_take_valid;
      iq0_dispatch_count_reg <= iq0_take_count;
      iq1_dispatch_count_reg <= iq1_take_count;
      mq_dispatch_count_reg  <= mq_take_count;
      alu_toggle_reg         <= alu_toggle_next;
    end
  end

  // Payload loads only with a renamed op, so idle slots hold their flops.
  always @(posedge clk) begin : d_payload_update
    integer slot;
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      if (take[slot]) begin
        d_mop_reg[slot]   <= mop[slot];
        d_extra_reg[slot] <= extra[slot];
        d_iq0_reg[slot]   <= to_queue[QUEUE_IQ0][slot];
        d_iq1_reg[slot]   <= to_queue[QUEUE_IQ1][slot];
        d_mq_reg[slot]    <= to_queue[QUEUE_MQ][slot];
        d_port_reg[slot]  <= port[slot];
        d_vector_reg[slot] <= source_vector[slot*NUM_TAGS+:NUM_TAGS];
        d_own_valid_reg[slot] <= tag_grant[slot];
        d_own_tag_reg[slot] <= tag_grant_tag[slot*TAG_W+:TAG_W];
        d_branch_reg[slot] <= is_ctrl[slot];
      end
    end
  end

  always @(posedge clk) begin
    if (|take) begin
      d_mask_reg <= branch_mask;
    end
    if (ckpt_take_valid) begin
      d_bru_ckpt_reg <= ckpt_id;
      d_bru_npc_reg  <= ctrl_npc;
    end
  end

  // ---------------------------------------------------------------------------
  // QUEUE LOAD
  // ---------------------------------------------------------------------------
  // The queues count their unissued rows from their row registers a cycle late, so the ops that
  // dispatch inserts in this cycle and inserted in the last one are added here. The group in
  // rename is left out to keep the take count off the preference.
  localparam LOAD_W = 8;
  localparam [LOAD_W-1:0] STEER_STEP = 8'd3;  // load change when one ALU op moves from IQ0 to IQ1
  localparam [LOAD_W-1:0] STEER_MARGIN = 8'd5;
  localparam [`OOE_WIDTH-1:0] PREFER_EMPTY = {{(`OOE_WIDTH - 2) {1'b0}}, 2'b11};

  reg [           2:0] iq0_insert_reg;  // dispatch counts of the last cycle
  reg [           2:0] iq1_insert_reg;
  reg [    LOAD_W-1:0] iq0_load;
  reg [    LOAD_W-1:0] iq1_load;
  reg [`OOE_WIDTH-1:0] prefer_iq1_next;

  // The ALU op at place k of the next group prefers IQ1 while the IQ1 load, with k more ops,
  // stays within the margin of twice the IQ0 load. IQ1 has two ALU ports to IQ0's one.
  always @* begin : queue_load_logic
    integer slot;
    iq0_load = {2'b00, iq0_unissued_count} + {5'b00000, iq0_dispatch_count_reg} +
        {5'b00000, iq0_insert_reg};
    iq1_load = {2'b00, iq1_unissued_count} + {5'b00000, iq1_dispatch_count_reg} +
        {5'b00000, iq1_insert_reg};

    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      prefer_iq1_next[slot] = (iq1_load + STEER_STEP * slot[LOAD_W-1:0]) <=
          (iq0_load + iq0_load + STEER_MARGIN);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      prefer_iq1_reg <= PREFER_EMPTY;
      iq0_insert_reg <= 3'd0;
      iq1_insert_reg <= 3'd0;
    end else begin
      prefer_iq1_reg <= prefer_iq1_next;
      iq0_insert_reg <= iq0_dispatch_count_reg;
      iq1_insert_reg <= iq1_dispatch_count_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // DISPATCH STAGE OUTPUTS
  // ---------------------------------------------------------------------------
  wire [`OOE_WIDTH-1:0] d_live = d_valid_reg & {`OOE_WIDTH{!recover}};

  assign rob_write_valid  = d_live;
  assign iq0_insert_valid = d_live & d_iq0_reg;
  assign iq1_insert_valid = d_live & d_iq1_reg;
  assign mq_insert_valid  = d_live & d_mq_reg;
  assign bru_write_valid  = d_bru_valid_reg && !recover;
  assign bru_write_ckpt   = d_bru_ckpt_reg;
  assign bru_write_npc    = d_bru_npc_reg;

  genvar g;
  generate
    for (g = 0; g < `OOE_WIDTH; g = g + 1) begin : g_out
      wire [`OOE_MOP_W-1:0] out_mop = d_mop_reg[g];
      wire [   EXTRA_W-1:0] out_extra = d_extra_reg[g];
      wire [`OOE_ROBE_W-1:0] entry;

      assign entry[`OOE_ROBE_PC_MSB:`OOE_ROBE_PC_LSB] = out_mop[`OOE_MOP_PC_MSB:`OOE_MOP_PC_LSB];
      assign entry[`OOE_ROBE_INSN_MSB:`OOE_ROBE_INSN_LSB] = out_extra[EXTRA_INSN_LSB+:`OOE_ILEN];
      assign entry[`OOE_ROBE_OPC_MSB:`OOE_ROBE_OPC_LSB] = out_mop[`OOE_MOP_OPC_MSB:`OOE_MOP_OPC_LSB];
      assign entry[`OOE_ROBE_FUNC_MSB:`OOE_ROBE_FUNC_LSB] =
          out_mop[`OOE_MOP_FUNC_MSB:`OOE_MOP_FUNC_LSB];
      assign entry[`OOE_ROBE_RD_MSB:`OOE_ROBE_RD_LSB] = out_extra[EXTRA_RD_LSB+:`OOE_AREG_W];
      assign entry[`OOE_ROBE_DST_VALID] = out_mop[`OOE_MOP_DST_VALID];
      assign entry[`OOE_ROBE_DST_MSB:`OOE_ROBE_DST_LSB] = out_mop[`OOE_MOP_DST_MSB:`OOE_MOP_DST_LSB];
      assign entry[`OOE_ROBE_STALE_MSB:`OOE_ROBE_STALE_LSB] = out_extra[EXTRA_STALE_LSB+:`OOE_PREG_W];
      assign entry[`OOE_ROBE_IS_LOAD] = out_extra[EXTRA_IS_LOAD];
      assign entry[`OOE_ROBE_IS_STORE] = out_extra[EXTRA_IS_STORE];
      assign entry[`OOE_ROBE_DONE] = out_extra[EXTRA_DONE];
      assign entry[`OOE_ROBE_EXC] = out_extra[EXTRA_EXC];
      assign entry[`OOE_ROBE_CAUSE_MSB:`OOE_ROBE_CAUSE_LSB] = out_extra[EXTRA_CAUSE_LSB+:`OOE_CAUSE_W];
      assign entry[`OOE_ROBE_SERIALIZE] = out_extra[EXTRA_SERIALIZE];

      assign rob_write_idx[g*`OOE_ROB_IDX_W+:`OOE_ROB_IDX_W] =
          out_mop[`OOE_MOP_ROB_MSB:`OOE_MOP_ROB_LSB];
      assign rob_write_entry[g*`OOE_ROBE_W+:`OOE_ROBE_W] = entry;
      assign insert_mop[g*`OOE_MOP_W+:`OOE_MOP_W] = out_mop;
      assign insert_br_mask[g*`OOE_BRMASK_W+:`OOE_BRMASK_W] = d_mask_reg & ~resolve_mask;
      assign insert_port[g*`OOE_IQ_PORT_W+:`OOE_IQ_PORT_W] = d_port_reg[g];
      assign insert_vector[g*NUM_TAGS+:NUM_TAGS] = d_vector_reg[g];
      assign insert_own_valid[g] = d_own_valid_reg[g];
      assign insert_own_tag[g*TAG_W+:TAG_W] = d_own_tag_reg[g];
      assign insert_branch[g] = d_branch_reg[g];
    end
  endgenerate

endmodule
