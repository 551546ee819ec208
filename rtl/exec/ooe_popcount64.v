// Population count of a 64-bit word as an adder tree.
`include "ooe_defs.vh"

module ooe_popcount64 (
    input  wire [63:0] value,
    output wire [ 6:0] count
);

  // SUM LEVELS, each sum one bit wider than its inputs
  wire [63:0] sum_l1;  // 32 x 2 bits
  wire [47:0] sum_l2;  // 16 x 3 bits
  wire [31:0] sum_l3;  // 8 x 4 bits
  wire [19:0] sum_l4;  // 4 x 5 bits
  wire [11:0] sum_l5;  // 2 x 6 bits

  genvar i;
  generate
    for (i = 0; i < 32; i = i + 1) begin : g_l1
      assign sum_l1[2*i+:2] = {1'b0, value[2*i]} + {1'b0, value[2*i+1]};
    end

    for (i = 0; i < 16; i = i + 1) begin : g_l2
      assign sum_l2[3*i+:3] = {1'b0, sum_l1[4*i+:2]} + {1'b0, sum_l1[4*i+2+:2]};
    end

    for (i = 0; i < 8; i = i + 1) begin : g_l3
      assign sum_l3[4*i+:4] = {1'b0, sum_l2[6*i+:3]} + {1'b0, sum_l2[6*i+3+:3]};
    end

    for (i = 0; i < 4; i = i + 1) begin : g_l4
      assign sum_l4[5*i+:5] = {1'b0, sum_l3[8*i+:4]} + {1'b0, sum_l3[8*i+4+:4]};
    end

    for (i = 0; i < 2; i = i + 1) begin : g_l5
      assign sum_l5[6*i+:6] = {1'b0, sum_l4[10*i+:5]} + {1'b0, sum_l4[10*i+5+:5]};
    end
  endgenerate

  assign count = {1'b0, sum_l5[5:0]} + {1'b0, sum_l5[11:6]};

endmodule
