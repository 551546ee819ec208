// Clock-gate wrapper, a latch-based integrated clock gate.
module ooe_clock_gate (
    input  wire clk,
    input  wire enable,
    input  wire test_enable,
    output wire gated_clk
);

`ifdef OOE_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (enable),
      .SE  (test_enable),
      .GCLK(gated_clk)
  );
`else
  // BEHAVIOURAL MODEL
  reg enable_latch;

  // The enable is captured while the clock is low, so a change at the rising
  // edge cannot clip the high phase.
  /* verilator lint_off LATCH */
  always @(*) begin
    if (!clk) begin
      enable_latch = enable | test_enable;
    end
  end
  /* verilator lint_on LATCH */

  assign gated_clk = clk & enable_latch;
`endif

endmodule
