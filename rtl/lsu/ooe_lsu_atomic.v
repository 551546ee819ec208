// Head-of-ROB sequencer for LR, SC and AMOs, with the reservation.
`include "ooe_defs.vh"

module ooe_lsu_atomic (
    input wire clk,
    input wire rst_n,

    // CAPTURE from the address stages
    input wire                      capture_valid,
    input wire [   `OOE_FUNC_W-1:0] capture_func,
    input wire                      capture_word,
    input wire [`OOE_ROB_IDX_W-1:0] capture_rob,
    input wire [   `OOE_PREG_W-1:0] capture_dst,
    input wire                      capture_dst_valid,
    input wire [  `OOE_PADDR_W-1:0] capture_addr,
    input wire [     `OOE_XLEN-1:0] capture_data,
    input wire [ `OOE_SQ_IDX_W-1:0] capture_sq,
    input wire [ `OOE_BRMASK_W-1:0] capture_br_mask,

    // RECOVERY
    input wire                     flush_valid,
    input wire                     kill_valid,
    input wire [`OOE_BRMASK_W-1:0] kill_mask,
    input wire [`OOE_BRMASK_W-1:0] resolve_mask,
    input wire                     sq_drained,

    // REQUEST to the load pipe
    output wire                      request_valid,
    output wire                      request_pending,
    output wire [`OOE_ROB_IDX_W-1:0] request_rob,
    output wire [   `OOE_PREG_W-1:0] request_dst,
    output wire                      request_dst_valid,
    output wire                      request_word,
    output wire                      request_lr,
    output wire                      request_sc,
    output wire                      request_sc_success,
    output wire [  `OOE_PADDR_W-1:0] request_addr,
    output wire [ `OOE_BRMASK_W-1:0] request_br_mask,
    output wire                      request_fault,
    input  wire                      request_take,

    // OUTCOME from DC2 and the result bus
    input wire                 outcome_valid,
    input wire                 outcome_fill,
    input wire                 outcome_mshr_wait,
    input wire [          3:0] outcome_mshr,
    input wire                 result_valid,
    input wire                 result_exc,
    input wire [`OOE_XLEN-1:0] result_old,

    // CACHE EVENTS
    input wire       fill_valid,
    input wire [3:0] fill_mshr,
    input wire       fill_error,
    input wire       mshr_free,

    // STORE-QUEUE WRITE
    output wire                     sq_write_valid,
    output wire [`OOE_SQ_IDX_W-1:0] sq_write_idx,
    output wire [ `OOE_PADDR_W-1:0] sq_write_addr,
    output wire [    `OOE_XLEN-1:0] sq_write_data,
    output wire [              7:0] sq_write_mask,
    output wire [              1:0] sq_write_size,
    output wire                     sq_write_write
);

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DRAIN = 3'd1;
  localparam [2:0] ST_REQ = 3'd2;
  localparam [2:0] ST_PIPE = 3'd3;
  localparam [2:0] ST_FILL = 3'd4;
  localparam [2:0] ST_MSHR = 3'd5;

  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg fault_reg;
  reg [`OOE_BRMASK_W-1:0] br_mask_reg;
  reg [`OOE_FUNC_W-1:0] func_reg;
  reg word_reg;
  reg [`OOE_ROB_IDX_W-1:0] rob_reg;
  reg [`OOE_PREG_W-1:0] dst_reg;
  reg dst_valid_reg;
  reg [`OOE_PADDR_W-1:0] addr_reg;
  reg [`OOE_XLEN-1:0] data_reg;
  reg [`OOE_SQ_IDX_W-1:0] sq_reg;
  reg [3:0] mshr_reg;

  reg resv_valid_reg;
  reg [`OOE_PADDR_W-1:0] resv_addr_reg;
  reg resv_word_reg;

  wire is_lr = func_reg == `OOE_AMO_LR;
  wire is_sc = func_reg == `OOE_AMO_SC;

  // KILL
  // The mask register is read only while an atomic is held. In ST_IDLE it
  // holds an older atomic's mask or its power-on value, so a capture is
  // checked against the mask that it brings.
  wire held_killed = state_reg != ST_IDLE && kill_valid &&
      ((br_mask_reg & kill_mask) != {`OOE_BRMASK_W{1'b0}});
  wire capture_killed = kill_valid && ((capture_br_mask & kill_mask) != {`OOE_BRMASK_W{1'b0}});
  wire killed = flush_valid || held_killed;

  // SEQUENCE
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE:  if (capture_valid && !capture_killed) state_next = ST_DRAIN;
      ST_DRAIN: if (sq_drained) state_next = ST_REQ;
      ST_REQ:   if (request_take) state_next = ST_PIPE;
      ST_PIPE: begin
        if (result_valid) state_next = ST_IDLE;
        else if (outcome_valid && outcome_fill) state_next = ST_FILL;
        else if (outcome_valid && outcome_mshr_wait) state_next = ST_MSHR;
        else if (outcome_valid) state_next = ST_REQ;
      end
      ST_FILL:  if (fill_valid && fill_mshr == mshr_reg) state_next = ST_REQ;
      ST_MSHR:  if (mshr_free) state_next = ST_REQ;
      default:  state_next = ST_IDLE;
    endcase
    if (killed) state_next = ST_IDLE;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      fault_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      if (state_reg == ST_IDLE) fault_reg <= 1'b0;
      else if (state_reg == ST_FILL && fill_valid && fill_mshr == mshr_reg) fault_reg <= fill_error;
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_IDLE && capture_valid) begin
      func_reg      <= capture_func;
      word_reg      <= capture_word;
      rob_reg       <= capture_rob;
      dst_reg       <= capture_dst;
      dst_valid_reg <= capture_dst_valid;
      addr_reg      <= capture_addr;
      data_reg      <= capture_data;
      sq_reg        <= capture_sq;
      br_mask_reg   <= capture_br_mask & ~resolve_mask;
    end else if (|resolve_mask) begin
      br_mask_reg <= br_mask_reg & ~resolve_mask;
    end
    if (state_reg == ST_PIPE && outcome_valid) mshr_reg <= outcome_mshr;
  end

  // RESERVATION
  wire sc_success = resv_valid_reg && resv_addr_reg == addr_reg && resv_word_reg == word_reg;
  wire result_live = result_valid && !result_exc;

  always @(posedge clk) begin
    if (!rst_n) begin
      resv_valid_reg <= 1'b0;
    end else if (flush_valid) begin
      resv_valid_reg <= 1'b0;
    end else if (result_live && is_lr) begin
      resv_valid_reg <= 1'b1;
    end else if (result_live && is_sc) begin
      resv_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (result_live && is_lr) begin
      resv_addr_reg <= addr_reg;
      resv_word_reg <= word_reg;
    end
  end

  // AMO ARITHMETIC on the old value from the result bus
  wire [`OOE_XLEN-1:0] old_signed = word_reg ? {{32{result_old[31]}}, result_old[31:0]} : result_old;
  wire [`OOE_XLEN-1:0] old_unsigned = word_reg ? {32'd0, result_old[31:0]} : result_old;
  wire [`OOE_XLEN-1:0] src_signed = word_reg ? {{32{data_reg[31]}}, data_reg[31:0]} : data_reg;
  wire [`OOE_XLEN-1:0] src_unsigned = word_reg ? {32'd0, data_reg[31:0]} : data_reg;
  wire less_signed = $signed(old_signed) < $signed(src_signed);
  wire less_unsigned = old_unsigned < src_unsigned;

  reg [`OOE_XLEN-1:0] amo_value;
  always @(*) begin
    case (func_reg)
      `OOE_AMO_ADD:  amo_value = result_old + data_reg;
      `OOE_AMO_SWAP: amo_value = data_reg;
      `OOE_AMO_XOR:  amo_value = result_old ^ data_reg;
      `OOE_AMO_OR:   amo_value = result_old | data_reg;
      `OOE_AMO_AND:  amo_value = result_old & data_reg;
      `OOE_AMO_MIN:  amo_value = less_signed ? result_old : data_reg;
      `OOE_AMO_MAX:  amo_value = less_signed ? data_reg : result_old;
      `OOE_AMO_MINU: amo_value = less_unsigned ? result_old : data_reg;
      `OOE_AMO_MAXU: amo_value = less_unsigned ? data_reg : result_old;
      default:       amo_value = data_reg;  // SC stores its source
    endcase
  end

  // STORE-QUEUE ENTRY, byte lanes of the 64-bit word
  wire [`OOE_XLEN-1:0] value_sized = word_reg ? {32'd0, amo_value[31:0]} : amo_value;
  wire [7:0] size_mask = word_reg ? 8'h0f : 8'hff;
  wire store_write = !is_sc || sc_success;

  assign sq_write_valid     = result_live && !is_lr;
  assign sq_write_idx       = sq_reg;
  assign sq_write_addr      = addr_reg;
  assign sq_write_data      = value_sized << {addr_reg[2:0], 3'b000};
  assign sq_write_mask      = store_write ? size_mask << addr_reg[2:0] : 8'd0;
  assign sq_write_size      = word_reg ? 2'd2 : 2'd3;
  assign sq_write_write     = store_write;

  // REQUEST
  assign request_valid      = state_reg == ST_REQ && !killed;
  assign request_pending    = state_reg == ST_REQ || state_reg == ST_DRAIN;
  assign request_rob        = rob_reg;
  assign request_dst        = dst_reg;
  assign request_dst_valid  = dst_valid_reg;
  assign request_word       = word_reg;
  assign request_lr         = is_lr;
  assign request_sc         = is_sc;
  assign request_sc_success = sc_success;
  assign request_addr       = addr_reg;
  assign request_br_mask    = br_mask_reg;
  assign request_fault      = fault_reg;

endmodule
