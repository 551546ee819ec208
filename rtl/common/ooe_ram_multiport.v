// Multi-port RAM wrapper with registered reads, built from flops.
module ooe_ram_multiport #(
    parameter DEPTH     = 24,
    parameter WIDTH     = 64,
    parameter NUM_WRITE = 4,
    parameter NUM_READ  = 2,
    parameter ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input wire clk,

    // WRITE PORTS
    input wire [       NUM_WRITE-1:0] write_en,
    input wire [NUM_WRITE*ADDR_W-1:0] write_addr,
    input wire [ NUM_WRITE*WIDTH-1:0] write_data,

    // READ PORTS
    input  wire [       NUM_READ-1:0] read_en,
    input  wire [NUM_READ*ADDR_W-1:0] read_addr,
    output wire [ NUM_READ*WIDTH-1:0] read_data
);

  // No ASAP7 macro has more than one write port, so every build uses flops.
  // A read returns the word as it was before the writes of the same cycle,
  // and read_data holds while read_en is low. Two writes to one word in one
  // cycle are not allowed, and the highest port would win.

  // ---------------------------------------------------------------------------
  // STORAGE
  // ---------------------------------------------------------------------------
  reg     [DEPTH*WIDTH-1:0] memory_reg;
  reg     [DEPTH*WIDTH-1:0] memory_next;
  reg     [      DEPTH-1:0] word_write;

  integer                   word;
  integer                   port;

  always @* begin
    memory_next = memory_reg;
    for (word = 0; word < DEPTH; word = word + 1) begin
      word_write[word] = 1'b0;
      for (port = 0; port < NUM_WRITE; port = port + 1) begin
        if (write_en[port] && (write_addr[port*ADDR_W+:ADDR_W] == word[ADDR_W-1:0])) begin
          word_write[word] = 1'b1;
          memory_next[word*WIDTH+:WIDTH] = write_data[port*WIDTH+:WIDTH];
        end
      end
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_word
      always @(posedge clk) begin
        if (word_write[entry]) begin
          memory_reg[entry*WIDTH+:WIDTH] <= memory_next[entry*WIDTH+:WIDTH];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // READ
  // ---------------------------------------------------------------------------
  // A decoded address and an AND-OR tree keep the read to a few gate levels.
  reg [NUM_READ*WIDTH-1:0] read_word;
  reg [NUM_READ*WIDTH-1:0] read_reg;

  always @* begin
    read_word = {NUM_READ * WIDTH{1'b0}};
    for (port = 0; port < NUM_READ; port = port + 1) begin
      for (word = 0; word < DEPTH; word = word + 1) begin
        read_word[port*WIDTH+:WIDTH] = read_word[port*WIDTH+:WIDTH] |
            (memory_reg[word*WIDTH+:WIDTH] &
            {WIDTH{read_addr[port*ADDR_W+:ADDR_W] == word[ADDR_W-1:0]}});
      end
    end
  end

  genvar read_port;
  generate
    for (read_port = 0; read_port < NUM_READ; read_port = read_port + 1) begin : g_read
      always @(posedge clk) begin
        if (read_en[read_port]) begin
          read_reg[read_port*WIDTH+:WIDTH] <= read_word[read_port*WIDTH+:WIDTH];
        end
      end
    end
  endgenerate

  assign read_data = read_reg;

endmodule
