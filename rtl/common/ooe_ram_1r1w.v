// One-read one-write RAM wrapper, flops or, with a registered read, macros.
module ooe_ram_1r1w #(
    parameter DEPTH = 32,
    parameter WIDTH = 64,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter READ_REG = 0,  // 1: read_data is for the read_addr of the cycle before
    parameter BYPASS = 0  // 1: with READ_REG, a word written as it is read is returned new
) (
    input  wire              clk,
    input  wire              write_en,
    input  wire [ADDR_W-1:0] write_addr,
    input  wire [ WIDTH-1:0] write_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // The flop array reads without a register.
    input  wire              read_en,     // low holds the last word, current only at a held address
    /* verilator lint_on UNUSEDSIGNAL */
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
      wire [WIDTH-1:0] array_data;
      wire             write_hit = write_en && (write_addr == read_addr);
      reg              write_hit_reg;
      wire             read_load;

      // A word written at the held address is read again in the next cycle,
      // so a held read register never keeps the old word. The flag is
      // rewritten every cycle and needs no reset.
      always @(posedge clk) begin
        write_hit_reg <= write_hit;
      end

      assign read_load = read_en || write_hit_reg;

`ifdef OOE_ASAP7
      // Tiles of register-file macros, the smallest that holds DEPTH in one
      // row of tiles where it can. The old word a macro gives for a read in the
      // cycle of a write to it is never used, because the bypass below or the
      // caller replaces it.
      localparam TILE_DEPTH = (DEPTH <= 32) ? 32 : ((DEPTH <= 64) ? 64 : 128);
      localparam TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
      localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
      localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam PAD_W = COLUMNS * TILE_WIDTH;

      wire [      PAD_W-1:0] pad_data = {{(PAD_W - WIDTH) {1'b0}}, write_data};
      wire [      PAD_W-1:0] row_data                                          [0:ROWS-1];
      wire [TILE_ADDR_W-1:0] tile_read_addr;
      wire [TILE_ADDR_W-1:0] tile_write_addr;
      reg  [      ROW_W-1:0] read_row_reg;
      wire [      ROW_W-1:0] read_row;
      wire [      ROW_W-1:0] write_row;

      // WORD ADDRESS IN A TILE
      if (ADDR_W < TILE_ADDR_W) begin : g_narrow
        assign tile_read_addr  = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, read_addr};
        assign tile_write_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, write_addr};
      end else begin : g_wide
        assign tile_read_addr  = read_addr[TILE_ADDR_W-1:0];
        assign tile_write_addr = write_addr[TILE_ADDR_W-1:0];
      end

      // TILE ROW
      if (ROWS > 1) begin : g_rows
        assign read_row  = read_addr[ADDR_W-1:TILE_ADDR_W];
        assign write_row = write_addr[ADDR_W-1:TILE_ADDR_W];
      end else begin : g_one_row
        assign read_row  = 1'b0;
        assign write_row = 1'b0;
      end

      always @(posedge clk) begin
        if (read_load) begin
          read_row_reg <= read_row;
        end
      end

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          wire tile_write_en = write_en && (write_row == row);

          if (TILE_DEPTH == 32) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_load),
                .raddr_in (tile_read_addr),
                .rdata_out(row_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
                .wen_in   (tile_write_en),
                .waddr_in (tile_write_addr),
                .wdata_in (pad_data[column*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end else if (TILE_DEPTH == 64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_load),
                .raddr_in (tile_read_addr),
                .rdata_out(row_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
                .wen_in   (tile_write_en),
                .waddr_in (tile_write_addr),
                .wdata_in (pad_data[column*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_load),
                .raddr_in (tile_read_addr),
                .rdata_out(row_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
                .wen_in   (tile_write_en),
                .waddr_in (tile_write_addr),
                .wdata_in (pad_data[column*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end
        end
      end

      assign array_data = row_data[read_row_reg][WIDTH-1:0];
`else
      // SIMULATION MODEL
      // A read in the cycle of a write to the same word returns the old word.
      reg [WIDTH-1:0] mem      [0:DEPTH-1];
      reg [WIDTH-1:0] read_reg;

      always @(posedge clk) begin
        if (write_en) begin
          mem[write_addr] <= write_data;
        end
        if (read_load) begin
          read_reg <= mem[read_addr];
        end
      end

      assign array_data = read_reg;
`endif

      // WRITE-TO-READ BYPASS
      if (BYPASS != 0) begin : g_bypass
        reg [WIDTH-1:0] bypass_data_reg;

        always @(posedge clk) begin
          if (write_hit) begin
            bypass_data_reg <= write_data;
          end
        end

        assign read_data = write_hit_reg ? bypass_data_reg : array_data;
      end else begin : g_no_bypass
        assign read_data = array_data;
      end
    end
  endgenerate

endmodule
