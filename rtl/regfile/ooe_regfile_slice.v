// One byte-wide slice of the physical register file with its own decoders.
`include "ooe_defs.vh"

module ooe_regfile_slice #(
    parameter SLICE_W = 8
) (
    input wire clk,

    // READ
    input  wire [   `OOE_NUM_RF_PORTS-1:0] read_en,
    input  wire [`OOE_NUM_RF_PORTS*`OOE_PREG_W-1:0] read_preg,
    output wire [`OOE_NUM_RF_PORTS*SLICE_W-1:0] read_data,

    // WRITE
    input wire [`OOE_NUM_WB-1:0] write_valid,
    input wire [`OOE_NUM_WB*`OOE_PREG_W-1:0] write_preg,
    input wire [`OOE_NUM_WB*SLICE_W-1:0] write_data
);

  localparam PREGS = `OOE_NUM_PREGS;
  localparam PREG_W = `OOE_PREG_W;
  localparam READS = `OOE_NUM_RF_PORTS;
  localparam WRITES = `OOE_NUM_WB;
  localparam LEAVES = 1 << PREG_W;  // read tree padded to a power of two

  // ---------------------------------------------------------------------------
  // STORAGE AND WRITE
  // ---------------------------------------------------------------------------
  // Word 0 is the constant zero, and the padding above the last register
  // reads as zero and is folded away by synthesis.
  wire [LEAVES*SLICE_W-1:0] words;

  assign words[SLICE_W-1:0] = {SLICE_W{1'b0}};
  assign words[LEAVES*SLICE_W-1:PREGS*SLICE_W] = {(LEAVES - PREGS) * SLICE_W{1'b0}};

  genvar word;
  genvar port;
  generate
    for (word = 1; word < PREGS; word = word + 1) begin : g_word
      reg     [SLICE_W-1:0] word_reg;
      reg                   write_hit;
      reg     [SLICE_W-1:0] write_value;
      integer               source;

      // a later result bus wins, although two never target one register
      always @* begin
        write_hit   = 1'b0;
        write_value = word_reg;
        for (source = 0; source < WRITES; source = source + 1) begin
          if (write_valid[source] && (write_preg[source*PREG_W+:PREG_W] == word)) begin
            write_hit   = 1'b1;
            write_value = write_data[source*SLICE_W+:SLICE_W];
          end
        end
      end

      always @(posedge clk) begin
        if (write_hit) begin
          word_reg <= write_value;
        end
      end

      assign words[word*SLICE_W+:SLICE_W] = word_reg;
    end

    // -------------------------------------------------------------------------
    // READ
    // -------------------------------------------------------------------------
    // Each port is a binary mux tree, level k choosing on address bit k-1. A
    // disabled port reads address 0, so its tree stays still and returns zero.
    for (port = 0; port < READS; port = port + 1) begin : g_read
      wire [PREG_W-1:0] address;

      assign address = read_en[port] ? read_preg[port*PREG_W+:PREG_W] : {PREG_W{1'b0}};

      genvar level;
      genvar node;
      for (level = 0; level <= PREG_W; level = level + 1) begin : g_level
        wire [(LEAVES>>level)*SLICE_W-1:0] nodes;

        if (level == 0) begin : g_leaves
          assign nodes = words;
        end else begin : g_muxes
          for (node = 0; node < (LEAVES >> level); node = node + 1) begin : g_node
            assign nodes[node*SLICE_W+:SLICE_W] = address[level-1] ?
                g_level[level-1].nodes[(2*node+1)*SLICE_W+:SLICE_W] :
                g_level[level-1].nodes[2*node*SLICE_W+:SLICE_W];
          end
        end
      end

      assign read_data[port*SLICE_W+:SLICE_W] = g_level[PREG_W].nodes;
    end
  endgenerate

endmodule
