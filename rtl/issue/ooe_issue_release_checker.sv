// Release timing of selected rows.
module ooe_issue_release_checker #(
    parameter DEPTH = 24
) (
    input wire             clk,
    input wire             rst_n,
    input wire             flush_valid,
    input wire [DEPTH-1:0] select_rows,
    input wire [DEPTH-1:0] remove_rows
);

  reg [1:0] settled_reg;  // cycles since reset or flush, saturating

  always @(posedge clk) begin
    if (!rst_n || flush_valid) begin
      settled_reg <= 2'd0;
    end else if (settled_reg != 2'd2) begin
      settled_reg <= settled_reg + 2'd1;
    end
  end

  a_release_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled_reg == 2'd2) |-> (remove_rows == $past(
      select_rows, 2
  )))
  else $error("row not released two cycles after its select");

  a_release_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled_reg != 2'd2) |-> (remove_rows == '0))
  else $error("release of a row selected before a flush");

endmodule

bind ooe_issue_release ooe_issue_release_checker #(
    .DEPTH(DEPTH)
) u_issue_release_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush_valid(flush_valid),
    .select_rows(select_rows),
    .remove_rows(remove_rows)
);
