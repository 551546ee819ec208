// Invariants of the speculation governor, bound into every instance.
`include "ooe_defs.vh"

module ooe_governor_checker #(
    parameter INT_IQ_DEPTH  = 24,
    parameter MEM_IQ_DEPTH  = 20,
    parameter WINDOW_ISSUES = 1024
) (
    input wire                             clk,
    input wire                             rst_n,
    // the checker reads the disable bits and the reserve field only
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                      7:0] spec_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [           `OOE_WIDTH-1:0] lookup_valid,
    input wire [           `OOE_WIDTH-1:0] hit_predict,
    input wire [           `OOE_WIDTH-1:0] addr_allow,
    input wire [           `OOE_WIDTH-1:0] fill_allow,
    input wire                             addr_train_valid,
    input wire                             addr_train_correct,
    input wire [                      1:0] addr_train_new,
    input wire [                      1:0] level_reg,
    input wire [$clog2(WINDOW_ISSUES)+1:0] issue_total_reg,
    input wire [                      5:0] iq0_reserve_cap,
    input wire [                      5:0] iq1_reserve_cap,
    input wire [                      5:0] mq_reserve_cap
);

  localparam integer INT_DEPTH_COUNT = INT_IQ_DEPTH;
  localparam integer MEM_DEPTH_COUNT = MEM_IQ_DEPTH;
  localparam [5:0] INT_DEPTH = INT_DEPTH_COUNT[5:0];
  localparam [5:0] MEM_DEPTH = MEM_DEPTH_COUNT[5:0];

  wire [5:0] reserve_field = {2'b00, spec_ctl[`OOE_SPECCTL_RESERVE_MSB:`OOE_SPECCTL_RESERVE_LSB]};
  wire [5:0] reserve = (reserve_field == 6'd0) ? 6'd1 : reserve_field;  // a RESERVE of 0 keeps one row

  // THROTTLE
  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) level_reg != 2'd3)
  else $error("throttle level out of range");

  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (level_reg == $past(
      level_reg
  )) || (level_reg == $past(
      level_reg
  ) + 2'd1) || (level_reg == $past(
      level_reg
  ) - 2'd1))
  else $error("throttle level moved by more than one step");

  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(issue_total_reg) < WINDOW_ISSUES)
  else $error("issue counter holds a closed window");

  // LOOKUP ANSWERS
  a_answers_need_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (((hit_predict | addr_allow) & ~$past(
      lookup_valid
  )) == '0))
  else $error("answer for a slot that did not look up");

  a_hit_disable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      spec_ctl[`OOE_SPECCTL_NO_HIT_SPEC]
  ) |-> hit_predict == '0)
  else $error("hit speculation allowed while disabled");

  a_addr_disable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      spec_ctl[`OOE_SPECCTL_NO_ADDR_PRED]
  ) |-> addr_allow == '0)
  else $error("address prediction allowed while disabled");

  // Full confidence is above every threshold, so a fill is allowed only with the prediction.
  a_fill_needs_allow :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_allow & ~addr_allow) == '0)
  else $error("fill allowed for a slot whose prediction is not allowed");

  // ADDRESS TRAINING
  a_wrong_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      addr_train_valid && !addr_train_correct |-> addr_train_new == 2'd0)
  else $error("a wrong prediction leaves its pc with confidence");

  a_hit_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && ($past(
      level_reg
  ) == 2'd2) |-> hit_predict == '0)
  else $error("hit speculation allowed at the stopping level");

  // ROW RESERVE
  a_caps :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (iq0_reserve_cap == INT_DEPTH - $past(
      reserve
  )) && (iq1_reserve_cap == INT_DEPTH - $past(
      reserve
  )) && (mq_reserve_cap == MEM_DEPTH - $past(
      reserve
  )))
  else $error("reserve cap does not follow mspecctl.RESERVE");

  a_caps_positive :
  assert property (@(posedge clk) disable iff (!rst_n)
      (iq0_reserve_cap != '0) && (iq1_reserve_cap != '0) && (mq_reserve_cap != '0))
  else $error("reserve cap of zero rows");

endmodule

bind ooe_governor ooe_governor_checker #(
    .INT_IQ_DEPTH (INT_IQ_DEPTH),
    .MEM_IQ_DEPTH (MEM_IQ_DEPTH),
    .WINDOW_ISSUES(WINDOW_ISSUES)
) u_governor_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .spec_ctl       (spec_ctl),
    .lookup_valid   (lookup_valid),
    .hit_predict    (hit_predict),
    .addr_allow     (addr_allow),
    .fill_allow     (fill_allow),
    .addr_train_valid  (addr_train_valid),
    .addr_train_correct(addr_train_correct),
    .addr_train_new    (addr_train_new),
    .level_reg      (level_reg),
    .issue_total_reg(issue_total_reg),
    .iq0_reserve_cap(iq0_reserve_cap),
    .iq1_reserve_cap(iq1_reserve_cap),
    .mq_reserve_cap (mq_reserve_cap)
);
