// Store-queue drain group: committed stores to one word merged into one write.
`include "ooe_defs.vh"

module ooe_sq_drain_merge (
    // ENTRIES
    input wire [`OOE_SQ_DEPTH*(`OOE_PADDR_W-3)-1:0] entry_word,
    input wire [               `OOE_SQ_DEPTH*8-1:0] entry_mask,
    input wire [       `OOE_SQ_DEPTH*`OOE_XLEN-1:0] entry_data,

    // PICK POINTER
    input wire [`OOE_SQ_IDX_W-1:0] pick,
    input wire [  `OOE_SQ_IDX_W:0] committed_left,

    // GROUP
    output reg  [             2:0] group_size,
    output wire [`OOE_PADDR_W-4:0] group_word,
    output reg  [   `OOE_XLEN-1:0] group_data,
    output reg  [             7:0] group_mask
);

  localparam IDX_W = `OOE_SQ_IDX_W;
  localparam WORD_W = `OOE_PADDR_W - 3;
  localparam MERGE = 4;  // entries looked at for one drained word

  // DRAIN GROUP, consecutive committed stores to the word at the pick pointer
  reg [MERGE-1:0] in_group;
  reg [IDX_W-1:0] member[MERGE];
  integer k, b;
  always @(*) begin
    group_size = 3'd0;
    group_data = {`OOE_XLEN{1'b0}};
    group_mask = 8'd0;
    for (k = 0; k < MERGE; k = k + 1) begin
      member[k] = pick + k[IDX_W-1:0];
    end
    in_group[0] = committed_left != {(IDX_W + 1) {1'b0}};
    for (k = 1; k < MERGE; k = k + 1) begin
      in_group[k] = in_group[k-1] && ({{(IDX_W - 2) {1'b0}}, k[2:0]} < committed_left) &&
          (entry_word[member[k]*WORD_W+:WORD_W] == entry_word[member[0]*WORD_W+:WORD_W]);
    end
    for (k = 0; k < MERGE; k = k + 1) begin
      if (in_group[k]) group_size = k[2:0] + 3'd1;
      for (b = 0; b < 8; b = b + 1) begin
        if (in_group[k] && entry_mask[member[k]*8+b])
          group_data[b*8+:8] = entry_data[member[k]*`OOE_XLEN+b*8+:8];
      end
      if (in_group[k]) group_mask = group_mask | entry_mask[member[k]*8+:8];
    end
  end

  assign group_word = entry_word[pick*WORD_W+:WORD_W];

endmodule
