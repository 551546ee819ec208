// Three-stage 64x64 multiplier for MUL, MULH, MULHSU, MULHU and MULW.
`include "ooe_defs.vh"

module ooe_multiplier #(
    parameter NUM_TAGS = 16
) (
    input wire clk,
    input wire rst_n,

    // EXECUTE STAGE
    input wire                     ex_valid,
    input wire                     ex_issued,   // before this cycle's kill, loads data only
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

    // RESULT STAGE, qualified by this cycle's kill and flush
    output wire                      out_valid,
    output wire                      out_present,    // held result, before this cycle's kill
    output wire                      out_dst_valid,
    output wire [   `OOE_PREG_W-1:0] out_dst_preg,
    output wire [`OOE_ROB_IDX_W-1:0] out_rob,
    output wire [ `OOE_BRMASK_W-1:0] out_br_mask,
    output wire [     `OOE_XLEN-1:0] out_data
);

  localparam TAG_W = 1 + `OOE_PREG_W + `OOE_ROB_IDX_W;  // dst valid, dst, rob
  localparam SEL_W = 2;  // high half, word
  localparam ROWS = `OOE_XLEN;  // one partial product per bit of b
  localparam TREE_LEVELS = 5;

  // 3:2 COMPRESSOR on 128-bit rows
  function automatic [255:0] csa;
    input [127:0] x;
    input [127:0] y;
    input [127:0] z;
    reg [126:0] carry;
    begin
      carry = (x[126:0] & y[126:0]) | (x[126:0] & z[126:0]) | (y[126:0] & z[126:0]);
      csa   = {carry, 1'b0, x ^ y ^ z};
    end
  endfunction

  // STAGE CONTROL
  reg stage2_valid_reg;
  reg stage3_valid_reg;
  reg out_valid_reg;
  reg [`OOE_BRMASK_W-1:0] stage2_mask_reg;
  reg [`OOE_BRMASK_W-1:0] stage3_mask_reg;
  reg [`OOE_BRMASK_W-1:0] out_mask_reg;
  reg [NUM_TAGS-1:0] stage2_vector_reg;
  reg [NUM_TAGS-1:0] stage3_vector_reg;
  reg [NUM_TAGS-1:0] out_vector_reg;

  wire stage2_live = stage2_valid_reg && !flush_valid &&
                     !(kill_valid && |(stage2_mask_reg & kill_mask)) &&
                     !(|(stage2_vector_reg & tag_misspeculate));
  wire stage3_live = stage3_valid_reg && !flush_valid &&
                     !(kill_valid && |(stage3_mask_reg & kill_mask)) &&
                     !(|(stage3_vector_reg & tag_misspeculate));
  wire out_live = out_valid_reg && !flush_valid && !(kill_valid && |(out_mask_reg & kill_mask)) &&
                  !(|(out_vector_reg & tag_misspeculate));

  // vectors move with their ops and take this cycle's clear on the way
  always @(posedge clk) begin
    if (ex_issued) stage2_vector_reg <= ex_vector;
    if (stage2_live) stage3_vector_reg <= stage2_vector_reg & ~tag_clear;
    if (stage3_live) out_vector_reg <= stage3_vector_reg & ~tag_clear;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage2_valid_reg <= 1'b0;
      stage3_valid_reg <= 1'b0;
      out_valid_reg    <= 1'b0;
      stage2_mask_reg  <= {`OOE_BRMASK_W{1'b0}};
      stage3_mask_reg  <= {`OOE_BRMASK_W{1'b0}};
      out_mask_reg     <= {`OOE_BRMASK_W{1'b0}};
    end else begin
      stage2_valid_reg <= ex_valid;
      stage3_valid_reg <= stage2_live;
      out_valid_reg    <= stage3_live;
      // A mask is read only while its stage is valid, so it loads with the op.
      if (ex_issued) stage2_mask_reg <= ex_br_mask & ~resolve_mask;
      if (stage2_valid_reg) stage3_mask_reg <= stage2_mask_reg & ~resolve_mask;
      if (stage3_valid_reg) out_mask_reg <= stage3_mask_reg & ~resolve_mask;
    end
  end

  // EXECUTE: operand capture
  // The operands arrive late through the register-file read and the bypass network, so
  // they are registered as they come and every partial product is made in M2.
  wire [`OOE_FUNC_W-1:0] func = ex_mop[`OOE_MOP_FUNC_MSB:`OOE_MOP_FUNC_LSB];
  wire a_signed = (func == `OOE_MUL_MULH) || (func == `OOE_MUL_MULHSU);
  wire b_signed = (func == `OOE_MUL_MULH);

  reg [`OOE_XLEN-1:0] stage2_src1_reg;
  reg [`OOE_XLEN-1:0] stage2_src2_reg;
  reg [1:0] stage2_signed_reg;  // a signed, b signed
  reg [TAG_W-1:0] stage2_tag_reg;
  reg [SEL_W-1:0] stage2_sel_reg;

  // The stage-2 registers load on the issued op, ahead of the squash, so that
  // their wide enable stays off the kill and misspeculate path.
  always @(posedge clk) begin
    if (ex_issued) begin
      stage2_src1_reg <= ex_src1;
      stage2_src2_reg <= ex_src2;
      stage2_signed_reg <= {a_signed, b_signed};
      stage2_tag_reg <= {
        ex_mop[`OOE_MOP_DST_VALID],
        ex_mop[`OOE_MOP_DST_MSB:`OOE_MOP_DST_LSB],
        ex_mop[`OOE_MOP_ROB_MSB:`OOE_MOP_ROB_LSB]
      };
      stage2_sel_reg <= {func != `OOE_MUL_MUL, ex_mop[`OOE_MOP_WORD]};
    end
  end

  // M2: partial products, carry-save tree and sign correction
  wire a_negative = stage2_signed_reg[1] && stage2_src1_reg[63];
  wire b_negative = stage2_signed_reg[0] && stage2_src2_reg[63];

  // Signed operands are multiplied as unsigned, and the high half is corrected by subtracting
  // the other operand for each negative one.
  wire [`OOE_XLEN-1:0] correction = {`OOE_XLEN{1'b0}} -
                                    (a_negative ? stage2_src2_reg : {`OOE_XLEN{1'b0}}) -
                                    (b_negative ? stage2_src1_reg : {`OOE_XLEN{1'b0}});

  // Rows of every tree level, level 0 first. Level k holds ROWS >> k rows from node
  // 2*ROWS - (2*ROWS >> k) on, and five levels of 4:2 compressors leave two rows.
  wire [127:0] tree[0:2*ROWS-3];

  genvar i;
  genvar j;
  generate
    for (i = 0; i < ROWS; i = i + 1) begin : g_row
      assign tree[i] = {64'b0, stage2_src1_reg & {`OOE_XLEN{stage2_src2_reg[i]}}} << i;
    end

    for (i = 0; i < TREE_LEVELS; i = i + 1) begin : g_level
      for (j = 0; j < (ROWS >> i) / 4; j = j + 1) begin : g_compressor
        localparam IN_NODE = 2 * ROWS - (2 * ROWS >> i) + 4 * j;
        localparam OUT_NODE = 2 * ROWS - (ROWS >> i) + 2 * j;
        wire [255:0] first = csa(tree[IN_NODE], tree[IN_NODE+1], tree[IN_NODE+2]);
        wire [255:0] second = csa(first[127:0], first[255:128], tree[IN_NODE+3]);
        assign tree[OUT_NODE]   = second[127:0];
        assign tree[OUT_NODE+1] = second[255:128];
      end
    end
  endgenerate

  reg [127:0] stage3_sum_reg;
  reg [127:0] stage3_carry_reg;
  reg [`OOE_XLEN-1:0] stage3_correction_reg;
  reg [TAG_W-1:0] stage3_tag_reg;
  reg [SEL_W-1:0] stage3_sel_reg;

  always @(posedge clk) begin
    if (stage2_valid_reg) begin
      stage3_sum_reg <= tree[2*ROWS-4];
      stage3_carry_reg <= tree[2*ROWS-3];
      stage3_correction_reg <= correction;
      stage3_tag_reg <= stage2_tag_reg;
      stage3_sel_reg <= stage2_sel_reg;
    end
  end

  // M3: final sum and result select
  wire [255:0] final_csa = csa(stage3_sum_reg, stage3_carry_reg, {stage3_correction_reg, 64'b0});
  wire [127:0] product = final_csa[127:0] + final_csa[255:128];

  reg [`OOE_XLEN-1:0] result;

  always @(*) begin
    if (stage3_sel_reg[0]) result = {{32{product[31]}}, product[31:0]};
    else if (stage3_sel_reg[1]) result = product[127:64];
    else result = product[63:0];
  end

  reg [`OOE_XLEN-1:0] out_data_reg;
  reg [TAG_W-1:0] out_tag_reg;

  always @(posedge clk) begin
    if (stage3_valid_reg) begin
      out_data_reg <= result;
      out_tag_reg  <= stage3_tag_reg;
    end
  end

  // OUTPUTS
  assign out_valid = out_live;
  assign out_present = out_valid_reg;
  assign out_dst_valid = out_tag_reg[TAG_W-1];
  assign out_dst_preg = out_tag_reg[`OOE_ROB_IDX_W+:`OOE_PREG_W];
  assign out_rob = out_tag_reg[`OOE_ROB_IDX_W-1:0];
  assign out_br_mask = out_mask_reg;
  assign out_data = out_data_reg;

endmodule
