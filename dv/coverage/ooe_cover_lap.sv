module ooe_cover_lap (
    input logic         clk,
    input logic         rst_n,
    input logic [  3:0] lookup_valid,
    input logic [255:0] lookup_pc,
    input logic         train_valid,
    input logic [ 63:0] train_pc
);

  logic same_bank;
  always_comb begin
    same_bank = 1'b0;
    for (int slot = 0; slot < 4; slot++) begin
      if (lookup_valid[slot] && lookup_pc[slot*64+2+:2] == train_pc[3:2]) same_bank = 1'b1;
    end
  end

  review_r10_lookup_and_training_same_bank :
  cover property (@(posedge clk) disable iff (!rst_n) train_valid && same_bank);

endmodule

bind ooe_lap ooe_cover_lap u_cover_lap (
    .clk         (clk),
    .rst_n       (rst_n),
    .lookup_valid(lookup_valid),
    .lookup_pc   (lookup_pc),
    .train_valid (train_valid),
    .train_pc    (train_pc)
);
