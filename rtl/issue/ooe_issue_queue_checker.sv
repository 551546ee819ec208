// Invariants of the issue queue, bound into every instance.
`include "ooe_defs.vh"

module ooe_issue_queue_checker #(
    parameter DEPTH     = 24,
    parameter NUM_PORTS = 2,
    parameter ROW_W     = 5
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        flush_valid,
    input wire [      `OOE_WIDTH-1:0] insert_valid,
    input wire [                 5:0] free_count,
    input wire [           DEPTH-1:0] select_rows,
    input wire [           DEPTH-1:0] reissue_rows,
    input wire [           DEPTH-1:0] valid_reg,
    input wire [           DEPTH-1:0] valid_next,
    input wire [`OOE_WIDTH*DEPTH-1:0] pick_reg,
    input wire [`OOE_WIDTH*DEPTH-1:0] pick_next,
    input wire [           DEPTH-1:0] issued_reg,
    input wire [           DEPTH-1:0] row_killed,
    input wire [ DEPTH*NUM_PORTS-1:0] grant_rows,
    input wire [      `OOE_WIDTH-1:0] insert_write,
    input wire [`OOE_WIDTH*ROW_W-1:0] insert_index,
    input wire [       NUM_PORTS-1:0] grant_any,
    input wire [ NUM_PORTS*ROW_W-1:0] grant_index,
    input wire [                 5:0] unissued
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

  // payload store port rules
  function automatic bit writes_distinct(input bit [`OOE_WIDTH-1:0] write,
                                         input bit [`OOE_WIDTH*ROW_W-1:0] index);
    for (int first = 0; first < `OOE_WIDTH; first++) begin
      if (write[first] && (int'(index[first*ROW_W+:ROW_W]) >= DEPTH)) return 1'b0;
      for (int second = first + 1; second < `OOE_WIDTH; second++) begin
        if (write[first] && write[second] &&
            (index[first*ROW_W+:ROW_W] == index[second*ROW_W+:ROW_W])) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic bit reads_in_range(input bit [NUM_PORTS-1:0] read,
                                        input bit [NUM_PORTS*ROW_W-1:0] index);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (read[port] && (int'(index[port*ROW_W+:ROW_W]) >= DEPTH)) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_payload_writes :
  assert property (@(posedge clk) disable iff (!rst_n) writes_distinct(insert_write, insert_index))
  else $error("two payload writes to one row, or a write past the last row");

  a_payload_reads :
  assert property (@(posedge clk) disable iff (!rst_n) reads_in_range(grant_any, grant_index))
  else $error("payload read past the last row");

  a_no_double_select :
  assert property (@(posedge clk) disable iff (!rst_n) (select_rows & selected_reg) == '0)
  else $error("row selected twice without reissue");

  a_remove_only_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_valid || ((valid_reg & ~valid_next & ~row_killed & ~issued_reg) == '0))
  else $error("row freed without being issued");

  // The picks load only when a valid bit changes, and must still be what
  // the valid bits of the cycle before give.
  a_picks_held :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> pick_reg == $past(
      pick_next
  ))
  else $error("free-row picks differ from the valid rows");

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_count) == DEPTH - $countones(
      valid_reg
  ))
  else $error("free_count does not match the valid rows");

  a_insert_fits :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(insert_valid) <= int'(free_count))
  else $error("more inserts than free rows");

  a_unissued_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> int'(unissued) == $countones(
      $past(valid_reg & ~issued_reg)
  ))
  else $error("unissued_count does not match the unissued rows of the cycle before");

  a_grants :
  assert property (@(posedge clk) disable iff (!rst_n) grants_legal(
      grant_rows, valid_reg, issued_reg
  ))
  else $error("grant of a row that is not waiting, or two grants on one port");

  // The VIQ inhibit leaves out this cycle's kill and relies on this.
  a_no_killed_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      (select_rows & (row_killed | {DEPTH{flush_valid}})) == '0)
  else $error("row killed or flushed this cycle was selected");

endmodule

bind ooe_issue_queue ooe_issue_queue_checker #(
    .DEPTH    (DEPTH),
    .NUM_PORTS(NUM_PORTS),
    .ROW_W    (ROW_W)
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
    .pick_reg    (pick_reg),
    .pick_next   (pick_next),
    .issued_reg  (issued_reg),
    .row_killed  (row_killed),
    .grant_rows  (grant_rows),
    .insert_write(insert_write),
    .insert_index(insert_index),
    .grant_any   (grant_any),
    .grant_index (grant_index),
    .unissued    (unissued_count)
);
