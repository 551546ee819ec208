// Store-queue trace window: the oldest uncommitted entries.
`include "ooe_defs.vh"

module ooe_sq_window (
    // ENTRIES
    input wire [`OOE_SQ_DEPTH*`OOE_SQ_WORD_W-1:0] entry_word,
    input wire [             `OOE_SQ_DEPTH*3-1:0] entry_offset,
    input wire [             `OOE_SQ_DEPTH*2-1:0] entry_size,
    input wire [     `OOE_SQ_DEPTH*`OOE_XLEN-1:0] entry_data,
    input wire [               `OOE_SQ_DEPTH-1:0] entry_write,
    input wire [               `OOE_SQ_IDX_W-1:0] commit,

    // TRACE WINDOW
    output reg [`OOE_WIDTH*`OOE_PADDR_W-1:0] sq_window_addr,
    output reg [           `OOE_WIDTH*2-1:0] sq_window_size,
    output reg [   `OOE_WIDTH*`OOE_XLEN-1:0] sq_window_data,
    output reg [             `OOE_WIDTH-1:0] sq_window_write
);

  // A generate loop would leave its index on the black box of this unit, so
  // the four slots are built in one combinational block.
  reg [`OOE_SQ_IDX_W-1:0] slot;
  reg [2:0] offset;
  integer w;
  always @(*) begin
    for (w = 0; w < `OOE_WIDTH; w = w + 1) begin
      slot = commit + w[`OOE_SQ_IDX_W-1:0];
      offset = entry_offset[slot*3+:3];
      sq_window_addr[w*`OOE_PADDR_W+:`OOE_PADDR_W] = {
        entry_word[slot*`OOE_SQ_WORD_W+:`OOE_SQ_WORD_W], offset
      };
      sq_window_size[w*2+:2] = entry_size[slot*2+:2];
      sq_window_data[w*`OOE_XLEN+:`OOE_XLEN] =
          entry_data[slot*`OOE_XLEN+:`OOE_XLEN] >> {offset, 3'b000};
      sq_window_write[w] = entry_write[slot];
    end
  end

endmodule
