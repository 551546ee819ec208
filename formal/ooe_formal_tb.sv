// Random-stimulus testbench that runs one formal wrapper in simulation.
`timescale 1ns / 1ps

module ooe_formal_tb;

  reg clk = 1'b0;

  always #5 clk = ~clk;

  `FORMAL_TOP u_wrapper (.clk(clk));

  initial begin
    if ($test$plusargs("dump")) begin
      $dumpfile("wave.vcd");
      $dumpvars(0, ooe_formal_tb);
    end
    repeat (`FORMAL_CYCLES) @(posedge clk);
    $display("PASS %0d cycles", `FORMAL_CYCLES);
    $finish;
  end

endmodule
