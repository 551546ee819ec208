// Empty x0 entry, same-cycle tag clear, capture and restore of the collapsed graph table.
`include "ooe_defs.vh"

module ooe_cgt_checker #(
    parameter NUM_TAGS = 16,
    parameter TAG_W    = 4
) (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire [                          3:0] rename_valid,
    input wire [                          3:0] rename_own_valid,
    input wire [                  4*TAG_W-1:0] rename_own_tag,
    input wire [               4*NUM_TAGS-1:0] source_vector,
    input wire                                 checkpoint_valid,
    input wire [              `OOE_CKPT_W-1:0] checkpoint_id,
    input wire                                 kill_valid,
    input wire [              `OOE_CKPT_W-1:0] kill_checkpoint,
    input wire                                 flush_valid,
    input wire [                 NUM_TAGS-1:0] tag_clear,
    input wire [              32*NUM_TAGS-1:0] read_value,
    input wire [`OOE_NUM_CKPT*31*NUM_TAGS-1:0] checkpoint_copy,
    input wire [   `OOE_NUM_CKPT*NUM_TAGS-1:0] checkpoint_mask
);

  localparam TABLE_W = 31 * NUM_TAGS;

  wire [TABLE_W-1:0] table_value = read_value[32*NUM_TAGS-1:NUM_TAGS];
  wire [TABLE_W-1:0] clear_mask = {31{tag_clear}};
  // a copy's contents less the columns masked since its capture
  reg [`OOE_NUM_CKPT*TABLE_W-1:0] checkpoint_value;

  always @* begin : value_logic
    integer copy;
    for (copy = 0; copy < `OOE_NUM_CKPT; copy = copy + 1) begin
      checkpoint_value[copy*TABLE_W+:TABLE_W] = checkpoint_copy[copy*TABLE_W+:TABLE_W] &
          ~{31{checkpoint_mask[copy*NUM_TAGS+:NUM_TAGS]}};
    end
  end

  wire checkpoint_any = |checkpoint_value;
  wire [TABLE_W-1:0] restore_expect = checkpoint_value[kill_checkpoint*TABLE_W+:TABLE_W] & ~clear_mask;

  reg [NUM_TAGS-1:0] clear_before_reg;  // tag_clear of the cycle before
  reg [NUM_TAGS-1:0] checkpoint_columns;

  always @(posedge clk) begin
    clear_before_reg <= tag_clear;
  end

  always @* begin : column_logic
    integer copy;
    checkpoint_columns = {NUM_TAGS{1'b0}};
    for (copy = 0; copy < `OOE_NUM_CKPT * 31; copy = copy + 1) begin
      checkpoint_columns = checkpoint_columns | checkpoint_value[copy*NUM_TAGS+:NUM_TAGS];
    end
  end

  // own tags granted this cycle may reuse a column only after its clear
  reg [  NUM_TAGS-1:0] own_tags;
  reg [4*NUM_TAGS-1:0] own_masked_source;

  always @* begin : own_logic
    integer slot;
    own_tags = {NUM_TAGS{1'b0}};
    for (slot = 0; slot < 4; slot = slot + 1) begin
      if (rename_valid[slot] && rename_own_valid[slot]) begin
        own_tags[rename_own_tag[slot*TAG_W+:TAG_W]] = 1'b1;
      end
    end
    own_masked_source = source_vector & ~{4{own_tags}};
  end

  // ENTRY ZERO
  a_entry_zero_empty :
  assert property (@(posedge clk) disable iff (!rst_n) read_value[NUM_TAGS-1:0] == '0)
  else $error("x0 entry holds a tag");

  // TAG CLEAR
  a_clear_source_same_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) (source_vector & {4{tag_clear}}) == '0)
  else $error("source vector holds a tag cleared in its cycle");

  a_clear_table :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (table_value & {31{$past(
      tag_clear
  )}}) == '0)
  else $error("table entry holds a tag cleared in the cycle before");

  a_clear_checkpoints :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (checkpoint_columns & clear_before_reg) == '0)
  else $error("checkpoint holds a tag cleared in the cycle before");

  a_clear_source_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (own_masked_source & {4{$past(
      tag_clear
  )}}) == '0)
  else $error("source vector holds a tag cleared in the cycle before");

  // RESTORE AND CAPTURE
  a_restore :
  assert property (@(posedge clk) disable iff (!rst_n)
      (kill_valid && !flush_valid) |=> table_value == $past(
      restore_expect
  ))
  else $error("restore differs from the checkpoint less the clear");

  a_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      (checkpoint_valid && !kill_valid && !flush_valid) |=>
      checkpoint_value[$past(
      checkpoint_id
  )*TABLE_W+:TABLE_W] == table_value)
  else $error("checkpoint differs from the table after the group");

  a_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_valid |=> (table_value == '0) && !checkpoint_any)
  else $error("table or checkpoint not empty after a flush");

  a_kill_checkpoint_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_valid |-> kill_checkpoint < `OOE_NUM_CKPT)
  else $error("kill names a checkpoint that does not exist");

  a_checkpoint_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      checkpoint_valid |-> checkpoint_id < `OOE_NUM_CKPT)
  else $error("capture names a checkpoint that does not exist");

endmodule

bind ooe_cgt ooe_cgt_checker #(
    .NUM_TAGS(NUM_TAGS),
    .TAG_W   (TAG_W)
) u_cgt_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .rename_valid    (rename_valid),
    .rename_own_valid(rename_own_valid),
    .rename_own_tag  (rename_own_tag),
    .source_vector   (source_vector),
    .checkpoint_valid(checkpoint_valid),
    .checkpoint_id   (checkpoint_id),
    .kill_valid      (kill_valid),
    .kill_checkpoint (kill_checkpoint),
    .flush_valid     (flush_valid),
    .tag_clear       (tag_clear),
    .read_value      (read_value),
    .checkpoint_copy (checkpoint_copy),
    .checkpoint_mask (checkpoint_mask)
);
