module ooe_cover_int_cluster #(
    parameter int NUM_TAGS = 16
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         2:0] alu_valid_reg,
    input logic [NUM_TAGS-1:0] alu_vector_reg  [3],
    input logic [         2:0] skip_valid_reg,
    input logic [NUM_TAGS-1:0] skip_vector_reg [3],
    input logic [NUM_TAGS-1:0] tag_misspeculate
);

  logic alu_killed;
  logic skip_killed;
  always_comb begin
    alu_killed = 1'b0;
    for (int alu = 0; alu < 3; alu++) begin
      if (alu_valid_reg[alu] && (alu_vector_reg[alu] & tag_misspeculate) != '0) alu_killed = 1'b1;
    end
    skip_killed = 1'b0;
    for (int entry = 0; entry < 3; entry++) begin
      if (skip_valid_reg[entry] && (skip_vector_reg[entry] & tag_misspeculate) != '0)
        skip_killed = 1'b1;
    end
  end

  review_r2_alu_result_killed :
  cover property (@(posedge clk) disable iff (!rst_n) alu_killed);

  review_r2_queued_result_killed :
  cover property (@(posedge clk) disable iff (!rst_n) skip_killed);

endmodule

bind ooe_int_cluster ooe_cover_int_cluster #(
    .NUM_TAGS(NUM_TAGS)
) u_cover_int_cluster (
    .clk             (clk),
    .rst_n           (rst_n),
    .alu_valid_reg   (alu_valid_reg),
    .alu_vector_reg  (alu_vector_reg),
    .skip_valid_reg  (skip_valid_reg),
    .skip_vector_reg (skip_vector_reg),
    .tag_misspeculate(tag_misspeculate)
);
