// Engine clock enable for WFI sleep, on the free-running clock.
`include "ooe_defs.vh"

module ooe_sleep_ctrl (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        sleep_request,
    input  wire        flush_valid,
    input  wire        dcache_idle,
    input  wire [16:0] wake_mask,
    input  wire        irq_external,
    input  wire        irq_timer,
    input  wire        irq_software,
    input  wire        bus_error_pending,
    output wire        engine_clock_enable,
    output wire        sleep
);

  // WAKE SOURCES
  reg  [16:0] pending_vector;
  wire        wake_pending;

  always @(*) begin
    pending_vector                     = 17'd0;
    pending_vector[`OOE_IRQ_MSI]       = irq_software;
    pending_vector[`OOE_IRQ_MTI]       = irq_timer;
    pending_vector[`OOE_IRQ_MEI]       = irq_external;
    pending_vector[`OOE_IRQ_BUS_ERROR] = bus_error_pending;
  end

  assign wake_pending = |(pending_vector & wake_mask);

  // SLEEP STATE
  reg sleep_reg;
  reg sleep_next;

  // Sleep is taken only in a cycle in which the data cache is idle, and never
  // in the cycle of the WFI flush, because a lead fill sent before the flush
  // can still enter the cache then. Once asleep, the engine flops hold both
  // conditions.
  always @(*) begin
    sleep_next = sleep_request & ~flush_valid & dcache_idle & ~wake_pending;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sleep_reg <= 1'b0;
    end else begin
      sleep_reg <= sleep_next;
    end
  end

  // Reset must reach every engine flop even when WFI had stopped the clock,
  // so the enable is forced on by rst_n directly.
  assign engine_clock_enable = ~rst_n | ~sleep_reg;
  assign sleep               = rst_n & sleep_reg;

endmodule
