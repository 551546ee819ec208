// Predictor lookups for the next rename group and the speculation decision of each load slot.
`include "ooe_defs.vh"
`include "ooe_lap_defs.vh"

module ooe_predict_stage #(
    parameter INT_IQ_DEPTH = 24,
    parameter MEM_IQ_DEPTH = 20,
    parameter NUM_TAGS     = 16,
    parameter TAG_W        = $clog2(NUM_TAGS)
) (
    input wire clk,
    input wire rst_n,

    // LOOKUP, the group the decode buffer expects to hold next cycle
    input wire [           `OOE_WIDTH-1:0] lookup_valid,
    input wire [`OOE_WIDTH*`OOE_DOP_W-1:0] lookup_op,

    // RENAME
    input  wire [ `OOE_WIDTH*`OOE_DOP_W-1:0] slot_op,
    input  wire [            `OOE_WIDTH-1:0] take,
    input  wire [            `OOE_WIDTH-1:0] src1_valid,
    input  wire [`OOE_WIDTH*`OOE_PREG_W-1:0] src1_preg,
    input  wire [            `OOE_WIDTH-1:0] dst_alloc,
    input  wire [`OOE_WIDTH*`OOE_PREG_W-1:0] dst_preg,
    input  wire [        `OOE_NUM_PREGS-1:0] preg_ready,
    input  wire [         `OOE_SQ_IDX_W-1:0] sq_tail,
    input  wire [         `OOE_LQ_IDX_W-1:0] lq_tail,
    output reg  [            `OOE_WIDTH-1:0] tag_want,
    output wire [            `OOE_WIDTH-1:0] predicted,
    input  wire [            `OOE_WIDTH-1:0] tag_grant,
    input  wire [      `OOE_WIDTH*TAG_W-1:0] tag_grant_tag,

    // LOAD-QUEUE ALLOCATION FIELDS
    output reg [                 `OOE_WIDTH-1:0] lq_alloc_predicted,
    output reg [                 `OOE_WIDTH-1:0] lq_alloc_fill_allow,
    output reg [`OOE_WIDTH*`OOE_LAP_ENTRY_W-1:0] lq_alloc_lap_entry,
    output reg [                 `OOE_WIDTH-1:0] lq_alloc_lap_valid,
    output reg [ `OOE_WIDTH*`OOE_LAP_ADDR_W-1:0] lq_alloc_lap_addr,
    output reg [     `OOE_WIDTH*`OOE_PREG_W-1:0] lq_alloc_dst_preg,
    output reg [           `OOE_WIDTH*TAG_W-1:0] lq_alloc_own_tag,
    output reg [                 `OOE_WIDTH-1:0] lq_alloc_wait_valid,
    output reg [   `OOE_WIDTH*`OOE_SQ_IDX_W-1:0] lq_alloc_wait_sq,
    output reg [               `OOE_WIDTH*3-1:0] lq_alloc_func,
    output reg [   `OOE_WIDTH*`OOE_SQ_IDX_W-1:0] lq_alloc_sq,

    // LEAD FILL to the data cache
    output wire                                   lead_valid,
    output wire [`OOE_PADDR_W-1:`OOE_DC_OFFSET_W] lead_line,

    // TRAINING AND EVENTS
    input wire                       lap_train_valid,
    input wire [               63:0] lap_train_pc,
    input wire [`OOE_LAP_ADDR_W-1:0] lap_train_addr,
    input wire [  `OOE_LQ_IDX_W-1:0] lap_train_lq_index,
    input wire                       hit_train_valid,
    input wire [               63:0] hit_train_pc,
    input wire                       hit_train_hit,
    input wire                       train_speculated,
    input wire                       train_predicted,
    input wire                       addr_train_valid,
    input wire [               63:0] addr_train_pc,
    input wire                       addr_train_correct,
    input wire                       order_train_valid,
    input wire [               63:0] order_train_load_pc,
    input wire [               63:0] order_train_store_pc,
    input wire                       store_exec_valid,
    input wire [  `OOE_SQ_IDX_W-1:0] store_exec_sq_index,
    input wire [  `OOE_SQ_DEPTH-1:0] kill_sq_mask,
    input wire                       checkpoint_valid,
    input wire [    `OOE_CKPT_W-1:0] checkpoint_id,
    input wire                       kill_valid,
    input wire [    `OOE_CKPT_W-1:0] kill_checkpoint,
    input wire                       flush_valid,

    // GOVERNOR
    input  wire [ 7:0] spec_ctl,
    input  wire [ 5:0] issue_count,
    input  wire [17:0] reissue_count,
    output wire [ 1:0] throttle_level,
    output wire [ 5:0] iq0_reserve_cap,
    output wire [ 5:0] iq1_reserve_cap,
    output wire [ 5:0] mq_reserve_cap
);

  localparam SET_W = 6;

  // ---------------------------------------------------------------------------
  // LOOKUP SLOTS
  // ---------------------------------------------------------------------------
  reg [   `OOE_WIDTH-1:0] lookup_load;
  reg [   `OOE_WIDTH-1:0] lookup_memory;
  reg [`OOE_WIDTH*64-1:0] lookup_pc;
  reg [   `OOE_OPC_W-1:0] lookup_opc;

  always @* begin : lookup_decode_logic
    integer slot;
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      lookup_opc = lookup_op[slot*`OOE_DOP_W+`OOE_DOP_OPC_LSB+:`OOE_OPC_W];
      lookup_load[slot] = lookup_valid[slot] &&
          !lookup_op[slot*`OOE_DOP_W+`OOE_DOP_FETCH_FAULT] && (lookup_opc == `OOE_OPC_LOAD);
      lookup_memory[slot] = lookup_valid[slot] &&
          !lookup_op[slot*`OOE_DOP_W+`OOE_DOP_FETCH_FAULT] &&
          ((lookup_opc == `OOE_OPC_LOAD) || (lookup_opc == `OOE_OPC_STORE));
      lookup_pc[slot*64+:64] = lookup_op[slot*`OOE_DOP_W+`OOE_DOP_PC_LSB+:64];
    end
  end

  // ---------------------------------------------------------------------------
  // RENAME SLOT DECODE
  // ---------------------------------------------------------------------------
  reg [`OOE_WIDTH-1:0] plain_load;
  reg [`OOE_WIDTH-1:0] plain_store;
  reg [`OOE_WIDTH-1:0] lq_load;  // takes a load-queue entry
  reg [`OOE_WIDTH-1:0] sq_store;  // takes a store-queue entry
  reg [           2:0] load_before                            [0:`OOE_WIDTH-1];
  reg [           2:0] store_before                           [0:`OOE_WIDTH-1];
  reg [`OOE_OPC_W-1:0] opc;
  reg [           4:0] amo_func;
  reg                  fetch_fault;
  reg                  is_lr;
  reg [           2:0] load_used;
  reg [           2:0] store_used;

  always @* begin : slot_decode_logic
    integer slot;
    load_used  = 3'd0;
    store_used = 3'd0;
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      opc = slot_op[slot*`OOE_DOP_W+`OOE_DOP_OPC_LSB+:`OOE_OPC_W];
      amo_func = slot_op[slot*`OOE_DOP_W+`OOE_DOP_FUNC_LSB+:5];
      fetch_fault = slot_op[slot*`OOE_DOP_W+`OOE_DOP_FETCH_FAULT];
      is_lr = ({1'b0, amo_func} == `OOE_AMO_LR);

      plain_load[slot] = !fetch_fault && (opc == `OOE_OPC_LOAD);
      plain_store[slot] = !fetch_fault && (opc == `OOE_OPC_STORE);
      lq_load[slot] = !fetch_fault && ((opc == `OOE_OPC_LOAD) || ((opc == `OOE_OPC_AMO) && is_lr));
      sq_store[slot] = !fetch_fault && ((opc == `OOE_OPC_STORE) ||
          ((opc == `OOE_OPC_AMO) && !is_lr));

      load_before[slot] = load_used;
      store_before[slot] = store_used;
      load_used = load_used + {2'b00, lq_load[slot]};
      store_used = store_used + {2'b00, sq_store[slot]};
    end
  end

  // ---------------------------------------------------------------------------
  // LOAD-ADDRESS PREDICTOR
  // ---------------------------------------------------------------------------
  reg [`OOE_WIDTH*`OOE_LQ_IDX_W-1:0] rename_lq_index;
  reg [             `OOE_LQ_IDX_W:0] lq_sum;

  always @* begin : lq_index_logic
    integer slot;
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      lq_sum = {1'b0, lq_tail} + {{(`OOE_LQ_IDX_W - 2) {1'b0}}, load_before[slot]};
      if (lq_sum >= `OOE_LQ_DEPTH) begin
        lq_sum = lq_sum - `OOE_LQ_DEPTH;
      end
      rename_lq_index[slot*`OOE_LQ_IDX_W+:`OOE_LQ_IDX_W] = lq_sum[`OOE_LQ_IDX_W-1:0];
    end
  end

  wire [                  `OOE_WIDTH-1:0] lap_predict_valid;
  wire [  `OOE_WIDTH*`OOE_LAP_ADDR_W-1:0] lap_predict_addr;
  wire [                  `OOE_WIDTH-1:0] lap_predict_lead;
  wire [`OOE_WIDTH*`OOE_LAP_STRIDE_W-1:0] lap_predict_stride;

  // Every renamed load counts as an instance, whether or not rename used its prediction.
  ooe_lap u_lap (
      .clk             (clk),
      .rst_n           (rst_n),
      .lookup_valid    (lookup_load),
      .lookup_pc       (lookup_pc),
      .predict_valid   (lap_predict_valid),
      .predict_addr    (lap_predict_addr),
      .predict_lead    (lap_predict_lead),
      .predict_stride  (lap_predict_stride),
      .lookup_accept   (take & plain_load),
      .accept_lq_index (rename_lq_index),
      .train_valid     (lap_train_valid),
      .train_pc        (lap_train_pc),
      .train_addr      (lap_train_addr),
      .train_lq_index  (lap_train_lq_index),
      .checkpoint_valid(checkpoint_valid),
      .checkpoint_id   (checkpoint_id),
      .kill_valid      (kill_valid),
      .kill_checkpoint (kill_checkpoint),
      .flush_valid     (flush_valid)
  );

  // ---------------------------------------------------------------------------
  // SPECULATION GOVERNOR
  // ---------------------------------------------------------------------------
  wire [`OOE_WIDTH-1:0] hit_predict;
  wire [`OOE_WIDTH-1:0] addr_allow;
  wire [`OOE_WIDTH-1:0] fill_allow;
  wire [`OOE_WIDTH-1:0] lead_allow;

  ooe_governor #(
      .INT_IQ_DEPTH(INT_IQ_DEPTH),
      .MEM_IQ_DEPTH(MEM_IQ_DEPTH)
  ) u_governor (
      .clk               (clk),
      .rst_n             (rst_n),
      .spec_ctl          (spec_ctl),
      .lookup_valid      (lookup_load),
      .lookup_pc         (lookup_pc),
      .hit_predict       (hit_predict),
      .addr_allow        (addr_allow),
      .fill_allow        (fill_allow),
      .lead_allow        (lead_allow),
      .hit_train_valid   (hit_train_valid),
      .hit_train_pc      (hit_train_pc),
      .hit_train_hit     (hit_train_hit),
      .train_speculated  (train_speculated),
      .train_predicted   (train_predicted),
      .addr_train_valid  (addr_train_valid),
      .addr_train_pc     (addr_train_pc),
      .addr_train_correct(addr_train_correct),
      .issue_count       (issue_count),
      .reissue_count     (reissue_count),
      .throttle_level    (throttle_level),
      .iq0_reserve_cap   (iq0_reserve_cap),
      .iq1_reserve_cap   (iq1_reserve_cap),
      .mq_reserve_cap    (mq_reserve_cap)
  );

  // ---------------------------------------------------------------------------
  // STORE-SET PREDICTOR
  // ---------------------------------------------------------------------------
  reg  [              `OOE_WIDTH-1:0] rename_store;
  reg  [`OOE_WIDTH*`OOE_SQ_IDX_W-1:0] rename_sq_index;
  reg  [             `OOE_SQ_IDX_W:0] sq_sum;
  wire [              `OOE_WIDTH-1:0] wait_valid;
  wire [`OOE_WIDTH*`OOE_SQ_IDX_W-1:0] wait_sq_index;

  always @* begin : sq_index_logic
    integer slot;
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      sq_sum = {1'b0, sq_tail} + {{(`OOE_SQ_IDX_W - 2) {1'b0}}, store_before[slot]};
      if (sq_sum >= `OOE_SQ_DEPTH) begin
        sq_sum = sq_sum - `OOE_SQ_DEPTH;
      end
      rename_store[slot] = plain_store[slot];
      rename_sq_index[slot*`OOE_SQ_IDX_W+:`OOE_SQ_IDX_W] = sq_sum[`OOE_SQ_IDX_W-1:0];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Rename needs only the wait answer, not the set or the training and clear strobes.
  wire [      `OOE_WIDTH-1:0] set_valid;
  wire [`OOE_WIDTH*SET_W-1:0] set_id;
  wire                        store_set_train_accept;
  wire                        store_set_clear_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  ooe_store_set u_store_set (
      .clk                (clk),
      .rst_n              (rst_n),
      .lookup_valid       (lookup_memory),
      .lookup_pc          (lookup_pc),
      .set_valid          (set_valid),
      .set_id             (set_id),
      .rename_valid       (take),
      .rename_store       (rename_store),
      .rename_sq_index    (rename_sq_index),
      .wait_valid         (wait_valid),
      .wait_sq_index      (wait_sq_index),
      .store_exec_valid   (store_exec_valid),
      .store_exec_sq_index(store_exec_sq_index),
      .kill_sq_mask       (kill_sq_mask),
      .flush_valid        (flush_valid),
      .train_valid        (order_train_valid),
      .train_load_pc      (order_train_load_pc),
      .train_store_pc     (order_train_store_pc),
      .train_accept       (store_set_train_accept),
      .clear_valid        (store_set_clear_valid)
  );

  // ---------------------------------------------------------------------------
  // SPECULATION DECISION
  // ---------------------------------------------------------------------------
  reg [ `OOE_WIDTH-1:0] base_pending;
  reg [ `OOE_WIDTH-1:0] predict_want;
  reg [`OOE_AREG_W-1:0] base_areg;
  reg                   written_before;

  // The base is pending when its scoreboard column is not ready or an earlier slot of the
  // group writes it, because the free list can hand out a register whose column is still set.
  always @* begin : decision_logic
    integer slot;
    integer older;
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      base_areg = slot_op[slot*`OOE_DOP_W+`OOE_DOP_RS1_LSB+:`OOE_AREG_W];
      written_before = 1'b0;
      for (older = 0; older < slot; older = older + 1) begin
        if (dst_alloc[older] &&
            (slot_op[older*`OOE_DOP_W+`OOE_DOP_RD_LSB+:`OOE_AREG_W] == base_areg)) begin
          written_before = 1'b1;
        end
      end
      base_pending[slot] = src1_valid[slot] &&
          (!preg_ready[src1_preg[slot*`OOE_PREG_W+:`OOE_PREG_W]] || written_before);

      predict_want[slot] = plain_load[slot] && lap_predict_valid[slot] && addr_allow[slot] &&
          base_pending[slot];
      tag_want[slot] = predict_want[slot] || (plain_load[slot] && hit_predict[slot]);
    end
  end

  assign predicted = predict_want & tag_grant;

  // ---------------------------------------------------------------------------
  // LEAD FILL
  // ---------------------------------------------------------------------------
  // The youngest renamed load with a full-confidence stride address asks the
  // data cache for the line LEAD_MIN_SHIFT or more strides ahead, and at
  // least 2^LEAD_LOG bytes ahead.
  localparam LEAD_LOG = 10;
  localparam LEAD_MIN_SHIFT = 1;
  localparam LINE_W = `OOE_PADDR_W - `OOE_DC_OFFSET_W;

  reg [       `OOE_WIDTH-1:0] lead_candidate;
  reg                         lead_pick_valid;
  reg [  `OOE_LAP_ADDR_W-1:0] lead_pick_addr;
  reg [`OOE_LAP_STRIDE_W-1:0] lead_pick_stride;

  always @* begin : lead_pick_logic
    integer slot;
    lead_pick_valid  = 1'b0;
    lead_pick_addr   = lap_predict_addr[0+:`OOE_LAP_ADDR_W];
    lead_pick_stride = lap_predict_stride[0+:`OOE_LAP_STRIDE_W];
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      lead_candidate[slot] = take[slot] && plain_load[slot] && lead_allow[slot] &&
          lap_predict_lead[slot] &&
          (lap_predict_stride[slot*`OOE_LAP_STRIDE_W+:`OOE_LAP_STRIDE_W] != {`OOE_LAP_STRIDE_W{1'b0}});
      if (lead_candidate[slot]) begin
        lead_pick_valid  = 1'b1;
        lead_pick_addr   = lap_predict_addr[slot*`OOE_LAP_ADDR_W+:`OOE_LAP_ADDR_W];
        lead_pick_stride = lap_predict_stride[slot*`OOE_LAP_STRIDE_W+:`OOE_LAP_STRIDE_W];
      end
    end
  end

  reg                         lead_base_valid_reg;
  reg [  `OOE_LAP_ADDR_W-1:0] lead_base_addr_reg;
  reg [`OOE_LAP_STRIDE_W-1:0] lead_stride_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lead_base_valid_reg <= 1'b0;
    end else begin
      lead_base_valid_reg <= lead_pick_valid && !flush_valid && !kill_valid;
    end
  end

  always @(posedge clk) begin
    if (lead_pick_valid) begin
      lead_base_addr_reg <= lead_pick_addr;
      lead_stride_reg    <= lead_pick_stride;
    end
  end

  // lead distance
  reg [`OOE_LAP_STRIDE_W-1:0] lead_magnitude;
  reg [                  3:0] lead_msb;
  reg [                  3:0] lead_shift;
  reg [  `OOE_LAP_ADDR_W-1:0] lead_offset;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the line of the lead address is sent
  reg [  `OOE_LAP_ADDR_W-1:0] lead_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin : lead_distance_logic
    integer bit_index;
    lead_magnitude = lead_stride_reg[`OOE_LAP_STRIDE_W-1] ? ~lead_stride_reg : lead_stride_reg;
    lead_msb = 4'd0;
    for (bit_index = 1; bit_index < `OOE_LAP_STRIDE_W; bit_index = bit_index + 1) begin
      if (lead_magnitude[bit_index]) lead_msb = bit_index[3:0];
    end
    if ({1'b0, lead_msb} + LEAD_MIN_SHIFT >= LEAD_LOG) lead_shift = LEAD_MIN_SHIFT;
    else lead_shift = LEAD_LOG - lead_msb;
    lead_offset = {{(`OOE_LAP_ADDR_W - `OOE_LAP_STRIDE_W) {lead_stride_reg[`OOE_LAP_STRIDE_W-1]}},
                   lead_stride_reg} << lead_shift;
    lead_addr = lead_base_addr_reg + lead_offset;
  end

  // A lead to the line of the previous lead is dropped.
  reg lead_valid_reg;
  reg [LINE_W-1:0] lead_line_reg;

  wire [LINE_W-1:0] lead_next_line = lead_addr[`OOE_PADDR_W-1:`OOE_DC_OFFSET_W];
  wire lead_send = lead_base_valid_reg && !flush_valid && !kill_valid &&
      lead_next_line != lead_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lead_valid_reg <= 1'b0;
    end else begin
      lead_valid_reg <= lead_send;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lead_line_reg <= {LINE_W{1'b0}};
    end else if (lead_send) begin
      lead_line_reg <= lead_next_line;
    end
  end

  assign lead_valid = lead_valid_reg;
  assign lead_line  = lead_line_reg;

  // ---------------------------------------------------------------------------
  // LOAD-QUEUE ALLOCATION, packed by load order
  // ---------------------------------------------------------------------------
  always @* begin : lq_alloc_logic
    integer field;
    integer slot;
    lq_alloc_predicted  = {`OOE_WIDTH{1'b0}};
    lq_alloc_fill_allow = {`OOE_WIDTH{1'b0}};
    lq_alloc_lap_entry  = {`OOE_WIDTH * `OOE_LAP_ENTRY_W{1'b0}};
    lq_alloc_lap_valid  = {`OOE_WIDTH{1'b0}};
    lq_alloc_lap_addr   = {`OOE_WIDTH * `OOE_LAP_ADDR_W{1'b0}};
    lq_alloc_dst_preg   = {`OOE_WIDTH * `OOE_PREG_W{1'b0}};
    lq_alloc_own_tag    = {`OOE_WIDTH * TAG_W{1'b0}};
    lq_alloc_wait_valid = {`OOE_WIDTH{1'b0}};
    lq_alloc_wait_sq    = {`OOE_WIDTH * `OOE_SQ_IDX_W{1'b0}};
    lq_alloc_func       = {`OOE_WIDTH * 3{1'b0}};
    lq_alloc_sq         = {`OOE_WIDTH * `OOE_SQ_IDX_W{1'b0}};
    for (field = 0; field < `OOE_WIDTH; field = field + 1) begin
      for (slot = field; slot < `OOE_WIDTH; slot = slot + 1) begin
        if (lq_load[slot] && (load_before[slot] == field[2:0])) begin
          lq_alloc_predicted[field] = predicted[slot];
          lq_alloc_fill_allow[field] = predicted[slot] && fill_allow[slot];
          lq_alloc_lap_entry[field*`OOE_LAP_ENTRY_W+:`OOE_LAP_ENTRY_W] =
              slot_op[slot*`OOE_DOP_W+`OOE_DOP_PC_LSB+2+:`OOE_LAP_ENTRY_W];
          lq_alloc_lap_valid[field] = lap_predict_valid[slot];
          lq_alloc_lap_addr[field*`OOE_LAP_ADDR_W+:`OOE_LAP_ADDR_W] =
              lap_predict_addr[slot*`OOE_LAP_ADDR_W+:`OOE_LAP_ADDR_W];
          lq_alloc_dst_preg[field*`OOE_PREG_W+:`OOE_PREG_W] =
              dst_preg[slot*`OOE_PREG_W+:`OOE_PREG_W] & {`OOE_PREG_W{dst_alloc[slot]}};
          lq_alloc_own_tag[field*TAG_W+:TAG_W] = tag_grant_tag[slot*TAG_W+:TAG_W];
          lq_alloc_wait_valid[field] = wait_valid[slot];
          lq_alloc_wait_sq[field*`OOE_SQ_IDX_W+:`OOE_SQ_IDX_W] =
              wait_sq_index[slot*`OOE_SQ_IDX_W+:`OOE_SQ_IDX_W];
          lq_alloc_func[field*3+:3] = slot_op[slot*`OOE_DOP_W+`OOE_DOP_FUNC_LSB+:3];
          lq_alloc_sq[field*`OOE_SQ_IDX_W+:`OOE_SQ_IDX_W] =
              rename_sq_index[slot*`OOE_SQ_IDX_W+:`OOE_SQ_IDX_W];
        end
      end
    end
  end

endmodule
