// Integer ALU for RV64I with Zba and Zbb, one execute cycle.
`include "ooe_defs.vh"

module ooe_alu (
    /* verilator lint_off UNUSEDSIGNAL */
    // The ALU reads the operand and function fields only.
    input  wire [`OOE_MOP_W-1:0] mop,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ `OOE_XLEN-1:0] src1,
    input  wire [ `OOE_XLEN-1:0] src2,
    output reg  [ `OOE_XLEN-1:0] result
);

  // MOP FIELDS
  wire [`OOE_FUNC_W-1:0] func = mop[`OOE_MOP_FUNC_MSB:`OOE_MOP_FUNC_LSB];
  wire word = mop[`OOE_MOP_WORD];
  wire [1:0] src1_sel = mop[`OOE_MOP_SRC1_SEL_MSB:`OOE_MOP_SRC1_SEL_LSB];
  wire src2_sel = mop[`OOE_MOP_SRC2_SEL];
  wire [31:0] imm = mop[`OOE_MOP_IMM_MSB:`OOE_MOP_IMM_LSB];
  wire [`OOE_XLEN-1:0] pc = mop[`OOE_MOP_PC_MSB:`OOE_MOP_PC_LSB];

  // OPERAND SELECT
  reg [`OOE_XLEN-1:0] op_a;
  wire [`OOE_XLEN-1:0] op_b = (src2_sel == `OOE_SRC2_IMM) ? {{32{imm[31]}}, imm} : src2;

  always @(*) begin
    case (src1_sel)
      `OOE_SRC1_PC:   op_a = pc;
      `OOE_SRC1_ZERO: op_a = {`OOE_XLEN{1'b0}};
      default:        op_a = src1;
    endcase
  end

  wire [`OOE_XLEN-1:0] a_low_zext = {32'b0, op_a[31:0]};

  // ADDER, with the Zba pre-shift on the first operand
  reg  [`OOE_XLEN-1:0] add_a;

  always @(*) begin
    case (func)
      `OOE_ALU_SH1ADD:    add_a = {op_a[62:0], 1'b0};
      `OOE_ALU_SH2ADD:    add_a = {op_a[61:0], 2'b0};
      `OOE_ALU_SH3ADD:    add_a = {op_a[60:0], 3'b0};
      `OOE_ALU_ADD_UW:    add_a = a_low_zext;
      `OOE_ALU_SH1ADD_UW: add_a = {31'b0, op_a[31:0], 1'b0};
      `OOE_ALU_SH2ADD_UW: add_a = {30'b0, op_a[31:0], 2'b0};
      `OOE_ALU_SH3ADD_UW: add_a = {29'b0, op_a[31:0], 3'b0};
      default:            add_a = op_a;
    endcase
  end

  wire subtract = (func == `OOE_ALU_SUB);
  wire [`OOE_XLEN-1:0] add_b = subtract ? ~op_b : op_b;
  wire [`OOE_XLEN-1:0] sum = add_a + add_b + {{(`OOE_XLEN - 1) {1'b0}}, subtract};

  // COMPARE
  wire less_signed = $signed(op_a) < $signed(op_b);
  wire less_unsigned = op_a < op_b;

  // SHIFT AND ROTATE through one right rotator with masks
  wire shift_left = (func == `OOE_ALU_SLL) || (func == `OOE_ALU_SLL_UW) || (func == `OOE_ALU_ROL);
  wire [5:0] shamt = word ? {1'b0, op_b[4:0]} : op_b[5:0];
  wire [5:0] shamt_neg = 6'd0 - shamt;
  // A word operand is doubled up, so a 64-bit rotate also rotates its low half by 32 bits.
  wire [5:0] rotate_amount = shift_left ? shamt_neg : shamt;

  reg [`OOE_XLEN-1:0] rotate_in;

  always @(*) begin
    if (word) rotate_in = {op_a[31:0], op_a[31:0]};
    else if (func == `OOE_ALU_SLL_UW) rotate_in = a_low_zext;
    else rotate_in = op_a;
  end

  wire [6:0] rotate_back = 7'd64 - {1'b0, rotate_amount};
  wire [`OOE_XLEN-1:0] rotated = (rotate_in >> rotate_amount) | (rotate_in << rotate_back);

  wire [`OOE_XLEN-1:0] mask_left = {`OOE_XLEN{1'b1}} << shamt;
  wire [`OOE_XLEN-1:0] mask_right = word ? {32'b0, 32'hffff_ffff >> shamt[4:0]} :
                                           ({`OOE_XLEN{1'b1}} >> shamt);
  wire shift_sign = word ? op_a[31] : op_a[63];
  wire [`OOE_XLEN-1:0] shift_left_result = rotated & mask_left;
  wire [`OOE_XLEN-1:0] shift_right_result = rotated & mask_right;
  wire [`OOE_XLEN-1:0] shift_arith_result = shift_right_result |
                                            ({`OOE_XLEN{shift_sign}} & ~mask_right);

  // COUNT LEADING AND TRAILING ZEROS
  wire [`OOE_XLEN-1:0] a_reversed;
  wire [`OOE_XLEN-1:0] clz_word_in = {op_a[31:0], 32'hffff_ffff};
  wire [`OOE_XLEN-1:0] ctz_word_in = {a_reversed[63:32], 32'hffff_ffff};
  wire [`OOE_XLEN-1:0] clz_in = (func == `OOE_ALU_CTZ) ? (word ? ctz_word_in : a_reversed) :
                                (word ? clz_word_in : op_a);
  wire [6:0] clz_count;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < `OOE_XLEN; bit_index = bit_index + 1) begin : g_reverse
      assign a_reversed[bit_index] = op_a[`OOE_XLEN-1-bit_index];
    end
  endgenerate

  ooe_clz64 u_clz (
      .value(clz_in),
      .count(clz_count)
  );

  // POPULATION COUNT
  wire [`OOE_XLEN-1:0] pop_in = word ? a_low_zext : op_a;
  wire [6:0] pop_count;

  ooe_popcount64 u_popcount (
      .value(pop_in),
      .count(pop_count)
  );

  // BYTE OPERATIONS
  wire [`OOE_XLEN-1:0] orc_b;
  wire [`OOE_XLEN-1:0] rev8;

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < 8; byte_index = byte_index + 1) begin : g_byte
      assign orc_b[8*byte_index+:8] = {8{|op_a[8*byte_index+:8]}};
      assign rev8[8*byte_index+:8]  = op_a[8*(7-byte_index)+:8];
    end
  endgenerate

  // RESULT SELECT
  reg [`OOE_XLEN-1:0] raw;

  always @(*) begin
    case (func)
      `OOE_ALU_ADD, `OOE_ALU_SUB, `OOE_ALU_SH1ADD, `OOE_ALU_SH2ADD, `OOE_ALU_SH3ADD,
      `OOE_ALU_ADD_UW, `OOE_ALU_SH1ADD_UW, `OOE_ALU_SH2ADD_UW, `OOE_ALU_SH3ADD_UW:
      raw = sum;
      `OOE_ALU_SLL, `OOE_ALU_SLL_UW: raw = shift_left_result;
      `OOE_ALU_SRL: raw = shift_right_result;
      `OOE_ALU_SRA: raw = shift_arith_result;
      `OOE_ALU_ROL, `OOE_ALU_ROR: raw = rotated;
      `OOE_ALU_SLT: raw = {63'b0, less_signed};
      `OOE_ALU_SLTU: raw = {63'b0, less_unsigned};
      `OOE_ALU_XOR: raw = op_a ^ op_b;
      `OOE_ALU_OR: raw = op_a | op_b;
      `OOE_ALU_AND: raw = op_a & op_b;
      `OOE_ALU_ANDN: raw = op_a & ~op_b;
      `OOE_ALU_ORN: raw = op_a | ~op_b;
      `OOE_ALU_XNOR: raw = ~(op_a ^ op_b);
      `OOE_ALU_CLZ, `OOE_ALU_CTZ: raw = {57'b0, clz_count};
      `OOE_ALU_CPOP: raw = {57'b0, pop_count};
      `OOE_ALU_MAX: raw = less_signed ? op_b : op_a;
      `OOE_ALU_MAXU: raw = less_unsigned ? op_b : op_a;
      `OOE_ALU_MIN: raw = less_signed ? op_a : op_b;
      `OOE_ALU_MINU: raw = less_unsigned ? op_a : op_b;
      `OOE_ALU_SEXT_B: raw = {{56{op_a[7]}}, op_a[7:0]};
      `OOE_ALU_SEXT_H: raw = {{48{op_a[15]}}, op_a[15:0]};
      `OOE_ALU_ZEXT_H: raw = {48'b0, op_a[15:0]};
      `OOE_ALU_ORC_B: raw = orc_b;
      `OOE_ALU_REV8: raw = rev8;
      default: raw = sum;
    endcase
  end

  // WORD FORMS sign-extend bit 31
  always @(*) begin
    result = word ? {{32{raw[31]}}, raw[31:0]} : raw;
  end

endmodule
