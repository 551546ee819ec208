`include "ooe_defs.vh"

module ooe_tb_irq (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        sleep,
    output logic        irq_external,
    output logic        irq_timer,
    output logic        irq_software,
    output logic [63:0] mtime
);
  import ooe_tb_pkg::*;

  // MODES
  int unsigned random_interval;  // mean cycles between random interrupts, 0 for none
  int unsigned time_divider;
  logic [2:0]  reset_levels;  // lines held through reset, in the mailbox bit order
  logic [2:0]  sleep_levels;  // lines raised after each rise of sleep
  int unsigned sleep_delay_min;
  int unsigned sleep_delay_max;

  initial begin
    if (!$value$plusargs("irq_random=%d", random_interval)) random_interval = 0;
    if (!$value$plusargs("mtime_div=%d", time_divider)) time_divider = 4;
    if (!$value$plusargs("irq_at_reset=%d", reset_levels)) reset_levels = '0;
    if (!$value$plusargs("irq_on_sleep=%d", sleep_levels)) sleep_levels = '0;
    if (!$value$plusargs("irq_on_sleep_min=%d", sleep_delay_min)) sleep_delay_min = 2;
    if (!$value$plusargs("irq_on_sleep_max=%d", sleep_delay_max)) sleep_delay_max = 12;
    if (sleep_delay_min < 1 || sleep_delay_max < sleep_delay_min)
      tb_error($sformatf("+irq_on_sleep delays %0d to %0d: the least is 1 and the range may not be empty",
                         sleep_delay_min, sleep_delay_max));
  end

  // STATE
  logic [2:0]  levels;  // MEIP, MTIP, MSIP set through the mailbox
  logic [2:0]  random_levels;
  logic [2:0]  pending_levels;
  longint      pending_delay;
  logic [63:0] mtimecmp;
  int unsigned divider_count;
  logic [2:0]  lines_reg;
  longint      quiet_cycles;  // since the last mailbox store
  bit          sleep_last;
  longint      sleep_wait;  // cycles until sleep_levels rise, -1 for none

  localparam longint RANDOM_HOLDOFF = 200;

  assign irq_software = lines_reg[0];
  assign irq_timer = lines_reg[1];
  assign irq_external = lines_reg[2];

  // The trace monitor calls this for every retired 8-byte store to the
  // mailbox, in program order. Writing the level word replaces the mailbox
  // levels and clears the random ones, so the standard handler can
  // acknowledge either.
  function automatic void mailbox_store(logic [63:0] addr, logic [63:0] data);
    if (addr == MAILBOX_ADDR) begin
      quiet_cycles = 0;
      pending_levels = data[2:0];
      pending_delay = longint'(data[31:16]);
      random_levels = '0;
      if (data[31:16] == 0) begin
        levels = data[2:0];
        pending_delay = -1;
      end
    end
    if (addr == MTIMECMP_ADDR) mtimecmp = data;
  endfunction

  always @(posedge clk) begin
    logic [2:0] lines;
    if (!rst_n) begin
      levels = reset_levels;
      random_levels = '0;
      pending_delay = -1;
      mtimecmp = '1;
      quiet_cycles = 0;
      sleep_last = 0;
      sleep_wait = -1;
      mtime <= '0;
      divider_count = 0;
    end else begin
      divider_count++;
      if (divider_count >= time_divider) begin
        divider_count = 0;
        mtime <= mtime + 1;
      end

      if (pending_delay == 0) begin
        levels = pending_levels;
        pending_delay = -1;
      end else if (pending_delay > 0) begin
        pending_delay--;
      end

      // The wait starts at the edge after the one that drove sleep high and
      // ends at the edge before the engine sees the line, so it is d less 2.
      if (sleep_wait == 0) begin
        levels = levels | sleep_levels;
        sleep_wait = -1;
      end else if (sleep_wait > 0) begin
        sleep_wait--;
      end
      if (sleep_levels != 0 && sleep && !sleep_last) begin
        sleep_wait = longint'(sleep_delay_min + ($urandom % (sleep_delay_max - sleep_delay_min + 1))) - 2;
        if (sleep_wait < 0) begin
          levels = levels | sleep_levels;
          sleep_wait = -1;
        end
      end
      sleep_last = sleep;

      // Raise a random line only while none is pending and the handler has had
      // time to see its mailbox store take effect. A line raised inside the
      // handler's wait for mip to drop would never be acknowledged.
      quiet_cycles++;
      if (random_interval != 0 && random_levels == 0 && quiet_cycles > RANDOM_HOLDOFF &&
          ($urandom % random_interval) == 0)
        random_levels[$urandom % 3] = 1;
    end

    // +irq_at_reset holds its lines high through reset, so that they are
    // pending in the first cycle after it.
    lines = rst_n ? (levels | random_levels | {1'b0, mtime >= mtimecmp, 1'b0}) : levels;
    for (int i = 0; i < 3; i++) if (lines[i] && !lines_reg[i]) irq_rise_cycle[i] = tb_cycle;
    lines_reg <= lines;
    irq_lines = lines_reg;
    irq_mtime = mtime;
  end

endmodule
