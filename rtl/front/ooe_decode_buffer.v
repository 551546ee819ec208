// Four-slot boundary register holding the front end's group until rename takes it.
`include "ooe_defs.vh"

module ooe_decode_buffer #(
    parameter FREE_W = 8
) (
    input wire clk,
    input wire rst_n,

    // DISPATCH PORT
    input  wire [           `OOE_WIDTH-1:0] s_dispatch_valid,
    input  wire [`OOE_WIDTH*`OOE_DOP_W-1:0] s_dispatch_op,
    output wire [           `OOE_WIDTH-1:0] s_dispatch_ready,

    // RECOVERY
    input wire flush_valid,
    input wire kill_valid,

    // RENAME
    input  wire [                      2:0] take_count,
    output wire [           `OOE_WIDTH-1:0] slot_valid,
    output wire [`OOE_WIDTH*`OOE_DOP_W-1:0] slot_op,
    input  wire [           `OOE_WIDTH-1:0] dst_alloc,

    // RENAME RESOURCES, without the issue queues
    input wire [        FREE_W-1:0] preg_free_count,
    input wire [`OOE_ROB_IDX_W-1:0] rob_free_count,
    input wire [   `OOE_LQ_IDX_W:0] lq_free_count,
    input wire [   `OOE_SQ_IDX_W:0] sq_free_count,
    input wire                      ckpt_available,

    // PREDICTOR LOOKUP, the group expected next cycle
    output reg  [           `OOE_WIDTH-1:0] lookup_valid,
    output wire [`OOE_WIDTH*`OOE_DOP_W-1:0] lookup_op
);

  localparam COUNT_W = 3;

  // STATE
  reg  [   COUNT_W-1:0] count_reg;
  reg  [   COUNT_W-1:0] count_next;
  reg  [`OOE_DOP_W-1:0] op_reg       [0:`OOE_WIDTH-1];
  reg  [`OOE_DOP_W-1:0] op_next      [0:`OOE_WIDTH-1];
  reg  [`OOE_WIDTH-1:0] op_load;

  wire [   COUNT_W-1:0] remain_count;
  wire [   COUNT_W-1:0] ready_count;
  reg  [   COUNT_W-1:0] accept_count;
  reg  [`OOE_WIDTH-1:0] ready_prefix;

  // FREE SLOTS AFTER RENAME
  assign remain_count = count_reg - take_count;
  assign ready_count  = `OOE_WIDTH - remain_count;

  always @* begin : ready_prefix_logic
    integer slot;
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      ready_prefix[slot] = (slot[COUNT_W-1:0] < ready_count);
    end
  end

  // Ready is held low while reset is asserted so nothing is accepted into a buffer being cleared.
  assign s_dispatch_ready = ready_prefix & {`OOE_WIDTH{rst_n}};

  always @* begin : accept_count_logic
    integer slot;
    accept_count = 0;
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      if (s_dispatch_valid[slot] && ready_prefix[slot]) begin
        accept_count = slot[COUNT_W-1:0] + 3'd1;
      end
    end
  end

  // SHIFT DOWN AND FILL
  always @* begin : shift_logic
    integer slot;
    integer source;
    source = 0;
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      op_next[slot] = op_reg[slot];
      op_load[slot] = 1'b0;
      if (slot[COUNT_W-1:0] < remain_count) begin
        op_load[slot] = (take_count != 0);
        for (source = 0; source < `OOE_WIDTH; source = source + 1) begin
          if (source[COUNT_W-1:0] == slot[COUNT_W-1:0] + take_count) begin
            op_next[slot] = op_reg[source];
          end
        end
      end else if ({1'b0, slot[COUNT_W-1:0]} < {1'b0, remain_count} + {1'b0, accept_count}) begin
        op_load[slot] = 1'b1;
        for (source = 0; source < `OOE_WIDTH; source = source + 1) begin
          if (source[COUNT_W-1:0] + remain_count == slot[COUNT_W-1:0]) begin
            op_next[slot] = s_dispatch_op[source*`OOE_DOP_W+:`OOE_DOP_W];
          end
        end
      end
    end
  end

  always @* begin
    if (flush_valid || kill_valid) begin
      count_next = 0;
    end else begin
      count_next = remain_count + accept_count;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= 0;
    end else begin
      count_reg <= count_next;
    end
  end

  // The payload has no reset because count_reg guards it.
  genvar g;
  generate
    for (g = 0; g < `OOE_WIDTH; g = g + 1) begin : g_slot
      always @(posedge clk) begin
        if (op_load[g]) begin
          op_reg[g] <= op_next[g];
        end
      end

      assign slot_op[g*`OOE_DOP_W+:`OOE_DOP_W] = op_reg[g];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // LOOKUP GROUP
  // ---------------------------------------------------------------------------
  reg lookup_match_reg;  // last lookups were made for the slots held now
  reg lookup_hold_reg;  // rename took nothing in a matched cycle
  reg [`OOE_WIDTH-1:0] slot_memory;
  reg [`OOE_WIDTH-1:0] slot_control;
  reg [`OOE_WIDTH-1:0] slot_ready;
  reg [`OOE_WIDTH-1:0] slot_fits;
  reg [COUNT_W-1:0] group_count;
  reg [COUNT_W-1:0] skip_count;
  reg [`OOE_OPC_W-1:0] opc;
  reg fetch_fault;
  reg is_lr;
  reg group_open;
  reg [COUNT_W-1:0] load_used;
  reg [COUNT_W-1:0] store_used;
  reg [COUNT_W-1:0] alloc_used;
  reg [`OOE_DOP_W-1:0] lookup_slot_op[0:`OOE_WIDTH-1];

  // A load, store or AMO is renamed only with the answers looked up for its own slot. The
  // group is the prefix that rename takes unless an issue queue stops it, checked as dispatch
  // checks it but without the queue steering, which is the slow part.
  always @* begin : group_logic
    integer slot;
    group_count = 0;
    group_open  = 1'b1;
    load_used   = 0;
    store_used  = 0;
    alloc_used  = 0;
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      opc = op_reg[slot][`OOE_DOP_OPC_LSB+:`OOE_OPC_W];
      fetch_fault = op_reg[slot][`OOE_DOP_FETCH_FAULT];
      is_lr = ({1'b0, op_reg[slot][`OOE_DOP_FUNC_LSB+:5]} == `OOE_AMO_LR);
      slot_memory[slot] = !fetch_fault && ((opc == `OOE_OPC_LOAD) || (opc == `OOE_OPC_STORE) ||
          (opc == `OOE_OPC_AMO));
      slot_control[slot] = !fetch_fault &&
          ((opc == `OOE_OPC_BRANCH) || (opc == `OOE_OPC_JAL) || (opc == `OOE_OPC_JALR));
      slot_ready[slot] = (slot[COUNT_W-1:0] < count_reg) &&
          (lookup_match_reg || !slot_memory[slot]);

      load_used = load_used + {2'b00, !fetch_fault && ((opc == `OOE_OPC_LOAD) ||
          ((opc == `OOE_OPC_AMO) && is_lr))};
      store_used = store_used + {2'b00, !fetch_fault && ((opc == `OOE_OPC_STORE) ||
          ((opc == `OOE_OPC_AMO) && !is_lr))};
      alloc_used = alloc_used + {2'b00, dst_alloc[slot]};
      slot_fits[slot] =
          ({{(`OOE_ROB_IDX_W - COUNT_W) {1'b0}}, slot[COUNT_W-1:0]} < rob_free_count) &&
          ({{(FREE_W - COUNT_W) {1'b0}}, alloc_used} <= preg_free_count) &&
          ({{(`OOE_LQ_IDX_W + 1 - COUNT_W) {1'b0}}, load_used} <= lq_free_count) &&
          ({{(`OOE_SQ_IDX_W + 1 - COUNT_W) {1'b0}}, store_used} <= sq_free_count) &&
          (!slot_control[slot] || ckpt_available);

      group_open = group_open && slot_ready[slot] && slot_fits[slot];
      if (group_open) begin
        group_count = slot[COUNT_W-1:0] + 3'd1;
      end
      group_open = group_open && !slot_control[slot];
    end
  end

  // The lookups assume that rename takes the whole group. After a cycle in which it took
  // nothing of a group they assume it takes nothing again, because issue-queue stalls tend
  // to last.
  always @* begin
    if (lookup_match_reg && lookup_hold_reg) begin
      skip_count = 0;
    end else begin
      skip_count = group_count;
    end
  end

  always @* begin : lookup_logic
    integer slot;
    integer source;
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      lookup_valid[slot]   = 1'b0;
      lookup_slot_op[slot] = s_dispatch_op[slot*`OOE_DOP_W+:`OOE_DOP_W];
      if (slot[COUNT_W-1:0] + skip_count < count_reg) begin
        lookup_valid[slot] = 1'b1;
        for (source = 0; source < `OOE_WIDTH; source = source + 1) begin
          if (source[COUNT_W-1:0] == slot[COUNT_W-1:0] + skip_count) begin
            lookup_slot_op[slot] = op_reg[source];
          end
        end
      end else begin
        for (source = 0; source < `OOE_WIDTH; source = source + 1) begin
          if (source[COUNT_W-1:0] + count_reg == slot[COUNT_W-1:0] + skip_count) begin
            lookup_valid[slot]   = s_dispatch_valid[source];
            lookup_slot_op[slot] = s_dispatch_op[source*`OOE_DOP_W+:`OOE_DOP_W];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush_valid || kill_valid) begin
      lookup_match_reg <= 1'b1;
      lookup_hold_reg  <= 1'b0;
    end else if ((count_reg != 0) || !lookup_match_reg || lookup_hold_reg) begin
      lookup_match_reg <= (take_count == skip_count);
      if (lookup_match_reg) begin
        lookup_hold_reg <= (take_count == 0) && (group_count != 0);
      end
    end
  end

  generate
    for (g = 0; g < `OOE_WIDTH; g = g + 1) begin : g_lookup
      assign slot_valid[g] = slot_ready[g];
      assign lookup_op[g*`OOE_DOP_W+:`OOE_DOP_W] = lookup_slot_op[g];
    end
  endgenerate

endmodule
