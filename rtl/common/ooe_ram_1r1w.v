// One-read one-write RAM wrapper, flops or, with a registered read, macros.
module ooe_ram_1r1w #(
    parameter DEPTH = 32,
    parameter WIDTH = 64,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter READ_REG = 0  // 1: read_data is for the read_addr of the cycle before
) (
    input  wire              clk,
    input  wire              write_en,
    input  wire [ADDR_W-1:0] write_addr,
    input  wire [ WIDTH-1:0] write_data,
    input  wire [ADDR_W-1:0] read_addr,
    output wire [ WIDTH-1:0] read_data
);

  generate
    if (READ_REG == 0) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (write_en) begin
          mem[write_addr] <= write_data;
        end
      end

      assign read_data = mem[read_addr];

    end else begin : g_registered
`ifdef OOE_ASAP7
      // Tiles of 128 x 64 register-file macros. A read in the cycle of a write
      // to the same word is not used, because the callers bypass it.
      localparam TILE_DEPTH = 128;
      localparam TILE_WIDTH = 64;
      localparam TILE_ADDR_W = 7;
      localparam ROWS = DEPTH / TILE_DEPTH;
      localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam PAD_W = COLUMNS * TILE_WIDTH;

      wire [PAD_W-1:0] pad_data = {{(PAD_W - WIDTH) {1'b0}}, write_data};
      wire [PAD_W-1:0] row_data                                          [0:ROWS-1];
      reg  [ROW_W-1:0] read_row_reg;
      wire [ROW_W-1:0] read_row;
      wire [ROW_W-1:0] write_row;

      if (ROWS > 1) begin : g_rows
        assign read_row  = read_addr[ADDR_W-1:TILE_ADDR_W];
        assign write_row = write_addr[ADDR_W-1:TILE_ADDR_W];
      end else begin : g_one_row
        assign read_row  = 1'b0;
        assign write_row = 1'b0;
      end

      always @(posedge clk) begin
        read_row_reg <= read_row;
      end

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (1'b1),
              .raddr_in (read_addr[TILE_ADDR_W-1:0]),
              .rdata_out(row_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (write_en && (write_row == row)),
              .waddr_in (write_addr[TILE_ADDR_W-1:0]),
              .wdata_in (pad_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end
      end

      assign read_data = row_data[read_row_reg][WIDTH-1:0];
`else
      // SIMULATION MODEL
      // A read in the cycle of a write to the same word returns the old word.
      reg [WIDTH-1:0] mem      [0:DEPTH-1];
      reg [WIDTH-1:0] read_reg;

      always @(posedge clk) begin
        if (write_en) begin
          mem[write_addr] <= write_data;
        end
        read_reg <= mem[read_addr];
      end

      assign read_data = read_reg;
`endif
    end
  endgenerate

endmodule
