// 160 x 64 physical register file built from sixteen four-bit slices.
`include "ooe_defs.vh"

module ooe_regfile (
    input wire clk,
    /* verilator lint_off UNUSEDSIGNAL */
    // The array holds no control state, so reset is not used.
    input wire rst_n,
    /* verilator lint_on UNUSEDSIGNAL */

    // READ, combinational, 13 issue ports then 4 trace ports
    input  wire [            `OOE_NUM_RF_PORTS-1:0] read_en,
    input  wire [`OOE_NUM_RF_PORTS*`OOE_PREG_W-1:0] read_preg,
    output wire [  `OOE_NUM_RF_PORTS*`OOE_XLEN-1:0] read_data,

    // WRITE, one per result bus
    input wire [            `OOE_NUM_WB-1:0] write_valid,
    input wire [`OOE_NUM_WB*`OOE_PREG_W-1:0] write_preg,
    input wire [  `OOE_NUM_WB*`OOE_XLEN-1:0] write_data
);

  localparam SLICE_W = 4;
  localparam SLICES = `OOE_XLEN / SLICE_W;
  localparam READS = `OOE_NUM_RF_PORTS;
  localparam WRITES = `OOE_NUM_WB;
  localparam XLEN = `OOE_XLEN;

  genvar slice;
  genvar port;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      wire [ READS*SLICE_W-1:0] slice_read_data;
      wire [WRITES*SLICE_W-1:0] slice_write_data;

      for (port = 0; port < WRITES; port = port + 1) begin : g_write
        assign slice_write_data[port*SLICE_W+:SLICE_W] =
            write_data[port*XLEN+slice*SLICE_W+:SLICE_W];
      end

      for (port = 0; port < READS; port = port + 1) begin : g_read
        assign read_data[port*XLEN+slice*SLICE_W+:SLICE_W] = slice_read_data[port*SLICE_W+:SLICE_W];
      end

      ooe_regfile_slice #(
          .SLICE_W(SLICE_W)
      ) u_slice (
          .clk        (clk),
          .read_en    (read_en),
          .read_preg  (read_preg),
          .read_data  (slice_read_data),
          .write_valid(write_valid),
          .write_preg (write_preg),
          .write_data (slice_write_data)
      );
    end
  endgenerate

endmodule
