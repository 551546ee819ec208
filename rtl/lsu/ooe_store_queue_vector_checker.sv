// Tag vectors of the store queue: invalidation and the clear.
`include "ooe_defs.vh"

module ooe_store_queue_vector_checker #(
    parameter NUM_TAGS = 16
) (
    input wire                              clk,
    input wire                              rst_n,
    input wire [                       1:0] write_valid,
    input wire [       2*`OOE_SQ_IDX_W-1:0] write_idx,
    input wire [         `OOE_SQ_DEPTH-1:0] valid_entries,
    input wire [         `OOE_SQ_DEPTH-1:0] addr_valid,
    input wire [`OOE_SQ_DEPTH*NUM_TAGS-1:0] vectors,
    input wire [              NUM_TAGS-1:0] tag_clear,
    input wire [              NUM_TAGS-1:0] tag_misspeculate
);

  // The previous cycle's terms are kept in flops of this checker, because the
  // simulator (version 5.052) shares the state of |=> and $past across the
  // iterations of a generate loop.
  reg [`OOE_SQ_DEPTH-1:0] doomed_reg;
  reg [`OOE_SQ_DEPTH-1:0] held_reg;
  reg [NUM_TAGS-1:0] clear_reg;

  genvar entry;
  generate
    for (entry = 0; entry < `OOE_SQ_DEPTH; entry = entry + 1) begin : g_entry
      wire written = (write_valid[0] && (write_idx[0+:`OOE_SQ_IDX_W] == entry)) ||
          (write_valid[1] && (write_idx[`OOE_SQ_IDX_W+:`OOE_SQ_IDX_W] == entry));
      wire doomed = valid_entries[entry] && |(vectors[entry*NUM_TAGS+:NUM_TAGS] & tag_misspeculate);

      always @(posedge clk) begin
        doomed_reg[entry] <= rst_n && doomed && !written;
        held_reg[entry]   <= rst_n && valid_entries[entry] && !written;
      end

      a_invalidated :
      assert property (@(posedge clk) disable iff (!rst_n)
                       doomed_reg[entry] |-> !addr_valid[entry])
      else $error("store-queue entry %0d keeps its address after a misspeculate", entry);

      a_cleared :
      assert property (@(posedge clk) disable iff (!rst_n)
                       held_reg[entry] |-> ((vectors[entry*NUM_TAGS+:NUM_TAGS] & clear_reg) == '0))
      else $error("store-queue entry %0d keeps a cleared tag", entry);
    end
  endgenerate

  always @(posedge clk) begin
    clear_reg <= tag_clear;
  end

endmodule

bind ooe_store_queue ooe_store_queue_vector_checker #(
    .NUM_TAGS(NUM_TAGS)
) u_store_queue_vector_checker (
    .clk(clk),
    .rst_n(rst_n),
    .write_valid(write_valid),
    .write_idx(write_idx),
    .valid_entries(valid_vec),
    .addr_valid(addr_valid_reg),
    .vectors({
      vector_reg[31],
      vector_reg[30],
      vector_reg[29],
      vector_reg[28],
      vector_reg[27],
      vector_reg[26],
      vector_reg[25],
      vector_reg[24],
      vector_reg[23],
      vector_reg[22],
      vector_reg[21],
      vector_reg[20],
      vector_reg[19],
      vector_reg[18],
      vector_reg[17],
      vector_reg[16],
      vector_reg[15],
      vector_reg[14],
      vector_reg[13],
      vector_reg[12],
      vector_reg[11],
      vector_reg[10],
      vector_reg[9],
      vector_reg[8],
      vector_reg[7],
      vector_reg[6],
      vector_reg[5],
      vector_reg[4],
      vector_reg[3],
      vector_reg[2],
      vector_reg[1],
      vector_reg[0]
    }),
    .tag_clear(tag_clear),
    .tag_misspeculate(tag_misspeculate)
);
