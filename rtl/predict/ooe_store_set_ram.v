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

  localparam GROUP_W = 4;  // 16 words a group
  localparam GROUP_WORDS = 1 << GROUP_W;
  localparam NUM_GROUPS = DEPTH / GROUP_WORDS;
  localparam SELECT_W = ADDR_W - GROUP_W;

  // A read in the cycle of a write to the same word returns the old word, as
  // the flop array of ooe_ram_1r1w does.
  wire [WIDTH-1:0] word_value[0:DEPTH-1];

  // WORD GROUPS
  // The write data is gated per group of 16 words, so the data lines of idle
  // groups hold still and no net fans out to every word of the bank.
  genvar group;
  genvar word;
  generate
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin : g_group
      localparam [SELECT_W-1:0] GROUP_ADDR = group;
      wire             group_write = write_en && (write_addr[ADDR_W-1:GROUP_W] == GROUP_ADDR);
      wire [WIDTH-1:0] group_data = write_data & {WIDTH{group_write}};

      for (word = 0; word < GROUP_WORDS; word = word + 1) begin : g_word
        localparam [GROUP_W-1:0] WORD_ADDR = word;
        reg  [WIDTH-1:0] data_reg;  // read under the SSIT valid bits, not reset
        wire             word_clk;

        ooe_clock_gate u_word_gate (
            .clk        (clk),
            .enable     (group_write && (write_addr[GROUP_W-1:0] == WORD_ADDR)),
            .test_enable(1'b0),
            .gated_clk  (word_clk)
        );

        always @(posedge word_clk) begin
          data_reg <= group_data;
        end

        assign word_value[group*GROUP_WORDS+word] = data_reg;
      end
    end
  endgenerate

  // READ PORT
  assign read_data = word_value[read_addr];

endmodule
