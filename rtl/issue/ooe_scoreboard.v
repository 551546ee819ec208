// Physical-register readiness with latency counters for speculative wakeup.
`include "ooe_defs.vh"

module ooe_scoreboard (
    input wire clk,
    input wire rst_n,
    input wire flush_valid,

    // ALLOCATION, rename stage
    input wire [            `OOE_WIDTH-1:0] alloc_valid,
    input wire [`OOE_WIDTH*`OOE_PREG_W-1:0] alloc_preg,

    // SELECT per issue port, select cycle
    input wire [            `OOE_NUM_PORTS-1:0] select_valid,
    input wire [`OOE_NUM_PORTS*`OOE_PREG_W-1:0] select_preg,
    input wire [            `OOE_NUM_PORTS-1:0] select_own_valid,  // tag-owning load
    input wire [            `OOE_NUM_PORTS-1:0] select_predicted,  // predicted load

    // DATA ANNOUNCEMENTS, load-store unit and divider
    input wire                   load_announce_valid,
    input wire [`OOE_PREG_W-1:0] load_announce_preg,
    input wire                   div_announce_valid,
    input wire [`OOE_PREG_W-1:0] div_announce_preg,

    // VIQ, columns whose producer was invalidated or failed its check
    input wire [`OOE_NUM_PREGS-1:0] unavailable_pregs,

    output wire [`OOE_NUM_PREGS-1:0] preg_ready
);

  localparam PREGS = `OOE_NUM_PREGS;
  localparam PREG_W = `OOE_PREG_W;
  localparam PORTS = `OOE_NUM_PORTS;
  localparam COUNTER_W = 2;

  // Wakeup latency per port is 1 on the ALU ports and 3 on the multiplier and
  // for a tag-owning load, whose counters are loaded with the latency less one.
  // The divide and store ports and an untagged load use none because their
  // producers announce their data. A predicted load whose destination is
  // already ready had its predicted access announced, so it starts no counter.
  function automatic port_fast;
    input [`OOE_PORT_W-1:0] port_index;
    begin
      port_fast = (port_index == `OOE_PORT_ALU0) || (port_index == `OOE_PORT_ALU1) ||
          (port_index == `OOE_PORT_ALU2);
    end
  endfunction

  function automatic [COUNTER_W-1:0] port_start;
    input [`OOE_PORT_W-1:0] port_index;
    input own_valid;
    input delivered;
    begin
      if ((port_index == `OOE_PORT_MUL) ||
          ((port_index == `OOE_PORT_LOAD) && own_valid && !delivered)) begin
        port_start = 2'd2;
      end else begin
        port_start = {COUNTER_W{1'b0}};
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // EVENT DECODE
  // ---------------------------------------------------------------------------
  reg [PREGS-1:0] ready_reg;
  reg [PREGS-1:0] alloc_hit;
  reg [PREGS-1:0] wake_hit;  // ready from the next cycle
  reg [PREGS*COUNTER_W-1:0] start_count;  // counter load value, zero if none

  integer slot;
  integer port;
  integer preg;

  always @* begin
    alloc_hit   = {PREGS{1'b0}};
    wake_hit    = {PREGS{1'b0}};
    start_count = {PREGS * COUNTER_W{1'b0}};
    for (preg = 0; preg < PREGS; preg = preg + 1) begin
      for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
        if (alloc_valid[slot] && (alloc_preg[slot*PREG_W+:PREG_W] == preg[PREG_W-1:0])) begin
          alloc_hit[preg] = 1'b1;
        end
      end
      for (port = 0; port < PORTS; port = port + 1) begin
        if (select_valid[port] && (select_preg[port*PREG_W+:PREG_W] == preg[PREG_W-1:0])) begin
          if (port_fast(port[`OOE_PORT_W-1:0])) begin
            wake_hit[preg] = 1'b1;
          end
          start_count[preg*COUNTER_W+:COUNTER_W] = start_count[preg*COUNTER_W+:COUNTER_W] |
              port_start(port[`OOE_PORT_W-1:0], select_own_valid[port],
                         select_predicted[port] && ready_reg[preg]);
        end
      end
      if ((load_announce_valid && (load_announce_preg == preg[PREG_W-1:0])) ||
          (div_announce_valid && (div_announce_preg == preg[PREG_W-1:0]))) begin
        wake_hit[preg] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // READY, WRITTEN AND COUNTERS
  // ---------------------------------------------------------------------------
  // The written bit tracks whether the value is final. Without speculation it
  // follows ready, and it is kept so that speculative wakeup can later split
  // the two.
  reg [PREGS-1:0] ready_next;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker only in this build.
  reg [PREGS-1:0] written_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [PREGS-1:0] written_next;
  reg [PREGS-1:0] ready_write;  // ready and written bits
  reg [PREGS*COUNTER_W-1:0] count_reg;
  reg [PREGS*COUNTER_W-1:0] count_next;
  reg [COUNTER_W-1:0] count;
  reg expire;

  always @* begin
    for (preg = 0; preg < PREGS; preg = preg + 1) begin
      count = count_reg[preg*COUNTER_W+:COUNTER_W];
      expire = (count == {{(COUNTER_W - 1) {1'b0}}, 1'b1});
      ready_write[preg] = (preg == 0) || flush_valid || alloc_hit[preg] ||
          unavailable_pregs[preg] || wake_hit[preg] || expire;
      if (preg == 0) begin
        ready_next[preg] = 1'b1;
        written_next[preg] = 1'b1;
        count_next[preg*COUNTER_W+:COUNTER_W] = {COUNTER_W{1'b0}};
      end else if (flush_valid) begin
        ready_next[preg] = 1'b1;
        written_next[preg] = 1'b1;
        count_next[preg*COUNTER_W+:COUNTER_W] = {COUNTER_W{1'b0}};
      end else if (alloc_hit[preg]) begin
        ready_next[preg] = 1'b0;
        written_next[preg] = 1'b0;
        count_next[preg*COUNTER_W+:COUNTER_W] = {COUNTER_W{1'b0}};
      end else if (unavailable_pregs[preg]) begin
        ready_next[preg] = 1'b0;
        written_next[preg] = 1'b0;
        count_next[preg*COUNTER_W+:COUNTER_W] = {COUNTER_W{1'b0}};
      end else begin
        // Only a wakeup or an expiring counter writes here, so the select's
        // wakeup reaches the enable and not the data. A predicted access can
        // announce in its load's select cycle, and the announcement then
        // replaces the counter.
        ready_next[preg]   = 1'b1;
        written_next[preg] = 1'b1;
        if ((start_count[preg*COUNTER_W+:COUNTER_W] != {COUNTER_W{1'b0}}) && !wake_hit[preg]) begin
          count_next[preg*COUNTER_W+:COUNTER_W] = start_count[preg*COUNTER_W+:COUNTER_W];
        end else if (count != {COUNTER_W{1'b0}}) begin
          count_next[preg*COUNTER_W+:COUNTER_W] = count - {{(COUNTER_W - 1) {1'b0}}, 1'b1};
        end else begin
          count_next[preg*COUNTER_W+:COUNTER_W] = count;
        end
      end
    end
  end

  // Every register is ready at reset because the initial mapping holds the
  // architectural state.
  always @(posedge clk) begin : ready_update
    integer index;
    if (!rst_n) begin
      ready_reg   <= {PREGS{1'b1}};
      written_reg <= {PREGS{1'b1}};
      count_reg   <= {PREGS * COUNTER_W{1'b0}};
    end else begin
      for (index = 0; index < PREGS; index = index + 1) begin
        if (ready_write[index]) begin
          ready_reg[index]   <= ready_next[index];
          written_reg[index] <= written_next[index];
        end
      end
      count_reg <= count_next;
    end
  end

  assign preg_ready = ready_reg;

endmodule
