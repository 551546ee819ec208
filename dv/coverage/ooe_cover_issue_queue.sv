module ooe_cover_issue_queue #(
    parameter int DEPTH     = 24,
    parameter int NUM_PORTS = 2
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [    DEPTH-1:0] valid_reg,
    input logic [    DEPTH-1:0] issued_reg,
    input logic [    DEPTH-1:0] row_pending_tags,
    input logic                 cap_block,
    input logic [NUM_PORTS-1:0] select_valid
);

  review_r7_cap_holds_pending_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      cap_block && (valid_reg & ~issued_reg & row_pending_tags) != '0);

  review_r7_cap_with_every_port_selecting :
  cover property (@(posedge clk) disable iff (!rst_n)
      cap_block && select_valid == '1 && (valid_reg & ~issued_reg & row_pending_tags) != '0);

endmodule

bind ooe_issue_queue ooe_cover_issue_queue #(
    .DEPTH    (DEPTH),
    .NUM_PORTS(NUM_PORTS)
) u_cover_issue_queue (
    .clk             (clk),
    .rst_n           (rst_n),
    .valid_reg       (valid_reg),
    .issued_reg      (issued_reg),
    .row_pending_tags(row_pending_tags),
    .cap_block       (cap_block),
    .select_valid    (select_valid)
);
