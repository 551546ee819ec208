// Invariants of the issue queue, bound into every instance.
`include "ooe_defs.vh"

module ooe_issue_queue_checker #(
    parameter DEPTH     = 24,
    parameter NUM_PORTS = 2
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       flush_valid,
    input wire [     `OOE_WIDTH-1:0] insert_valid,
    input wire [                5:0] free_count,
    input wire [          DEPTH-1:0] select_rows,
    input wire [          DEPTH-1:0] reissue_rows,
    input wire [          DEPTH-1:0] valid_reg,
    input wire [          DEPTH-1:0] valid_next,
    input wire [          DEPTH-1:0] issued_reg,
    input wire [          DEPTH-1:0] row_killed,
    input wire [DEPTH*NUM_PORTS-1:0] grant_rows
);

  // rows selected since their last insert or reissue
  reg [DEPTH-1:0] selected_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      selected_reg <= '0;
    end else begin
      selected_reg <= (selected_reg | select_rows) & valid_next &
          ~(reissue_rows & issued_reg & valid_reg) & ~(valid_next & ~valid_reg);
    end
  end

  function automatic bit grants_legal(input bit [DEPTH*NUM_PORTS-1:0] grants,
                                      input bit [DEPTH-1:0] valid, input bit [DEPTH-1:0] issued);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if ($countones(grants[port*DEPTH+:DEPTH]) > 1) return 1'b0;
      if ((grants[port*DEPTH+:DEPTH] & ~(valid & ~issued)) != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_no_double_select :
  assert property (@(posedge clk) disable iff (!rst_n) (select_rows & selected_reg) == '0)
  else $error("row selected twice without reissue");

  a_remove_only_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_valid || ((valid_reg & ~valid_next & ~row_killed & ~issued_reg) == '0))
  else $error("row freed without being issued");

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_count) == DEPTH - $countones(
      valid_reg
  ))
  else $error("free_count does not match the valid rows");

  a_insert_fits :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(insert_valid) <= int'(free_count))
  else $error("more inserts than free rows");

  a_grants :
  assert property (@(posedge clk) disable iff (!rst_n) grants_legal(
      grant_rows, valid_reg, issued_reg
  ))
  else $error("grant of a row that is not waiting, or two grants on one port");

endmodule

bind ooe_issue_queue ooe_issue_queue_checker #(
    .DEPTH    (DEPTH),
    .NUM_PORTS(NUM_PORTS)
) u_issue_queue_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush_valid (flush_valid),
    .insert_valid(insert_valid),
    .free_count  (free_count),
    .select_rows (select_rows),
    .reissue_rows(reissue_rows),
    .valid_reg   (valid_reg),
    .valid_next  (valid_next),
    .issued_reg  (issued_reg),
    .row_killed  (row_killed),
    .grant_rows  (grant_rows)
);
