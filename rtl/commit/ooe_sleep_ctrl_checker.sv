// Bound assertions for the WFI sleep control.
module ooe_sleep_ctrl_checker (
    input logic clk,
    input logic rst_n,
    input logic sleep_request,
    input logic flush_valid,
    input logic dcache_idle,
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

  // The engine flops hold still in sleep, so these are the state left by the
  // last engine edge. An idle data cache there has no AXI transfer presented
  // or outstanding, which the data-cache checker asserts.
  a_idle_in_sleep :
  assert property (@(posedge clk) disable iff (!rst_n) sleep |-> dcache_idle && !flush_valid);

endmodule

bind ooe_sleep_ctrl ooe_sleep_ctrl_checker u_sleep_ctrl_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .sleep_request      (sleep_request),
    .flush_valid        (flush_valid),
    .dcache_idle        (dcache_idle),
    .engine_clock_enable(engine_clock_enable),
    .sleep              (sleep)
);
