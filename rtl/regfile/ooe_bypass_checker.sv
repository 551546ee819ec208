// Issue gating of the register reads, operand registers and bypass.
`include "ooe_defs.vh"

module ooe_bypass_checker (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire                                  flush_valid,
    input wire [            `OOE_NUM_PORTS-1:0] issue_valid,
    input wire [            `OOE_NUM_PORTS-1:0] issue_issued,
    input wire [            `OOE_NUM_PORTS-1:0] issue_src1_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The bit of the load port is tied low, because that port has no second read.
    input wire [            `OOE_NUM_PORTS-1:0] issue_src2_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [          `OOE_NUM_RF_READ-1:0] rf_read_en,
    input wire [            `OOE_NUM_PORTS-1:0] ex_valid,
    input wire [            `OOE_NUM_PORTS-1:0] ex_issued,
    input wire [  `OOE_NUM_PORTS*`OOE_XLEN-1:0] operand1,
    input wire [  `OOE_NUM_PORTS*`OOE_XLEN-1:0] operand2,
    input wire [  `OOE_NUM_PORTS*`OOE_XLEN-1:0] ex_src1,
    input wire [  `OOE_NUM_PORTS*`OOE_XLEN-1:0] ex_src2,
    input wire [ `OOE_NUM_PORTS*`OOE_MOP_W-1:0] ex_mop,
    input wire [`OOE_NUM_PORTS*`OOE_NUM_WB-1:0] read_select1,
    input wire [`OOE_NUM_PORTS*`OOE_NUM_WB-1:0] read_select2,
    input wire [`OOE_NUM_PORTS*`OOE_NUM_WB-1:0] ex_select1,
    input wire [`OOE_NUM_PORTS*`OOE_NUM_WB-1:0] ex_select2
);

  localparam int BUSES = `OOE_NUM_WB;

  genvar port;
  generate
    for (port = 0; port < `OOE_NUM_PORTS; port = port + 1) begin : g_port
      // the load port has no second read port, so the ports after it shift down
      localparam int READ1 = (port <= `OOE_PORT_LOAD) ? 2 * port : 2 * port - 1;
      localparam bit HAS_SRC2 = (port != `OOE_PORT_LOAD);

      // ISSUE VALIDS
      a_live_issued :
      assert property (@(posedge clk) disable iff (!rst_n) issue_valid[port] |-> issue_issued[port])
      else $error("issue valid on port %0d without a registered issue", port);

      // REGISTER-FILE READS
      a_read1_issue :
      assert property (@(posedge clk) disable iff (!rst_n)
          rf_read_en[READ1] |-> issue_valid[port] && issue_src1_valid[port])
      else $error("register-file read %0d enabled without a valid issue on port %0d", READ1, port);

      if (HAS_SRC2) begin : g_src2
        a_read2_issue :
        assert property (@(posedge clk) disable iff (!rst_n)
            rf_read_en[READ1+1] |-> issue_valid[port] && issue_src2_valid[port])
        else
          $error(
              "register-file read %0d enabled without a valid issue on port %0d", READ1 + 1, port
          );
      end

      // BYPASS SELECTS
      a_read_select1_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          !issue_issued[port] |-> read_select1[port*BUSES+:BUSES] == '0)
      else $error("register-read bypass 1 of port %0d matched a result bus without an issue", port);

      a_read_select2_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          !issue_issued[port] |-> read_select2[port*BUSES+:BUSES] == '0)
      else $error("register-read bypass 2 of port %0d matched a result bus without an issue", port);

      a_ex_select1_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          !ex_issued[port] |-> ex_select1[port*BUSES+:BUSES] == '0)
      else $error("execute bypass 1 of port %0d matched a result bus without an issue", port);

      a_ex_select2_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          !ex_issued[port] |-> ex_select2[port*BUSES+:BUSES] == '0)
      else $error("execute bypass 2 of port %0d matched a result bus without an issue", port);

      // An idle port keeps its execute operands from one cycle to the next.
      a_ex_src1_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          !issue_valid[port] && !ex_issued[port] |=> $stable(
          ex_src1[port*`OOE_XLEN+:`OOE_XLEN]
      ))
      else $error("execute operand 1 of idle port %0d changed", port);

      a_ex_src2_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          !issue_valid[port] && !ex_issued[port] |=> $stable(
          ex_src2[port*`OOE_XLEN+:`OOE_XLEN]
      ))
      else $error("execute operand 2 of idle port %0d changed", port);

      // EXECUTE BYPASS
      a_ex_bypass1_idle :
      assert property (@(posedge clk) disable iff (!rst_n) !ex_issued[port] |->
          ex_src1[port*`OOE_XLEN+:`OOE_XLEN] == operand1[port*`OOE_XLEN+:`OOE_XLEN])
      else $error("execute bypass 1 of port %0d selected a result bus without an issue", port);

      a_ex_bypass2_idle :
      assert property (@(posedge clk) disable iff (!rst_n) !ex_issued[port] |->
          ex_src2[port*`OOE_XLEN+:`OOE_XLEN] == operand2[port*`OOE_XLEN+:`OOE_XLEN])
      else $error("execute bypass 2 of port %0d selected a result bus without an issue", port);

      // OPERAND AND PACKET REGISTERS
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
    .issue_issued(issue_issued),
    .issue_src1_valid({
      issue_mop[6*`OOE_MOP_W+`OOE_MOP_SRC1_VALID],
      issue_mop[5*`OOE_MOP_W+`OOE_MOP_SRC1_VALID],
      issue_mop[4*`OOE_MOP_W+`OOE_MOP_SRC1_VALID],
      issue_mop[3*`OOE_MOP_W+`OOE_MOP_SRC1_VALID],
      issue_mop[2*`OOE_MOP_W+`OOE_MOP_SRC1_VALID],
      issue_mop[1*`OOE_MOP_W+`OOE_MOP_SRC1_VALID],
      issue_mop[0*`OOE_MOP_W+`OOE_MOP_SRC1_VALID]
    }),
    .issue_src2_valid({
      issue_mop[6*`OOE_MOP_W+`OOE_MOP_SRC2_VALID],
      1'b0,
      issue_mop[4*`OOE_MOP_W+`OOE_MOP_SRC2_VALID],
      issue_mop[3*`OOE_MOP_W+`OOE_MOP_SRC2_VALID],
      issue_mop[2*`OOE_MOP_W+`OOE_MOP_SRC2_VALID],
      issue_mop[1*`OOE_MOP_W+`OOE_MOP_SRC2_VALID],
      issue_mop[0*`OOE_MOP_W+`OOE_MOP_SRC2_VALID]
    }),
    .rf_read_en(rf_read_en),
    .ex_valid(ex_valid),
    .ex_issued(ex_issued),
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
    .ex_src1(ex_src1),
    .ex_src2(ex_src2),
    .ex_mop(ex_mop),
    .read_select1({
      g_port[6].rr_select1,
      g_port[5].rr_select1,
      g_port[4].rr_select1,
      g_port[3].rr_select1,
      g_port[2].rr_select1,
      g_port[1].rr_select1,
      g_port[0].rr_select1
    }),
    .read_select2({
      g_port[6].g_src2.rr_select2,
      {`OOE_NUM_WB{1'b0}},
      g_port[4].g_src2.rr_select2,
      g_port[3].g_src2.rr_select2,
      g_port[2].g_src2.rr_select2,
      g_port[1].g_src2.rr_select2,
      g_port[0].g_src2.rr_select2
    }),
    .ex_select1({
      g_port[6].ex_select1,
      g_port[5].ex_select1,
      g_port[4].ex_select1,
      g_port[3].ex_select1,
      g_port[2].ex_select1,
      g_port[1].ex_select1,
      g_port[0].ex_select1
    }),
    .ex_select2({
      g_port[6].g_src2.ex_select2,
      {`OOE_NUM_WB{1'b0}},
      g_port[4].g_src2.ex_select2,
      g_port[3].g_src2.ex_select2,
      g_port[2].g_src2.ex_select2,
      g_port[1].g_src2.ex_select2,
      g_port[0].g_src2.ex_select2
    })
);
