// Store-queue drain group: committed stores to one word merged into one write.
`include "ooe_defs.vh"

module ooe_sq_drain_merge (
    // ENTRIES
    input wire [`OOE_SQ_DEPTH*`OOE_SQ_WORD_W-1:0] entry_word,
    input wire [             `OOE_SQ_DEPTH*8-1:0] entry_mask,
    input wire [     `OOE_SQ_DEPTH*`OOE_XLEN-1:0] entry_data,

    // PICK POINTER
    input wire [`OOE_SQ_IDX_W-1:0] pick,
    input wire [  `OOE_SQ_IDX_W:0] committed_left,

    // GROUP
    output reg  [             2:0] group_size,
    output wire [`OOE_PADDR_W-4:0] group_word,
    output reg  [   `OOE_XLEN-1:0] group_data,
    output reg  [             7:0] group_mask
);

  // DRAIN GROUP, consecutive committed stores to the word at the pick pointer
  reg [`OOE_SQ_MERGE-1:0] in_group;
  reg [`OOE_SQ_IDX_W-1:0] member[0:`OOE_SQ_MERGE-1];
  reg [`OOE_SQ_WORD_W-1:0] member_word[0:`OOE_SQ_MERGE-1];
  integer k, b;
  always @(*) begin
    group_size = 3'd0;
    group_data = {`OOE_XLEN{1'b0}};
    group_mask = 8'd0;
    for (k = 0; k < `OOE_SQ_MERGE; k = k + 1) begin
      member[k] = pick + k[`OOE_SQ_IDX_W-1:0];
      member_word[k] = entry_word[member[k]*`OOE_SQ_WORD_W+:`OOE_SQ_WORD_W];
    end
    in_group[0] = committed_left != {(`OOE_SQ_IDX_W + 1) {1'b0}};
    for (k = 1; k < `OOE_SQ_MERGE; k = k + 1) begin
      in_group[k] = in_group[k-1] && ({{(`OOE_SQ_IDX_W - 2) {1'b0}}, k[2:0]} < committed_left) &&
          (member_word[k] == member_word[0]);
    end
    for (k = 0; k < `OOE_SQ_MERGE; k = k + 1) begin
      if (in_group[k]) group_size = k[2:0] + 3'd1;
      for (b = 0; b < 8; b = b + 1) begin
        if (in_group[k] && entry_mask[member[k]*8+b])
          group_data[b*8+:8] = entry_data[member[k]*`OOE_XLEN+b*8+:8];
      end
      if (in_group[k]) group_mask = group_mask | entry_mask[member[k]*8+:8];
    end
  end

  assign group_word = member_word[0];

endmodule
