module ooe_cover_branch_unit #(
    parameter int NUM_CKPT = 12
) (
    input logic                clk,
    input logic                rst_n,
    input logic [NUM_CKPT-1:0] resolved_reg,
    input logic [NUM_CKPT-1:0] verified_reg,
    input logic [NUM_CKPT-1:0] held_mispredict_reg,
    input logic                kill_valid_reg,
    input logic                flush_valid
);

  review_r5_mispredict_held_until_verified :
  cover property (@(posedge clk) disable iff (!rst_n)
      (resolved_reg & ~verified_reg & held_mispredict_reg) != '0);

  review_s6_verified_before_resolved :
  cover property (@(posedge clk) disable iff (!rst_n) (verified_reg & ~resolved_reg) != '0);

  // The engine's kill is masked by the flush, so the point watches the registered kill.
  recovery_redirect_with_flush :
  cover property (@(posedge clk) disable iff (!rst_n) kill_valid_reg && flush_valid);

endmodule

bind ooe_branch_unit ooe_cover_branch_unit u_cover_branch_unit (
    .clk                (clk),
    .rst_n              (rst_n),
    .resolved_reg       (resolved_reg),
    .verified_reg       (verified_reg),
    .held_mispredict_reg(held_mispredict_reg),
    .kill_valid_reg     (kill_valid_reg),
    .flush_valid        (flush_valid)
);
