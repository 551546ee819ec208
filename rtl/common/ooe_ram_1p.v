// One-port synchronous RAM wrapper with one cycle of read latency.
module ooe_ram_1p #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 64,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              enable,
    input  wire              write_enable,
    input  wire [ADDR_W-1:0] address,
    input  wire [ WIDTH-1:0] write_data,
    output wire [ WIDTH-1:0] read_data
);

`ifdef OOE_ASAP7
  // MACRO
  generate
    if (DEPTH == 256 && WIDTH == 64) begin : g_macro
      fakeram_256x64 u_macro (
          .clk    (clk),
          .ce_in  (enable),
          .we_in  (write_enable),
          .addr_in(address),
          .wd_in  (write_data),
          .rd_out (read_data)
      );
    end else if (DEPTH == 64 && WIDTH == 28) begin : g_macro_64x28
      fakeram7_64x28 u_macro (
          .clk    (clk),
          .ce_in  (enable),
          .we_in  (write_enable),
          .addr_in(address),
          .wd_in  (write_data),
          .rd_out (read_data)
      );
    end else begin : g_unsupported
      ooe_ram_1p_no_macro_for_this_size u_missing ();
    end
  endgenerate
`else
  // SIMULATION MODEL
  // The read register keeps its value through write and idle cycles, as the
  // macro's output latch does.
  reg [WIDTH-1:0] memory   [0:DEPTH-1];
  reg [WIDTH-1:0] read_reg;

  always @(posedge clk) begin
    if (enable) begin
      if (write_enable) begin
        memory[address] <= write_data;
      end else begin
        read_reg <= memory[address];
      end
    end
  end

  assign read_data = read_reg;
`endif

endmodule
