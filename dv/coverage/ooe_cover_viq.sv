module ooe_cover_viq #(
    parameter int DEPTH    = 24,
    parameter int NUM_TAGS = 16
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [               3:0] insert_valid,
    input logic [       4*DEPTH-1:0] insert_rows,
    input logic [         DEPTH-1:0] select_rows,
    input logic [         DEPTH-1:0] row_kill,
    input logic [         DEPTH-1:0] remove_rows,
    input logic [         DEPTH-1:0] reissue_rows,
    input logic [         DEPTH-1:0] select_inhibit_rows,
    input logic [         DEPTH-1:0] memo_set,
    input logic [         DEPTH-1:0] memo_reg,
    input logic [         DEPTH-1:0] valid_reg,
    input logic [         DEPTH-1:0] own_valid_reg,
    input logic [DEPTH*NUM_TAGS-1:0] vector_reg,
    input logic                      report_valid,
    input logic [      NUM_TAGS-1:0] tag_clear,
    input logic [      NUM_TAGS-1:0] tag_misspeculate
);

  logic             second_tag;
  logic [DEPTH-1:0] stale_clear;  // invalid row whose old vector holds a clearing tag
  logic [DEPTH-1:0] idle;  // valid, nothing pending, no queue event

  always_comb begin
    for (int r = 0; r < DEPTH; r++) begin
      stale_clear[r] = !valid_reg[r] && (vector_reg[r*NUM_TAGS+:NUM_TAGS] & tag_clear) != '0;
      idle[r] = valid_reg[r] && vector_reg[r*NUM_TAGS+:NUM_TAGS] == '0 && !own_valid_reg[r] &&
          !memo_reg[r] && !row_kill[r] && !select_rows[r] && !remove_rows[r];
    end
  end

  ooe_cover_rows #(
      .DEPTH   (DEPTH),
      .NUM_TAGS(NUM_TAGS)
  ) u_rows (
      .clk             (clk),
      .rst_n           (rst_n),
      .insert_valid    (insert_valid),
      .insert_rows     (insert_rows),
      .select_rows     (select_rows),
      .row_kill        (row_kill),
      .remove_rows     (remove_rows),
      .reissue_rows    (reissue_rows),
      .tag_misspeculate(tag_misspeculate),
      .second_tag      (second_tag),
      .waiting         ()
  );

  corner_row_invalidated_by_two_loads :
  cover property (@(posedge clk) disable iff (!rst_n) second_tag);

  viq_memorization_set :
  cover property (@(posedge clk) disable iff (!rst_n) memo_set != '0);

  viq_memorized_row_invalidated :
  cover property (@(posedge clk) disable iff (!rst_n) (memo_reg & reissue_rows) != '0);

  viq_select_inhibit :
  cover property (@(posedge clk) disable iff (!rst_n) select_inhibit_rows != '0);

  viq_clear_past_invalid_row :
  cover property (@(posedge clk) disable iff (!rst_n) stale_clear != '0);

  viq_broadcast_past_idle_row :
  cover property (@(posedge clk) disable iff (!rst_n) (report_valid || tag_clear != '0) && idle != '0);

endmodule

bind ooe_viq ooe_cover_viq #(
    .DEPTH   (DEPTH),
    .NUM_TAGS(NUM_TAGS)
) u_cover_viq (
    .clk                (clk),
    .rst_n              (rst_n),
    .insert_valid       (insert_valid),
    .insert_rows        (insert_rows),
    .select_rows        (select_rows),
    .row_kill           (row_kill),
    .remove_rows        (remove_rows),
    .reissue_rows       (reissue_rows),
    .select_inhibit_rows(select_inhibit_rows),
    .memo_set           (memo_set),
    .memo_reg           (memo_reg),
    .valid_reg          (valid_reg),
    .own_valid_reg      (own_valid_reg),
    .vector_reg         (vector_reg),
    .report_valid       (report_valid),
    .tag_clear          (tag_clear),
    .tag_misspeculate   (tag_misspeculate)
);
