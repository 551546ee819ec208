// Invariants of a verification issue queue slice, bound into every instance.
`include "ooe_defs.vh"

module ooe_viq_checker #(
    parameter DEPTH    = 24,
    parameter NUM_TAGS = 16,
    parameter TAG_W    = 4
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire [      `OOE_WIDTH-1:0] insert_valid,
    input wire [`OOE_WIDTH*DEPTH-1:0] insert_rows,
    input wire [           DEPTH-1:0] select_rows,
    input wire [           DEPTH-1:0] row_kill,
    input wire [        NUM_TAGS-1:0] tag_clear,
    input wire [        NUM_TAGS-1:0] tag_misspeculate,
    input wire                        report_valid,
    input wire [           TAG_W-1:0] report_tag,
    input wire [           DEPTH-1:0] remove_rows,
    input wire [           DEPTH-1:0] reissue_rows,
    input wire [           DEPTH-1:0] select_inhibit_rows,
    input wire [        NUM_TAGS-1:0] verify_request,
    input wire [        NUM_TAGS-1:0] misspeculate_request,
    input wire [           DEPTH-1:0] valid_reg,
    input wire [           DEPTH-1:0] issued_reg,
    input wire [           DEPTH-1:0] own_valid_reg,
    input wire [           DEPTH-1:0] memo_reg,
    input wire [  DEPTH*NUM_TAGS-1:0] vector_reg,
    input wire [     DEPTH*TAG_W-1:0] own_tag_reg,
    input wire [           DEPTH-1:0] control_enable,
    input wire [           DEPTH-1:0] vector_enable,
    input wire [           DEPTH-1:0] invalidate,
    input wire [           DEPTH-1:0] cleared_empty,
    input wire [           DEPTH-1:0] own_resolving,
    input wire [           DEPTH-1:0] report_hit,
    input wire [           DEPTH-1:0] verify_now,
    input wire [  DEPTH*NUM_TAGS-1:0] vector_next
);

  localparam SLOTS = `OOE_WIDTH;

  // ---------------------------------------------------------------------------
  // ROW SUMMARIES
  // ---------------------------------------------------------------------------
  logic [   DEPTH-1:0] holding;  // vector holds a tag
  logic [   DEPTH-1:0] settled;  // issued, nothing left to wait for
  logic [   DEPTH-1:0] row_cleared;  // a held column or the own tag clears
  logic [   DEPTH-1:0] owns_report;
  logic [   DEPTH-1:0] inserted;
  logic [   DEPTH-1:0] waiting;  // valid and not yet verified
  logic [   DEPTH-1:0] queue_event;
  logic [   DEPTH-1:0] quiet;  // invalid, or no tag held or owned
  logic [   DEPTH-1:0] quiet_moved;  // quiet row with a moving term
  logic                own_tags_unique;
  logic                inserts_disjoint;
  logic [NUM_TAGS-1:0] clear_seen_reg;  // tags freed by last cycle's clear
  logic [         1:0] since_reg                                           [DEPTH];
  logic                started_reg;

  always_comb begin
    inserted         = '0;
    inserts_disjoint = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (insert_valid[slot]) begin
        if ($countones(insert_rows[slot*DEPTH+:DEPTH]) != 1) inserts_disjoint = 1'b0;
        if ((inserted & insert_rows[slot*DEPTH+:DEPTH]) != '0) inserts_disjoint = 1'b0;
        inserted |= insert_rows[slot*DEPTH+:DEPTH];
      end
    end
    own_tags_unique = 1'b1;
    for (int row = 0; row < DEPTH; row++) begin
      holding[row] = vector_reg[row*NUM_TAGS+:NUM_TAGS] != '0;
      waiting[row] = valid_reg[row] && (holding[row] || own_valid_reg[row] || memo_reg[row]);
      queue_event[row] = row_kill[row] || select_rows[row] || remove_rows[row];
      quiet[row] = !valid_reg[row] || (!holding[row] && !own_valid_reg[row]);
      quiet_moved[row] = quiet[row] && (invalidate[row] || own_resolving[row] ||
          report_hit[row] || verify_now[row] || cleared_empty[row] == holding[row] ||
          (!inserted[row] &&
           vector_next[row*NUM_TAGS+:NUM_TAGS] != vector_reg[row*NUM_TAGS+:NUM_TAGS]));
      settled[row] = valid_reg[row] && issued_reg[row] && !holding[row] && !own_valid_reg[row];
      row_cleared[row] = ((vector_reg[row*NUM_TAGS+:NUM_TAGS] & tag_clear) != '0) ||
          (own_valid_reg[row] && tag_clear[own_tag_reg[row*TAG_W+:TAG_W]]);
      owns_report[row] = valid_reg[row] && own_valid_reg[row] &&
          (own_tag_reg[row*TAG_W+:TAG_W] == report_tag);
      for (int other = row + 1; other < DEPTH; other++) begin
        if (valid_reg[row] && own_valid_reg[row] && valid_reg[other] && own_valid_reg[other] &&
            own_tag_reg[row*TAG_W+:TAG_W] == own_tag_reg[other*TAG_W+:TAG_W]) begin
          own_tags_unique = 1'b0;
        end
      end
    end
  end

  // cycles since the later of a row's select and its last clear
  always_ff @(posedge clk) begin
    for (int row = 0; row < DEPTH; row++) begin
      if (!rst_n || select_rows[row] || row_cleared[row] || inserted[row]) begin
        since_reg[row] <= 2'd0;
      end else if (since_reg[row] != 2'd3) begin
        since_reg[row] <= since_reg[row] + 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_seen_reg <= '0;
      started_reg    <= 1'b0;
    end else begin
      clear_seen_reg <= tag_clear;
      started_reg    <= 1'b1;
    end
  end

  function automatic logic late_rows(input logic [DEPTH-1:0] rows);
    for (int row = 0; row < DEPTH; row++) begin
      if (rows[row] && since_reg[row] >= 2'd2) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic holds_freed(
      input logic [DEPTH-1:0] valid, input logic [DEPTH-1:0] own_valid,
      input logic [DEPTH*NUM_TAGS-1:0] vectors, input logic [DEPTH*TAG_W-1:0] own_tags,
      input logic [NUM_TAGS-1:0] freed);
    for (int row = 0; row < DEPTH; row++) begin
      if (valid[row] && (vectors[row*NUM_TAGS+:NUM_TAGS] & freed) != '0) return 1'b1;
      if (valid[row] && own_valid[row] && freed[own_tags[row*TAG_W+:TAG_W]]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  a_remove_reissue_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (remove_rows & reissue_rows) == '0)
  else $error("row removed and reissued in one cycle");

  a_remove_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (remove_rows & holding) == '0)
  else $error("row removed while its vector holds a tag");

  a_remove_resolved :
  assert property (@(posedge clk) disable iff (!rst_n) (remove_rows & own_valid_reg) == '0)
  else $error("tag-owning row removed before its tag resolved");

  a_remove_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      (remove_rows & ~(valid_reg & issued_reg)) == '0)
  else $error("remove of a row that is not issued");

  a_reissue_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reissue_rows & ~(valid_reg & issued_reg)) == '0)
  else $error("reissue of a row that is not issued");

  a_settled_removed :
  assert property (@(posedge clk) disable iff (!rst_n) (settled & ~row_kill & ~remove_rows) == '0)
  else $error("settled row not removed");

  a_remove_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !started_reg) !late_rows(settled))
  else $error("row not removed within two cycles of its select and last clear");

  a_killed_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((remove_rows | reissue_rows) & row_kill) == '0)
  else $error("killed row removed or reissued");

  // ---------------------------------------------------------------------------
  // TAGS
  // ---------------------------------------------------------------------------
  a_no_freed_tag_held :
  assert property (@(posedge clk) disable iff (!rst_n) !holds_freed(
      valid_reg, own_valid_reg, vector_reg, own_tag_reg, clear_seen_reg
  ))
  else $error("row holds a tag freed by the last clear");

  a_request_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      (verify_request & misspeculate_request) == '0)
  else $error("verify and misspeculate request for one tag");

  a_request_not_resolving :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((verify_request | misspeculate_request) & tag_clear) == '0)
  else $error("request for a tag that resolves in this cycle");

  a_own_tags_unique :
  assert property (@(posedge clk) disable iff (!rst_n) own_tags_unique)
  else $error("two rows own one tag");

  a_report_owner :
  assert property (@(posedge clk) disable iff (!rst_n) report_valid |-> $countones(
      owns_report
  ) <= 1)
  else $error("report matches more than one row");

  a_memo_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (memo_reg & valid_reg & ~(own_valid_reg & issued_reg)) == '0)
  else $error("memorization bit without an issued own tag");

  // ---------------------------------------------------------------------------
  // ROW ENABLES
  // ---------------------------------------------------------------------------
  a_vector_enable_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (vector_enable & ~inserted & ~(valid_reg & holding)) == '0)
  else $error("vector of an invalid row or an empty vector loaded");

  a_control_enable_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (control_enable & ~inserted & ~valid_reg) == '0)
  else $error("control bits of an invalid row loaded");

  // A row with nothing pending still loads on its own select, kill or remove.
  a_control_enable_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      (control_enable & valid_reg & ~waiting & ~queue_event) == '0)
  else $error("row with nothing pending evaluated outside a queue event");

  // Every verify, invalidate and clear term of a quiet row keeps the value
  // that the row's own flops give, whatever the broadcasts and the report.
  a_quiet_row_terms :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_moved == '0)
  else $error("invalid row or row with no pending tag follows a broadcast");

  // ---------------------------------------------------------------------------
  // QUEUE INPUTS
  // ---------------------------------------------------------------------------
  a_insert_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      inserts_disjoint && (inserted & valid_reg) == '0)
  else $error("insert into a valid row or two slots into one row");

  a_select_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      (select_rows & ~(valid_reg & ~issued_reg & ~select_inhibit_rows & ~row_kill)) == '0)
  else $error("select of an issued, empty, inhibited or killed row");

  a_inhibit_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (tag_misspeculate & ~tag_clear) == '0)
  else $error("misspeculate broadcast outside the clear mask");

endmodule

bind ooe_viq ooe_viq_checker #(
    .DEPTH   (DEPTH),
    .NUM_TAGS(NUM_TAGS),
    .TAG_W   (TAG_W)
) u_viq_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .insert_valid        (insert_valid),
    .insert_rows         (insert_rows),
    .select_rows         (select_rows),
    .row_kill            (row_kill),
    .tag_clear           (tag_clear),
    .tag_misspeculate    (tag_misspeculate),
    .report_valid        (report_valid),
    .report_tag          (report_tag),
    .remove_rows         (remove_rows),
    .reissue_rows        (reissue_rows),
    .select_inhibit_rows (select_inhibit_rows),
    .verify_request      (verify_request),
    .misspeculate_request(misspeculate_request),
    .valid_reg           (valid_reg),
    .issued_reg          (issued_reg),
    .own_valid_reg       (own_valid_reg),
    .memo_reg            (memo_reg),
    .vector_reg          (vector_reg),
    .own_tag_reg         (own_tag_reg),
    .control_enable      (control_enable),
    .vector_enable       (vector_enable),
    .invalidate          (invalidate),
    .cleared_empty       (cleared_empty),
    .own_resolving       (own_resolving),
    .report_hit          (report_hit),
    .verify_now          (verify_now),
    .vector_next         (vector_next)
);
