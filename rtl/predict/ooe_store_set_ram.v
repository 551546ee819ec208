// SSIT bank storage, flop words with one clock gate per word.
module ooe_store_set_ram #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 6,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              write_en,
    input  wire [ADDR_W-1:0] write_addr,
    input  wire [ WIDTH-1:0] write_data,
    input  wire [ADDR_W-1:0] read_addr,
    output wire [ WIDTH-1:0] read_data
);

  // A read in the cycle of a write to the same word returns the old word, as
  // the flop array of ooe_ram_1r1w does.
  wire [WIDTH-1:0] word_value[0:DEPTH-1];

  // WORDS
  genvar word;
  generate
    for (word = 0; word < DEPTH; word = word + 1) begin : g_word
      localparam [ADDR_W-1:0] WORD_ADDR = word;
      reg  [WIDTH-1:0] data_reg;  // read under the SSIT valid bits, not reset
      wire             word_clk;

      ooe_clock_gate u_word_gate (
          .clk        (clk),
          .enable     (write_en && (write_addr == WORD_ADDR)),
          .test_enable(1'b0),
          .gated_clk  (word_clk)
      );

      always @(posedge word_clk) begin
        data_reg <= write_data;
      end

      assign word_value[word] = data_reg;
    end
  endgenerate

  // READ PORT
  assign read_data = word_value[read_addr];

endmodule
