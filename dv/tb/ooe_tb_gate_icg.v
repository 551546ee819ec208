// Model of the ASAP7 integrated clock gate for the Verilator run.

// The Liberty view gives the cell no function that Yosys reads, so the cell
// models written from it leave this cell out, and the Icarus run uses the
// platform's own model instead.
module ICGx1_ASAP7_75t_R (
    input  wire CLK,
    input  wire ENA,
    input  wire SE,
    output wire GCLK
);

  reg enable_latch;

  // the cell model is a latch by design
  /* verilator lint_off LATCH */
  always @(*) begin
    if (!CLK) begin
      enable_latch = ENA | SE;
    end
  end
  /* verilator lint_on LATCH */

  assign GCLK = CLK & enable_latch;

endmodule
