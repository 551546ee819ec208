// Iterative radix-2 divider with leading-zero normalization and early exit.
`include "ooe_defs.vh"

module ooe_divider #(
    parameter NUM_TAGS = 16
) (
    input wire clk,
    input wire rst_n,

    // SELECT AND EXECUTE STAGE
    input wire                     select_valid,
    input wire                     ex_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the function, word and destination fields are read here.
    input wire [   `OOE_MOP_W-1:0] ex_mop,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`OOE_BRMASK_W-1:0] ex_br_mask,
    input wire [    `OOE_XLEN-1:0] ex_src1,
    input wire [    `OOE_XLEN-1:0] ex_src2,
    input wire [     NUM_TAGS-1:0] ex_vector,

    // TAG BROADCAST
    input wire [NUM_TAGS-1:0] tag_clear,
    input wire [NUM_TAGS-1:0] tag_misspeculate,

    // RECOVERY
    input wire                     flush_valid,
    input wire                     kill_valid,
    input wire [`OOE_BRMASK_W-1:0] kill_mask,
    input wire [`OOE_BRMASK_W-1:0] resolve_mask,

    // BUS ARBITRATION, a multiply in execute owns the bus three cycles later
    input wire mul_ex_valid,

    // SCHEDULER
    output wire                   inhibit,
    output wire                   announce_valid,
    output wire [`OOE_PREG_W-1:0] announce_preg,

    // RESULT STAGE, qualified by this cycle's kill and flush
    output wire                      out_valid,
    output wire                      out_present,    // result slot, before this cycle's abandon
    output wire                      out_dst_valid,
    output wire [   `OOE_PREG_W-1:0] out_dst_preg,
    output wire [`OOE_ROB_IDX_W-1:0] out_rob,
    output wire [ `OOE_BRMASK_W-1:0] out_br_mask,
    output wire [     `OOE_XLEN-1:0] out_data,

    // STATUS
    output wire busy,
    output wire abandon
);

  // STATES
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] S_IDLE = 3'd0;
  localparam [STATE_W-1:0] S_ABS = 3'd1;  // operands captured, take magnitudes
  localparam [STATE_W-1:0] S_NORM = 3'd2;  // count leading zeros, align divisor
  localparam [STATE_W-1:0] S_ITER = 3'd3;  // one quotient bit a cycle
  localparam [STATE_W-1:0] S_FIX = 3'd4;  // sign fix and word extension
  localparam [STATE_W-1:0] S_DONE = 3'd5;  // result held until the bus slot
  localparam ITER_W = 7;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [`OOE_BRMASK_W-1:0] mask_reg;
  reg [NUM_TAGS-1:0] vector_reg;
  reg [ITER_W-1:0] iter_left_reg;
  reg [ITER_W-1:0] iter_left_next;
  reg select_seen_reg;
  reg ex_seen_reg;
  reg announce_reg;
  reg slot1_reg;
  reg slot2_reg;
  reg announced_reg;

  // op fields, held for the whole divide
  reg dst_valid_reg;
  reg [`OOE_PREG_W-1:0] dst_preg_reg;
  reg [`OOE_ROB_IDX_W-1:0] rob_reg;
  reg want_rem_reg;
  reg is_signed_reg;
  reg word_reg;
  reg quotient_neg_reg;
  reg remainder_neg_reg;

  // datapath
  reg [`OOE_XLEN-1:0] remainder_reg;  // dividend, then partial remainder
  reg [`OOE_XLEN-1:0] divisor_reg;
  reg [`OOE_XLEN-1:0] quotient_reg;
  reg [`OOE_XLEN-1:0] result_reg;

  // ABANDON on kill, flush or misspeculate
  wire active = (state_reg != S_IDLE);
  assign abandon = active && (flush_valid || (kill_valid && |(mask_reg & kill_mask)) ||
                              |(vector_reg & tag_misspeculate));

  // EXECUTE CAPTURE with word extension
  wire [`OOE_FUNC_W-1:0] ex_func = ex_mop[`OOE_MOP_FUNC_MSB:`OOE_MOP_FUNC_LSB];
  wire ex_word = ex_mop[`OOE_MOP_WORD];
  wire ex_signed = (ex_func == `OOE_DIV_DIV) || (ex_func == `OOE_DIV_REM);
  wire [`OOE_XLEN-1:0] ex_dividend = !ex_word ? ex_src1 :
      ex_signed ? {{32{ex_src1[31]}}, ex_src1[31:0]} : {32'b0, ex_src1[31:0]};
  wire [`OOE_XLEN-1:0] ex_divisor = !ex_word ? ex_src2 :
      ex_signed ? {{32{ex_src2[31]}}, ex_src2[31:0]} : {32'b0, ex_src2[31:0]};

  // MAGNITUDES
  wire dividend_neg = is_signed_reg && remainder_reg[63];
  wire divisor_neg = is_signed_reg && divisor_reg[63];
  wire [`OOE_XLEN-1:0] dividend_mag = dividend_neg ? (~remainder_reg + 1'b1) : remainder_reg;
  wire [`OOE_XLEN-1:0] divisor_mag = divisor_neg ? (~divisor_reg + 1'b1) : divisor_reg;

  // NORMALIZATION
  wire [6:0] dividend_lz;
  wire [6:0] divisor_lz;

  ooe_clz64 u_clz_dividend (
      .value(remainder_reg),
      .count(dividend_lz)
  );

  ooe_clz64 u_clz_divisor (
      .value(divisor_reg),
      .count(divisor_lz)
  );

  wire divide_by_zero = divisor_lz[6];
  wire short_quotient = divisor_lz < dividend_lz;  // divisor above dividend, quotient zero
  wire [5:0] align_shift = divisor_lz[5:0] - dividend_lz[5:0];

  // ITERATION: restoring step on the aligned divisor
  wire [`OOE_XLEN:0] difference = {1'b0, remainder_reg} - {1'b0, divisor_reg};
  wire fits = !difference[`OOE_XLEN];

  // SIGN FIX
  wire [`OOE_XLEN-1:0] fix_magnitude = want_rem_reg ? remainder_reg : quotient_reg;
  wire fix_negate = want_rem_reg ? remainder_neg_reg : quotient_neg_reg;
  wire [`OOE_XLEN-1:0] fix_value = fix_negate ? (~fix_magnitude + 1'b1) : fix_magnitude;
  wire [`OOE_XLEN-1:0] fix_result = word_reg ? {{32{fix_value[31]}}, fix_value[31:0]} : fix_value;

  // STATE MACHINE
  always @(*) begin
    state_next = state_reg;
    iter_left_next = iter_left_reg;
    case (state_reg)
      S_IDLE:  if (ex_valid) state_next = S_ABS;
      S_ABS:   state_next = S_NORM;
      S_NORM: begin
        if (divide_by_zero || short_quotient) begin
          state_next = S_FIX;
        end else begin
          state_next = S_ITER;
          iter_left_next = {1'b0, align_shift} + 1'b1;
        end
      end
      S_ITER: begin
        iter_left_next = iter_left_reg - 1'b1;
        if (iter_left_reg == 7'd1) state_next = S_FIX;
      end
      S_FIX:   state_next = S_DONE;
      S_DONE:  if (slot2_reg) state_next = S_IDLE;
      default: state_next = S_IDLE;
    endcase
    if (abandon) state_next = S_IDLE;
  end

  // The result must sit in result_reg two cycles after the announcement, so announcing is
  // allowed from the second-to-last iteration on. A multiply in execute now owns that slot.
  wire result_in_time = ((state_reg == S_ITER) && (iter_left_reg <= 7'd2)) ||
                        (state_reg == S_FIX) || (state_reg == S_DONE);
  wire announce_next = result_in_time && !announced_reg && !mul_ex_valid && !abandon;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_IDLE;
      iter_left_reg <= {ITER_W{1'b0}};
      mask_reg <= {`OOE_BRMASK_W{1'b0}};
      select_seen_reg <= 1'b0;
      ex_seen_reg <= 1'b0;
      announce_reg <= 1'b0;
      slot1_reg <= 1'b0;
      slot2_reg <= 1'b0;
      announced_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      iter_left_reg <= iter_left_next;
      if (((state_reg == S_IDLE) && ex_valid) || (|resolve_mask)) begin
        mask_reg <= ((state_reg == S_IDLE) ? ex_br_mask : mask_reg) & ~resolve_mask;
      end
      select_seen_reg <= select_valid;
      ex_seen_reg <= select_seen_reg;
      announce_reg <= announce_next;
      slot1_reg <= announce_reg && !abandon;
      slot2_reg <= slot1_reg && !abandon;
      if (abandon || slot2_reg) announced_reg <= 1'b0;
      else if (announce_next) announced_reg <= 1'b1;
    end
  end

  // The vector loads with the op and then only when one of its columns clears.
  always @(posedge clk) begin
    if ((state_reg == S_IDLE) && ex_valid) begin
      vector_reg <= ex_vector;
    end else if (active && |(vector_reg & tag_clear)) begin
      vector_reg <= vector_reg & ~tag_clear;
    end
  end

  // DATAPATH
  always @(posedge clk) begin
    case (state_reg)
      S_IDLE: begin
        if (ex_valid) begin
          dst_valid_reg <= ex_mop[`OOE_MOP_DST_VALID];
          dst_preg_reg <= ex_mop[`OOE_MOP_DST_MSB:`OOE_MOP_DST_LSB];
          rob_reg <= ex_mop[`OOE_MOP_ROB_MSB:`OOE_MOP_ROB_LSB];
          want_rem_reg <= (ex_func == `OOE_DIV_REM) || (ex_func == `OOE_DIV_REMU);
          is_signed_reg <= ex_signed;
          word_reg <= ex_word;
          remainder_reg <= ex_dividend;
          divisor_reg <= ex_divisor;
        end
      end
      S_ABS: begin
        remainder_reg <= dividend_mag;
        divisor_reg <= divisor_mag;
        remainder_neg_reg <= dividend_neg;
        quotient_neg_reg <= dividend_neg ^ divisor_neg;
      end
      S_NORM: begin
        // Division by zero gives all ones and the dividend, and the remainder keeps its sign.
        if (divide_by_zero) begin
          quotient_reg <= {`OOE_XLEN{1'b1}};
          quotient_neg_reg <= 1'b0;
        end else begin
          quotient_reg <= {`OOE_XLEN{1'b0}};
        end
        divisor_reg <= divisor_reg << align_shift;
      end
      S_ITER: begin
        if (fits) remainder_reg <= difference[`OOE_XLEN-1:0];
        quotient_reg <= {quotient_reg[`OOE_XLEN-2:0], fits};
        divisor_reg  <= {1'b0, divisor_reg[`OOE_XLEN-1:1]};
      end
      S_FIX:   result_reg <= fix_result;
      default: ;
    endcase
  end

  // OUTPUTS
  assign inhibit = select_seen_reg || ex_seen_reg || active || announced_reg;
  assign busy = active;
  assign announce_valid = announce_reg && dst_valid_reg && !abandon;
  assign announce_preg = dst_preg_reg;
  assign out_valid = slot2_reg && !abandon;
  assign out_present = slot2_reg;
  assign out_dst_valid = dst_valid_reg;
  assign out_dst_preg = dst_preg_reg;
  assign out_rob = rob_reg;
  assign out_br_mask = mask_reg;
  assign out_data = result_reg;

endmodule
