// Invariants of the register scoreboard.
`include "ooe_defs.vh"

module ooe_scoreboard_checker (
    input wire                        clk,
    input wire                        rst_n,
    input wire [  `OOE_NUM_PREGS-1:0] preg_ready,
    input wire [  `OOE_NUM_PREGS-1:0] written_reg,
    input wire [2*`OOE_NUM_PREGS-1:0] count_reg
);

  localparam PREGS = `OOE_NUM_PREGS;

  function automatic bit counts_legal(input bit [2*PREGS-1:0] counts, input bit [PREGS-1:0] ready);
    for (int preg = 0; preg < PREGS; preg++) begin
      if (counts[2*preg+:2] == 2'd3) return 1'b0;
      if (counts[2*preg+:2] != 2'd0 && ready[preg]) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_zero_ready :
  assert property (@(posedge clk) disable iff (!rst_n) preg_ready[0])
  else $error("physical register 0 not ready");

  // no speculative wakeup in this build, so every ready value is final
  a_ready_written :
  assert property (@(posedge clk) disable iff (!rst_n) preg_ready == written_reg)
  else $error("ready and written state differ");

  a_counters :
  assert property (@(posedge clk) disable iff (!rst_n) counts_legal(count_reg, preg_ready))
  else $error("latency counter running on a ready register, or out of range");

endmodule

bind ooe_scoreboard ooe_scoreboard_checker u_scoreboard_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .preg_ready (preg_ready),
    .written_reg(written_reg),
    .count_reg  (count_reg)
);
