`include "ooe_defs.vh"

module ooe_cover_bypass (
    input logic clk,
    input logic rst_n,
    input logic [`OOE_NUM_PORTS-1:0] issue_valid,
    input logic [`OOE_NUM_PORTS-1:0] issue_src1_valid,
    input logic [`OOE_NUM_PORTS-1:0] ex_issued,
    input logic [`OOE_NUM_PORTS-1:0] ex_bus1_match  // a result bus carries the packet's source 1
);

  bypass_read_held_with_source :
  cover property (@(posedge clk) disable iff (!rst_n) (~issue_valid & issue_src1_valid) != '0);

  bypass_result_past_idle_port :
  cover property (@(posedge clk) disable iff (!rst_n) (~ex_issued & ex_bus1_match) != '0);

endmodule

bind ooe_bypass ooe_cover_bypass u_cover_bypass (
    .clk(clk),
    .rst_n(rst_n),
    .issue_valid(issue_valid),
    .issue_src1_valid({
      g_port[6].rr_src1_valid,
      g_port[5].rr_src1_valid,
      g_port[4].rr_src1_valid,
      g_port[3].rr_src1_valid,
      g_port[2].rr_src1_valid,
      g_port[1].rr_src1_valid,
      g_port[0].rr_src1_valid
    }),
    .ex_issued(ex_issued),
    .ex_bus1_match({
      g_port[6].ex_src1_valid && g_port[6].ex_bus1[`OOE_XLEN],
      g_port[5].ex_src1_valid && g_port[5].ex_bus1[`OOE_XLEN],
      g_port[4].ex_src1_valid && g_port[4].ex_bus1[`OOE_XLEN],
      g_port[3].ex_src1_valid && g_port[3].ex_bus1[`OOE_XLEN],
      g_port[2].ex_src1_valid && g_port[2].ex_bus1[`OOE_XLEN],
      g_port[1].ex_src1_valid && g_port[1].ex_bus1[`OOE_XLEN],
      g_port[0].ex_src1_valid && g_port[0].ex_bus1[`OOE_XLEN]
    })
);
