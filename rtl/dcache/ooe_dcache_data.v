// Data array of the data cache, eight ways of two word-interleaved banks.
`include "ooe_defs.vh"

module ooe_dcache_data #(
    parameter ROW_W = 8
) (
    input wire clk,

    // LOAD READ, one bank of every way
    input wire             load_read,
    input wire [ROW_W-1:0] load_row,
    input wire             load_bank,

    // JOB ACCESS, both banks of one way
    input wire                   job_access,
    input wire                   job_write,
    input wire [            2:0] job_way,
    input wire [            1:0] job_bank_enable,
    input wire [      ROW_W-1:0] job_row,
    input wire [2*`OOE_XLEN-1:0] job_write_data,

    // READ DATA, way-major then bank
    output wire [`OOE_DC_WAYS*2*`OOE_XLEN-1:0] read_data
);

  localparam ROWS = 1 << ROW_W;

  genvar way;
  genvar bank;
  generate
    for (way = 0; way < `OOE_DC_WAYS; way = way + 1) begin : g_way
      for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
        wire load_here = load_read && (load_bank == bank[0]);
        wire job_here = job_access && (job_way == way[2:0]) && job_bank_enable[bank];

        // Loads own the arrays in their cycle, so a job is only presented in
        // a cycle without a load read. The address is steered by this macro's
        // own job select, so every macro has its own address multiplexer and
        // no single gate drives the address pins of all sixteen.
        wire [ROW_W-1:0] row = job_here ? job_row : load_row;

        ooe_ram_1p #(
            .DEPTH (ROWS),
            .WIDTH (`OOE_XLEN),
            .ADDR_W(ROW_W)
        ) u_ram (
            .clk         (clk),
            .enable      (load_here || job_here),
            .write_enable(job_here && job_write && !load_read),
            .address     (row),
            .write_data  (job_write_data[bank*`OOE_XLEN+:`OOE_XLEN]),
            .read_data   (read_data[(way*2+bank)*`OOE_XLEN+:`OOE_XLEN])
        );
      end
    end
  endgenerate

endmodule
