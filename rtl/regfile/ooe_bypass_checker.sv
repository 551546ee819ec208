// Operand registers of the bypass load only on a valid issue.
`include "ooe_defs.vh"

module ooe_bypass_checker (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire                                 flush_valid,
    input wire [           `OOE_NUM_PORTS-1:0] issue_valid,
    input wire [           `OOE_NUM_PORTS-1:0] ex_valid,
    input wire [ `OOE_NUM_PORTS*`OOE_XLEN-1:0] operand1,
    input wire [ `OOE_NUM_PORTS*`OOE_XLEN-1:0] operand2,
    input wire [`OOE_NUM_PORTS*`OOE_MOP_W-1:0] ex_mop
);

  genvar port;
  generate
    for (port = 0; port < `OOE_NUM_PORTS; port = port + 1) begin : g_port
      a_operand1_hold :
      assert property (@(posedge clk) disable iff (!rst_n) !issue_valid[port] |=> $stable(
          operand1[port*`OOE_XLEN+:`OOE_XLEN]
      ))
      else $error("operand register 1 of port %0d loaded without an issue", port);

      a_operand2_hold :
      assert property (@(posedge clk) disable iff (!rst_n) !issue_valid[port] |=> $stable(
          operand2[port*`OOE_XLEN+:`OOE_XLEN]
      ))
      else $error("operand register 2 of port %0d loaded without an issue", port);

      a_packet_hold :
      assert property (@(posedge clk) disable iff (!rst_n) !issue_valid[port] |=> $stable(
          ex_mop[port*`OOE_MOP_W+:`OOE_MOP_W]
      ))
      else $error("execute packet of port %0d loaded without an issue", port);
    end
  endgenerate

  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) flush_valid |-> (ex_valid == '0))
  else $error("execute stage valid during a flush");

endmodule

bind ooe_bypass ooe_bypass_checker u_bypass_checker (
    .clk(clk),
    .rst_n(rst_n),
    .flush_valid(flush_valid),
    .issue_valid(issue_valid),
    .ex_valid(ex_valid),
    .operand1({
      g_port[6].operand1_reg,
      g_port[5].operand1_reg,
      g_port[4].operand1_reg,
      g_port[3].operand1_reg,
      g_port[2].operand1_reg,
      g_port[1].operand1_reg,
      g_port[0].operand1_reg
    }),
    .operand2({
      g_port[6].g_src2.operand2_reg,
      64'd0,
      g_port[4].g_src2.operand2_reg,
      g_port[3].g_src2.operand2_reg,
      g_port[2].g_src2.operand2_reg,
      g_port[1].g_src2.operand2_reg,
      g_port[0].g_src2.operand2_reg
    }),
    .ex_mop(ex_mop)
);
