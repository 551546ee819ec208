// Disabled register-file read ports stay at word 0.
`include "ooe_defs.vh"

module ooe_regfile_checker (
    input wire                                   clk,
    input wire [          `OOE_NUM_RF_PORTS-1:0] read_en,
    input wire [`OOE_NUM_RF_PORTS*`OOE_XLEN-1:0] read_data
);

  // The array has no reset, so the checks run from the first clock.
  genvar port;
  generate
    for (port = 0; port < `OOE_NUM_RF_PORTS; port = port + 1) begin : g_port
      a_read_idle :
      assert property (@(posedge clk) !read_en[port] |-> read_data[port*`OOE_XLEN+:`OOE_XLEN] == '0)
      else $error("register-file read port %0d returns data while disabled", port);
    end
  endgenerate

endmodule

bind ooe_regfile ooe_regfile_checker u_regfile_checker (
    .clk      (clk),
    .read_en  (read_en),
    .read_data(read_data)
);
