`include "ooe_defs.vh"

module ooe_cover_bypass (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [           `OOE_NUM_PORTS-1:0] issue_valid,
    input logic [           `OOE_NUM_PORTS-1:0] issue_issued,
    input logic [`OOE_NUM_PORTS*`OOE_MOP_W-1:0] issue_mop,
    input logic [           `OOE_NUM_PORTS-1:0] ex_issued,
    input logic [`OOE_NUM_PORTS*`OOE_MOP_W-1:0] ex_mop,
    input logic [              `OOE_NUM_WB-1:0] wb_forward,
    input logic [  `OOE_NUM_WB*`OOE_PREG_W-1:0] wb_preg
);

  localparam int MOP_W = `OOE_MOP_W;
  localparam int PREG_W = `OOE_PREG_W;

  // a result bus carries source 1 of the packet that a stage holds, gate aside
  logic [`OOE_NUM_PORTS-1:0] issue_src1_valid;
  logic [`OOE_NUM_PORTS-1:0] read_bus1_match;
  logic [`OOE_NUM_PORTS-1:0] ex_bus1_match;

  always_comb begin
    for (int port = 0; port < `OOE_NUM_PORTS; port++) begin
      issue_src1_valid[port] = issue_mop[port*MOP_W+`OOE_MOP_SRC1_VALID];
      read_bus1_match[port] = 1'b0;
      ex_bus1_match[port] = 1'b0;
      for (int bus = 0; bus < `OOE_NUM_WB; bus++) begin
        read_bus1_match[port] |= wb_forward[bus] &&
            issue_mop[port*MOP_W+`OOE_MOP_SRC1_VALID] &&
            wb_preg[bus*PREG_W+:PREG_W] == issue_mop[port*MOP_W+`OOE_MOP_SRC1_LSB+:PREG_W];
        ex_bus1_match[port] |= wb_forward[bus] &&
            ex_mop[port*MOP_W+`OOE_MOP_SRC1_VALID] &&
            wb_preg[bus*PREG_W+:PREG_W] == ex_mop[port*MOP_W+`OOE_MOP_SRC1_LSB+:PREG_W];
      end
    end
  end

  bypass_read_held_with_source :
  cover property (@(posedge clk) disable iff (!rst_n) (~issue_valid & issue_src1_valid) != '0);

  bypass_read_result_past_idle_port :
  cover property (@(posedge clk) disable iff (!rst_n) (~issue_issued & read_bus1_match) != '0);

  bypass_result_past_idle_port :
  cover property (@(posedge clk) disable iff (!rst_n) (~ex_issued & ex_bus1_match) != '0);

endmodule

bind ooe_bypass ooe_cover_bypass u_cover_bypass (
    .clk(clk),
    .rst_n(rst_n),
    .issue_valid(issue_valid),
    .issue_issued(issue_issued),
    .issue_mop(issue_mop),
    .ex_issued(ex_issued),
    .ex_mop(ex_mop),
    .wb_forward(wb_forward),
    .wb_preg(wb_preg)
);
