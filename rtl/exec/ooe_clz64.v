// Leading-zero count of a 64-bit word as a log-depth tree.
`include "ooe_defs.vh"

module ooe_clz64 (
    input  wire [63:0] value,
    output wire [ 6:0] count   // 64 when value is zero
);

  // LEAF PAIRS
  wire [31:0] zero_l0;
  wire [31:0] cnt_l0;

  // MERGE LEVELS, group width doubles per level
  wire [15:0] zero_l1;
  wire [31:0] cnt_l1;
  wire [ 7:0] zero_l2;
  wire [23:0] cnt_l2;
  wire [ 3:0] zero_l3;
  wire [15:0] cnt_l3;
  wire [ 1:0] zero_l4;
  wire [ 9:0] cnt_l4;
  wire        zero_l5;
  wire [ 5:0] cnt_l5;

  genvar i;
  generate
    for (i = 0; i < 32; i = i + 1) begin : g_pair
      assign zero_l0[i] = ~(value[2*i+1] | value[2*i]);
      assign cnt_l0[i]  = ~value[2*i+1];
    end

    for (i = 0; i < 16; i = i + 1) begin : g_l1
      assign zero_l1[i] = zero_l0[2*i+1] & zero_l0[2*i];
      assign cnt_l1[2*i+:2] = zero_l0[2*i+1] ? {1'b1, cnt_l0[2*i]} : {1'b0, cnt_l0[2*i+1]};
    end

    for (i = 0; i < 8; i = i + 1) begin : g_l2
      assign zero_l2[i] = zero_l1[2*i+1] & zero_l1[2*i];
      assign cnt_l2[3*i+:3] = zero_l1[2*i+1] ? {1'b1, cnt_l1[4*i+:2]} : {1'b0, cnt_l1[4*i+2+:2]};
    end

    for (i = 0; i < 4; i = i + 1) begin : g_l3
      assign zero_l3[i] = zero_l2[2*i+1] & zero_l2[2*i];
      assign cnt_l3[4*i+:4] = zero_l2[2*i+1] ? {1'b1, cnt_l2[6*i+:3]} : {1'b0, cnt_l2[6*i+3+:3]};
    end

    for (i = 0; i < 2; i = i + 1) begin : g_l4
      assign zero_l4[i] = zero_l3[2*i+1] & zero_l3[2*i];
      assign cnt_l4[5*i+:5] = zero_l3[2*i+1] ? {1'b1, cnt_l3[8*i+:4]} : {1'b0, cnt_l3[8*i+4+:4]};
    end
  endgenerate

  assign zero_l5 = zero_l4[1] & zero_l4[0];
  assign cnt_l5  = zero_l4[1] ? {1'b1, cnt_l4[4:0]} : {1'b0, cnt_l4[9:5]};

  assign count   = zero_l5 ? 7'd64 : {1'b0, cnt_l5};

endmodule
