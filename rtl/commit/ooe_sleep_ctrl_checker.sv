// Bound assertions for the WFI sleep control.
module ooe_sleep_ctrl_checker (
    input logic clk,
    input logic rst_n,
    input logic sleep_request,
    input logic engine_clock_enable,
    input logic sleep
);

  a_enable_in_reset :
  assert property (@(posedge clk) !rst_n |-> engine_clock_enable);

  a_no_sleep_in_reset :
  assert property (@(posedge clk) !rst_n |-> !sleep);

  a_sleep_gates_clock :
  assert property (@(posedge clk) sleep |-> !engine_clock_enable);

  a_sleep_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) sleep |-> $past(sleep_request));

endmodule

bind ooe_sleep_ctrl ooe_sleep_ctrl_checker u_sleep_ctrl_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .sleep_request      (sleep_request),
    .engine_clock_enable(engine_clock_enable),
    .sleep              (sleep)
);
