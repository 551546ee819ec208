// Random testbench of the scoreboard, register file and bypass against reference models.
`timescale 1ns / 1ps
`include "ooe_defs.vh"

module ooe_operand_path_tb;

  localparam PORTS = `OOE_NUM_PORTS;
  localparam MOP_W = `OOE_MOP_W;
  localparam MASK_W = `OOE_BRMASK_W;
  localparam PREGS = `OOE_NUM_PREGS;
  localparam PREG_W = `OOE_PREG_W;
  localparam XLEN = `OOE_XLEN;
  localparam BUSES = `OOE_NUM_WB;
  localparam READS = `OOE_NUM_RF_PORTS;
  localparam ISSUE_READS = `OOE_NUM_RF_READ;
  localparam SLOTS = `OOE_WIDTH;
  localparam NUM_TAGS = 16;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // SCOREBOARD
  // ---------------------------------------------------------------------------
  logic                    flush_valid;
  logic [       SLOTS-1:0] alloc_valid;
  logic [SLOTS*PREG_W-1:0] alloc_preg;
  logic [       PORTS-1:0] sb_select_valid;
  logic [PORTS*PREG_W-1:0] sb_select_preg;
  logic                    load_announce_valid;
  logic [      PREG_W-1:0] load_announce_preg;
  logic                    div_announce_valid;
  logic [      PREG_W-1:0] div_announce_preg;
  wire  [       PREGS-1:0] preg_ready;

  ooe_scoreboard u_scoreboard (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush_valid        (flush_valid),
      .alloc_valid        (alloc_valid),
      .alloc_preg         (alloc_preg),
      .select_valid       (sb_select_valid),
      .select_preg        (sb_select_preg),
      .load_announce_valid(load_announce_valid),
      .load_announce_preg (load_announce_preg),
      .div_announce_valid (div_announce_valid),
      .div_announce_preg  (div_announce_preg),
      .unavailable_pregs  ('0),
      .select_own_valid   ('0),
      .select_predicted   ('0),
      .preg_ready         (preg_ready)
  );

  // ---------------------------------------------------------------------------
  // REGISTER FILE AND BYPASS
  // ---------------------------------------------------------------------------
  logic [                   PORTS-1:0] issue_valid;
  logic [                   PORTS-1:0] issue_issued;
  logic [             PORTS*MOP_W-1:0] issue_mop;
  logic [            PORTS*MASK_W-1:0] issue_br_mask;
  logic [          PORTS*NUM_TAGS-1:0] issue_vector;
  logic [                NUM_TAGS-1:0] tag_clear;
  logic [                NUM_TAGS-1:0] tag_misspeculate;
  wire  [          PORTS*NUM_TAGS-1:0] ex_vector;
  wire  [             ISSUE_READS-1:0] rf_read_en;
  wire  [      ISSUE_READS*PREG_W-1:0] rf_read_preg;
  wire  [        ISSUE_READS*XLEN-1:0] rf_read_data;
  logic [                   BUSES-1:0] wb_valid;
  logic [            BUSES*PREG_W-1:0] wb_preg;
  logic [              BUSES*XLEN-1:0] wb_data;
  logic                                kill_valid;
  logic [                  MASK_W-1:0] kill_mask;
  logic [                  MASK_W-1:0] resolve_mask;
  wire  [                   PORTS-1:0] ex_valid;
  wire  [                   PORTS-1:0] ex_issued;
  wire  [             PORTS*MOP_W-1:0] ex_mop;
  wire  [            PORTS*MASK_W-1:0] ex_br_mask;
  wire  [              PORTS*XLEN-1:0] ex_src1;
  wire  [              PORTS*XLEN-1:0] ex_src2;
  logic [       `OOE_NUM_RF_TRACE-1:0] trace_read_en;
  logic [`OOE_NUM_RF_TRACE*PREG_W-1:0] trace_read_preg;
  wire  [              READS*XLEN-1:0] read_data;

  ooe_regfile u_regfile (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_en    ({trace_read_en, rf_read_en}),
      .read_preg  ({trace_read_preg, rf_read_preg}),
      .read_data  (read_data),
      .write_valid(wb_valid),
      .write_preg (wb_preg),
      .write_data (wb_data)
  );

  assign rf_read_data = read_data[ISSUE_READS*XLEN-1:0];

  ooe_bypass u_bypass (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue_valid  (issue_valid),
      .issue_issued (issue_issued),
      .issue_mop    (issue_mop),
      .issue_br_mask(issue_br_mask),
      .issue_vector (issue_vector),
      .rf_read_en   (rf_read_en),
      .rf_read_preg (rf_read_preg),
      .rf_read_data (rf_read_data),
      .wb_forward   (wb_valid),
      .wb_preg      (wb_preg),
      .wb_data      (wb_data),
      .flush_valid  (flush_valid),
      .kill_valid   (kill_valid),
      .kill_mask    (kill_mask),
      .resolve_mask (resolve_mask),
      .tag_clear    (tag_clear),
      .tag_misspeculate(tag_misspeculate),
      .ex_valid     (ex_valid),
      .ex_issued    (ex_issued),
      .ex_mop       (ex_mop),
      .ex_br_mask   (ex_br_mask),
      .ex_vector    (ex_vector),
      .ex_src1      (ex_src1),
      .ex_src2      (ex_src2)
  );

  // ---------------------------------------------------------------------------
  // REFERENCE MODELS
  // ---------------------------------------------------------------------------
  bit              m_ready     [PREGS];
  int              m_timer     [PREGS];  // cycles until ready, 0 when idle
  bit [  XLEN-1:0] m_value     [PREGS];
  bit [  XLEN-1:0] m_written   [PREGS];  // the preg has been written since reset

  // register-read stage captured per port
  bit              rr_valid    [PORTS];
  bit [ MOP_W-1:0] rr_mop      [PORTS];
  bit [MASK_W-1:0] rr_mask     [PORTS];
  bit [  XLEN-1:0] rr_value1   [PORTS];
  bit [  XLEN-1:0] rr_value2   [PORTS];
  bit [NUM_TAGS-1:0] rr_vector [PORTS];  // as cleared by the register-read cycle
  int              misspeculate_drops;

  int              cycle;
  int              errors;
  int              checks;
  int              bypass_hits;

  function automatic int rand_below(int limit);
    return (limit <= 0) ? 0 : int'($urandom % limit);
  endfunction

  function automatic bit chance(int percent);
    return rand_below(100) < percent;
  endfunction

  task automatic report_error(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // latency of a select on a port, 0 for ports that announce
  function automatic int select_latency(int port);
    if (port == `OOE_PORT_ALU0 || port == `OOE_PORT_ALU1 || port == `OOE_PORT_ALU2) return 1;
    if (port == `OOE_PORT_MUL) return 3;
    return 0;
  endfunction

  function automatic int first_read(int port);
    return (port <= `OOE_PORT_LOAD) ? 2 * port : 2 * port - 1;
  endfunction

  // a preg is written only once a value exists for it, so reads see defined data
  function automatic bit [PREG_W-1:0] written_preg();
    bit [PREG_W-1:0] preg;
    do preg = PREG_W'(rand_below(PREGS)); while (preg != 0 && !m_written[preg]);
    return preg;
  endfunction

  // producers are selected only for registers that wait for them
  bit producer_taken[PREGS];

  function automatic bit [PREG_W-1:0] waiting_preg();
    for (int attempt = 0; attempt < 64; attempt++) begin
      bit [PREG_W-1:0] preg = PREG_W'(1 + rand_below(PREGS - 1));
      if (!m_ready[preg] && m_timer[preg] == 0 && !producer_taken[preg]) begin
        producer_taken[preg] = 1'b1;
        return preg;
      end
    end
    return '0;
  endfunction

  function automatic bit [XLEN-1:0] bus_value(bit [PREG_W-1:0] preg, output bit hit);
    hit = 1'b0;
    bus_value = '0;
    for (int bus = 0; bus < BUSES; bus++) begin
      if (wb_valid[bus] && wb_preg[bus*PREG_W+:PREG_W] == preg) begin
        hit = 1'b1;
        bus_value = wb_data[bus*XLEN+:XLEN];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  task automatic drive_inputs();
    bit [PREG_W-1:0] used[$];
    flush_valid = chance(1);
    kill_valid = chance(5);
    kill_mask = MASK_W'(1) << rand_below(MASK_W);
    resolve_mask = chance(10) ? MASK_W'($urandom) & ~kill_mask : '0;
    tag_clear = chance(30) ? NUM_TAGS'($urandom & $urandom) : '0;
    tag_misspeculate = chance(30) ? tag_clear & NUM_TAGS'($urandom) : '0;

    for (int slot = 0; slot < SLOTS; slot++) begin
      alloc_valid[slot] = chance(30);
      alloc_preg[slot*PREG_W+:PREG_W] = PREG_W'(rand_below(PREGS));
    end
    for (int preg = 0; preg < PREGS; preg++) producer_taken[preg] = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      sb_select_valid[port] = chance(25);
      sb_select_preg[port*PREG_W+:PREG_W] = waiting_preg();
    end
    load_announce_valid = chance(20);
    load_announce_preg  = waiting_preg();
    div_announce_valid  = chance(10);
    div_announce_preg   = waiting_preg();

    // result buses write distinct pregs
    for (int bus = 0; bus < BUSES; bus++) begin
      bit [PREG_W-1:0] preg;
      bit clash;
      do begin
        preg  = PREG_W'(1 + rand_below(PREGS - 1));
        clash = 1'b0;
        foreach (used[index]) clash |= (used[index] == preg);
      end while (clash);
      used.push_back(preg);
      wb_valid[bus] = chance(60);
      wb_preg[bus*PREG_W+:PREG_W] = preg;
      wb_data[bus*XLEN+:XLEN] = {$urandom, $urandom};
    end

    for (int port = 0; port < PORTS; port++) begin
      bit [MOP_W-1:0] mop = MOP_W'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      mop[`OOE_MOP_SRC1_LSB+:PREG_W] = chance(30) ? wb_preg[rand_below(BUSES)*PREG_W+:PREG_W] :
          written_preg();
      mop[`OOE_MOP_SRC2_LSB+:PREG_W] = chance(30) ? wb_preg[rand_below(BUSES)*PREG_W+:PREG_W] :
          written_preg();
      if (port == `OOE_PORT_LOAD) mop[`OOE_MOP_SRC2_VALID] = 1'b0;
      // the queue drops some registered issues in their register-read cycle
      issue_issued[port] = chance(60);
      issue_valid[port] = issue_issued[port] && !chance(10);
      issue_mop[port*MOP_W+:MOP_W] = mop;
      issue_br_mask[port*MASK_W+:MASK_W] = MASK_W'($urandom);
      issue_vector[port*NUM_TAGS+:NUM_TAGS] = chance(50) ? NUM_TAGS'($urandom & $urandom) : '0;
    end

    for (int trace = 0; trace < `OOE_NUM_RF_TRACE; trace++) begin
      trace_read_en[trace] = chance(50);
      trace_read_preg[trace*PREG_W+:PREG_W] = written_preg();
    end
  endtask

  // ---------------------------------------------------------------------------
  // CHECKS AND MODEL UPDATE
  // ---------------------------------------------------------------------------
  task automatic check_and_update();
    // scoreboard
    for (int preg = 0; preg < PREGS; preg++) begin
      checks++;
      if (preg_ready[preg] !== m_ready[preg]) begin
        report_error($sformatf(
                     "preg %0d ready %b expected %b", preg, preg_ready[preg], m_ready[preg]));
      end
    end

    // trace reads of the register file
    for (int trace = 0; trace < `OOE_NUM_RF_TRACE; trace++) begin
      bit [PREG_W-1:0] preg = trace_read_preg[trace*PREG_W+:PREG_W];
      bit [  XLEN-1:0] expected = (preg == 0) ? '0 : m_value[preg];
      if (!trace_read_en[trace]) continue;
      checks++;
      if (read_data[(ISSUE_READS+trace)*XLEN+:XLEN] !== expected) begin
        report_error($sformatf("trace read %0d of preg %0d", trace, preg));
      end
    end

    // execute stage
    for (int port = 0; port < PORTS; port++) begin
      bit misspeculated = (rr_vector[port] & tag_misspeculate) != 0;
      bit live = rr_valid[port] && !flush_valid && !(kill_valid && (rr_mask[port] & kill_mask) != 0) &&
          !misspeculated;
      if (rr_valid[port] && misspeculated) misspeculate_drops++;
      checks++;
      if (live && ex_vector[port*NUM_TAGS+:NUM_TAGS] !== (rr_vector[port] & ~tag_clear)) begin
        report_error($sformatf("port %0d ex_vector", port));
      end
      if (ex_valid[port] !== live) begin
        report_error($sformatf("port %0d ex_valid %b expected %b", port, ex_valid[port], live));
      end
      if (rr_valid[port]) begin
        bit hit;
        bit [XLEN-1:0] value;
        bit [XLEN-1:0] expect1 = rr_value1[port];
        bit [XLEN-1:0] expect2 = rr_value2[port];
        if (rr_mop[port][`OOE_MOP_SRC1_VALID]) begin
          value = bus_value(rr_mop[port][`OOE_MOP_SRC1_LSB+:PREG_W], hit);
          if (hit) expect1 = value;
          bypass_hits += hit;
        end
        if (rr_mop[port][`OOE_MOP_SRC2_VALID] && port != `OOE_PORT_LOAD) begin
          value = bus_value(rr_mop[port][`OOE_MOP_SRC2_LSB+:PREG_W], hit);
          if (hit) expect2 = value;
        end
        if (port == `OOE_PORT_LOAD) expect2 = '0;
        checks++;
        if (ex_src1[port*XLEN+:XLEN] !== expect1 || ex_src2[port*XLEN+:XLEN] !== expect2 ||
            ex_mop[port*MOP_W+:MOP_W] !== rr_mop[port] ||
            ex_br_mask[port*MASK_W+:MASK_W] !== (rr_mask[port] & ~resolve_mask)) begin
          report_error($sformatf("port %0d execute packet or operands", port));
        end
      end
    end

    // capture the register-read stage
    for (int port = 0; port < PORTS; port++) begin
      bit hit;
      bit [XLEN-1:0] value;
      bit [MOP_W-1:0] mop = issue_mop[port*MOP_W+:MOP_W];
      rr_valid[port] = issue_valid[port] && !flush_valid &&
          !(kill_valid && (issue_br_mask[port*MASK_W+:MASK_W] & kill_mask) != 0);
      if (!issue_valid[port]) continue;
      rr_mop[port] = mop;
      rr_mask[port] = issue_br_mask[port*MASK_W+:MASK_W] & ~resolve_mask;
      rr_vector[port] = issue_vector[port*NUM_TAGS+:NUM_TAGS] & ~tag_clear;
      rr_value1[port] = '0;
      rr_value2[port] = '0;
      if (mop[`OOE_MOP_SRC1_VALID]) begin
        value = bus_value(mop[`OOE_MOP_SRC1_LSB+:PREG_W], hit);
        rr_value1[port] = hit ? value : m_value[mop[`OOE_MOP_SRC1_LSB+:PREG_W]];
      end
      if (mop[`OOE_MOP_SRC2_VALID] && port != `OOE_PORT_LOAD) begin
        value = bus_value(mop[`OOE_MOP_SRC2_LSB+:PREG_W], hit);
        rr_value2[port] = hit ? value : m_value[mop[`OOE_MOP_SRC2_LSB+:PREG_W]];
      end
    end

    // register writes at the end of the cycle
    for (int bus = 0; bus < BUSES; bus++) begin
      if (wb_valid[bus]) begin
        m_value[wb_preg[bus*PREG_W+:PREG_W]]   = wb_data[bus*XLEN+:XLEN];
        m_written[wb_preg[bus*PREG_W+:PREG_W]] = 1'b1;
      end
    end

    // scoreboard: flush, then allocation, then wakeups and timers
    for (int preg = 1; preg < PREGS; preg++) begin
      bit alloc = 1'b0;
      bit wake = 1'b0;
      int start = 0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        alloc |= alloc_valid[slot] && alloc_preg[slot*PREG_W+:PREG_W] == preg;
      end
      for (int port = 0; port < PORTS; port++) begin
        if (sb_select_valid[port] && sb_select_preg[port*PREG_W+:PREG_W] == preg) begin
          if (select_latency(port) == 1) wake = 1'b1;
          else if (select_latency(port) > 1) start = select_latency(port) - 1;
        end
      end
      wake |= load_announce_valid && load_announce_preg == preg;
      wake |= div_announce_valid && div_announce_preg == preg;
      if (flush_valid) begin
        m_ready[preg] = 1'b1;
        m_timer[preg] = 0;
      end else if (alloc) begin
        m_ready[preg] = 1'b0;
        m_timer[preg] = 0;
      end else begin
        if (wake) m_ready[preg] = 1'b1;
        if (m_timer[preg] == 1) m_ready[preg] = 1'b1;
        if (start > 0) m_timer[preg] = start;
        else if (m_timer[preg] > 0) m_timer[preg]--;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    int cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    bypass_hits = 0;
    for (int preg = 0; preg < PREGS; preg++) begin
      m_ready[preg]   = 1'b1;
      m_timer[preg]   = 0;
      m_value[preg]   = '0;
      m_written[preg] = (preg == 0);
    end
    for (int port = 0; port < PORTS; port++) rr_valid[port] = 1'b0;

    rst_n = 1'b0;
    flush_valid = 1'b0;
    alloc_valid = '0;
    alloc_preg = '0;
    sb_select_valid = '0;
    sb_select_preg = '0;
    load_announce_valid = 1'b0;
    load_announce_preg = '0;
    div_announce_valid = 1'b0;
    div_announce_preg = '0;
    issue_valid = '0;
    issue_issued = '0;
    issue_mop = '0;
    issue_br_mask = '0;
    issue_vector = '0;
    tag_clear = '0;
    tag_misspeculate = '0;
    misspeculate_drops = 0;
    wb_valid = '0;
    wb_preg = '0;
    wb_data = '0;
    kill_valid = 1'b0;
    kill_mask = '0;
    resolve_mask = '0;
    trace_read_en = '0;
    trace_read_preg = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      drive_inputs();
      #1;
      check_and_update();
    end
    @(negedge clk);

    $display(
        "operand path seed %0d: %0d cycles, %0d checks, %0d bypass hits in execute, %0d misspeculate drops",
        seed, cycles, checks, bypass_hits, misspeculate_drops);
    if (errors == 0 && bypass_hits > 0 && misspeculate_drops > 0) $display("PASS");
    else $display("FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
