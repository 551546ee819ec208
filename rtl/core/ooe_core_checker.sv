// Bound assertions of the engine top: squashed result buses and the issue count.
`include "ooe_defs.vh"

module ooe_core_checker #(
    parameter int SELECT_ROWS = 68
) (
    input wire clk,
    input wire rst_n,

    // RESULT BUSES, forwarding valids and qualified valids
    input wire [`OOE_NUM_WB-1:0] wb_forward,
    input wire [`OOE_NUM_WB-1:0] wb_valid,

    // CONSUMERS, register read and execute
    input wire [            `OOE_NUM_PORTS-1:0] issue_valid,
    input wire [            `OOE_NUM_PORTS-1:0] ex_valid,
    input wire [`OOE_NUM_PORTS*`OOE_NUM_WB-1:0] read_select,
    input wire [`OOE_NUM_PORTS*`OOE_NUM_WB-1:0] ex_select,

    // ISSUE COUNT, selected rows of the three queues and issued ports
    input wire [      SELECT_ROWS-1:0] select_rows,
    input wire [`OOE_NUM_PORTS-1:0] issue_issued
);

  localparam int BUSES = `OOE_NUM_WB;

  // The bypass matches every bus on its valid from before the cycle's kill,
  // flush and misspeculate. A result that dies in that cycle may be picked up
  // only by an op that dies with it.
  wire [BUSES-1:0] squashed = wb_forward & ~wb_valid;

  genvar port;
  generate
    for (port = 0; port < `OOE_NUM_PORTS; port = port + 1) begin : g_port
      a_read_squashed_dies :
      assert property (@(posedge clk) disable iff (!rst_n)
          (read_select[port*BUSES+:BUSES] & squashed) != '0 |-> !issue_valid[port])
      else $error("port %0d read a squashed result bus and its issue lives on", port);

      a_ex_squashed_dies :
      assert property (@(posedge clk) disable iff (!rst_n)
          (ex_select[port*BUSES+:BUSES] & squashed) != '0 |-> !ex_valid[port])
      else $error("port %0d took a squashed result bus in execute and lives on", port);
    end
  endgenerate

  a_write_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n) (wb_valid & ~wb_forward) == '0)
  else $error("result bus written without its forwarding valid");

  // The issue counter counts issued ports in place of the rows selected a
  // cycle earlier, which holds while every row is bound to one port.
  a_issued_follow_selects :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> $countones(issue_issued) == $past($countones(select_rows)))
  else $error("issued ports differ from the rows selected the cycle before");

endmodule

bind ooe_core ooe_core_checker #(
    .SELECT_ROWS(2 * INT_IQ_DEPTH + MEM_IQ_DEPTH)
) u_core_checker (
    .clk(gclk),
    .rst_n(rst_n),
    .wb_forward(u_bypass.wb_forward),
    .wb_valid(wb_valid),
    .issue_valid(issue_valid),
    .ex_valid(ex_valid),
    .read_select({
      u_bypass.g_port[6].rr_select1 | u_bypass.g_port[6].g_src2.rr_select2,
      u_bypass.g_port[5].rr_select1,
      u_bypass.g_port[4].rr_select1 | u_bypass.g_port[4].g_src2.rr_select2,
      u_bypass.g_port[3].rr_select1 | u_bypass.g_port[3].g_src2.rr_select2,
      u_bypass.g_port[2].rr_select1 | u_bypass.g_port[2].g_src2.rr_select2,
      u_bypass.g_port[1].rr_select1 | u_bypass.g_port[1].g_src2.rr_select2,
      u_bypass.g_port[0].rr_select1 | u_bypass.g_port[0].g_src2.rr_select2
    }),
    .ex_select({
      u_bypass.g_port[6].ex_select1 | u_bypass.g_port[6].g_src2.ex_select2,
      u_bypass.g_port[5].ex_select1,
      u_bypass.g_port[4].ex_select1 | u_bypass.g_port[4].g_src2.ex_select2,
      u_bypass.g_port[3].ex_select1 | u_bypass.g_port[3].g_src2.ex_select2,
      u_bypass.g_port[2].ex_select1 | u_bypass.g_port[2].g_src2.ex_select2,
      u_bypass.g_port[1].ex_select1 | u_bypass.g_port[1].g_src2.ex_select2,
      u_bypass.g_port[0].ex_select1 | u_bypass.g_port[0].g_src2.ex_select2
    }),
    .select_rows({mq_select_rows, iq1_select_rows, iq0_select_rows}),
    .issue_issued(issue_issued)
);
