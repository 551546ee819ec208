// Store-queue load search: youngest older overlapping store and its data.
`include "ooe_defs.vh"

module ooe_sq_forward (
    // ENTRIES
    input wire [               `OOE_SQ_IDX_W-1:0] head,
    input wire [               `OOE_SQ_DEPTH-1:0] entry_valid,
    input wire [               `OOE_SQ_DEPTH-1:0] entry_addr_valid,
    input wire [               `OOE_SQ_DEPTH-1:0] entry_data_wait,
    input wire [`OOE_SQ_DEPTH*`OOE_SQ_WORD_W-1:0] entry_word,
    input wire [             `OOE_SQ_DEPTH*8-1:0] entry_mask,
    input wire [     `OOE_SQ_DEPTH*`OOE_XLEN-1:0] entry_data,

    // LOAD SEARCH, DC1
    input  wire [ `OOE_PADDR_W-4:0] search_word,
    input  wire [              7:0] search_mask,
    input  wire [`OOE_SQ_IDX_W-1:0] search_sq,
    input  wire                     search_sq_full,
    input  wire                     search_none,
    output wire                     search_hit,
    output wire                     search_full,
    output wire [`OOE_SQ_IDX_W-1:0] search_idx,
    output wire [    `OOE_XLEN-1:0] search_data
);

  // OVERLAP COMPARE
  reg [`OOE_SQ_DEPTH-1:0] overlap_vec;
  integer e;
  always @(*) begin
    for (e = 0; e < `OOE_SQ_DEPTH; e = e + 1) begin
      overlap_vec[e] = entry_valid[e] && entry_addr_valid[e] &&
          (entry_word[e*`OOE_SQ_WORD_W+:`OOE_SQ_WORD_W] == search_word) &&
          ((entry_mask[e*8+:8] & search_mask) != 8'd0);
    end
  end

  // rotate so that bit 0 is the oldest entry
  reg [`OOE_SQ_DEPTH-1:0] overlap_rot;
  reg [`OOE_SQ_IDX_W-1:0] rot_idx;
  integer r;
  always @(*) begin
    for (r = 0; r < `OOE_SQ_DEPTH; r = r + 1) begin
      rot_idx = head + r[`OOE_SQ_IDX_W-1:0];
      overlap_rot[r] = overlap_vec[rot_idx];
    end
  end

  // YOUNGEST OLDER OVERLAPPING STORE
  wire [`OOE_SQ_IDX_W-1:0] search_gap = search_sq - head;
  wire [`OOE_SQ_IDX_W:0] full_count = `OOE_SQ_DEPTH;
  wire [`OOE_SQ_IDX_W:0] older_count = search_none ? {(`OOE_SQ_IDX_W + 1) {1'b0}} :
      (search_sq_full && search_gap == {`OOE_SQ_IDX_W{1'b0}}) ? full_count : {1'b0, search_gap};

  reg hit_found;
  reg [`OOE_SQ_IDX_W-1:0] hit_pos;
  integer h;
  always @(*) begin
    hit_found = 1'b0;
    hit_pos   = {`OOE_SQ_IDX_W{1'b0}};
    for (h = 0; h < `OOE_SQ_DEPTH; h = h + 1) begin
      if (overlap_rot[h] && ({1'b0, h[`OOE_SQ_IDX_W-1:0]} < older_count)) begin
        hit_found = 1'b1;
        hit_pos   = h[`OOE_SQ_IDX_W-1:0];
      end
    end
  end

  wire [`OOE_SQ_IDX_W-1:0] hit_idx = head + hit_pos;

  // DATA SELECT
  // An atomic's entry overlaps without data, so a load waits for it as for a partial store.
  wire [7:0] hit_mask = entry_mask[hit_idx*8+:8];

  assign search_hit  = hit_found;
  assign search_full = ((hit_mask & search_mask) == search_mask) && !entry_data_wait[hit_idx];
  assign search_idx  = hit_idx;
  assign search_data = entry_data[hit_idx*`OOE_XLEN+:`OOE_XLEN];

endmodule
