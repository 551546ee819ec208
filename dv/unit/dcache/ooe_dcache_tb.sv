// Self-checking testbench of the data cache with random loads, stores, cleans and resets.
module ooe_dcache_tb
  import ooe_dcache_tb_pkg::*;
#(
    parameter int NUM_MSHRS = 8,
    parameter int SEED = 1,
    parameter int PHASE_CYCLES = 5000
);

  localparam int LqSize = 24;
  localparam int NumPhases = 6;
  localparam longint Timeout = 20000;

  // LOAD QUEUE MODEL STATES
  localparam int LqFree = 0;
  localparam int LqReady = 1;
  localparam int LqPipe = 2;
  localparam int LqFill = 3;
  localparam int LqFull = 4;
  localparam int LqRetry = 5;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic         rst_n;
  logic         load_valid;
  logic [ 39:0] load_addr;
  logic         load_dc1_hit;
  logic         load_resp_valid;
  logic [  1:0] load_resp_status;
  logic [ 63:0] load_resp_data;
  logic [  3:0] load_resp_mshr;
  logic         lead_valid;
  logic [ 39:6] lead_line;
  logic         store_valid;
  logic         store_ready;
  logic [ 39:0] store_addr;
  logic [ 63:0] store_data;
  logic [  7:0] store_mask;
  logic         fill_valid;
  logic [  3:0] fill_mshr;
  logic         fill_error;
  logic         mshr_free;
  logic         starve;
  logic         clean_req;
  logic         clean_done;
  logic         idle;
  logic         write_error_event;
  logic         fill_error_event;
  logic         arvalid;
  logic         arready;
  logic [  4:0] arid;
  logic [ 39:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         rvalid;
  logic         rready;
  logic [  4:0] rid;
  logic [127:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         awvalid;
  logic         awready;
  logic [  4:0] awid;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         wvalid;
  logic         wready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [  4:0] bid;
  logic [  1:0] bresp;

  // KNOBS OF THE CURRENT PHASE
  int           ready_pct;
  int           beat_pct;
  int           read_delay_min;
  int           read_delay_max;
  int           write_delay_min;
  int           write_delay_max;
  int           read_error_pct;
  int           write_error_pct;
  int           load_pct;
  int           lead_pct;
  int           new_load_pct;
  int           store_pct;
  int           hot_pct;

  // DUT AND L2
  ooe_dcache #(
      .NUM_MSHRS(NUM_MSHRS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .load_valid       (load_valid),
      .load_no_fill     (1'b0),
      .load_addr        (load_addr),
      .lead_valid       (lead_valid),
      .lead_line        (lead_line),
      .load_dc1_hit     (load_dc1_hit),
      .load_resp_valid  (load_resp_valid),
      .load_resp_status (load_resp_status),
      .load_resp_data   (load_resp_data),
      .load_resp_mshr   (load_resp_mshr),
      .store_valid      (store_valid),
      .store_ready      (store_ready),
      .store_addr       (store_addr),
      .store_data       (store_data),
      .store_mask       (store_mask),
      .fill_valid       (fill_valid),
      .fill_mshr        (fill_mshr),
      .fill_error       (fill_error),
      .mshr_free        (mshr_free),
      .starve           (starve),
      .clean_req        (clean_req),
      .clean_done       (clean_done),
      .idle             (idle),
      .write_error_event(write_error_event),
      .fill_error_event (fill_error_event),
      .m_axi_arvalid    (arvalid),
      .m_axi_arready    (arready),
      .m_axi_arid       (arid),
      .m_axi_araddr     (araddr),
      .m_axi_arlen      (arlen),
      .m_axi_arsize     (arsize),
      .m_axi_arburst    (arburst),
      .m_axi_rvalid     (rvalid),
      .m_axi_rready     (rready),
      .m_axi_rid        (rid),
      .m_axi_rdata      (rdata),
      .m_axi_rresp      (rresp),
      .m_axi_rlast      (rlast),
      .m_axi_awvalid    (awvalid),
      .m_axi_awready    (awready),
      .m_axi_awid       (awid),
      .m_axi_awaddr     (awaddr),
      .m_axi_awlen      (awlen),
      .m_axi_awsize     (awsize),
      .m_axi_awburst    (awburst),
      .m_axi_wvalid     (wvalid),
      .m_axi_wready     (wready),
      .m_axi_wdata      (wdata),
      .m_axi_wstrb      (wstrb),
      .m_axi_wlast      (wlast),
      .m_axi_bvalid     (bvalid),
      .m_axi_bready     (bready),
      .m_axi_bid        (bid),
      .m_axi_bresp      (bresp)
  );

  ooe_dcache_tb_l2 #(
      .NUM_READ_IDS(NUM_MSHRS),
      .SEED        (SEED + 1000)
  ) u_l2 (
      .clk            (clk),
      .rst_n          (rst_n),
      .ready_pct      (ready_pct),
      .beat_pct       (beat_pct),
      .read_delay_min (read_delay_min),
      .read_delay_max (read_delay_max),
      .write_delay_min(write_delay_min),
      .write_delay_max(write_delay_max),
      .read_error_pct (read_error_pct),
      .write_error_pct(write_error_pct),
      .s_axi_arvalid  (arvalid),
      .s_axi_arready  (arready),
      .s_axi_arid     (arid),
      .s_axi_araddr   (araddr),
      .s_axi_arlen    (arlen),
      .s_axi_arsize   (arsize),
      .s_axi_arburst  (arburst),
      .s_axi_rvalid   (rvalid),
      .s_axi_rready   (rready),
      .s_axi_rid      (rid),
      .s_axi_rdata    (rdata),
      .s_axi_rresp    (rresp),
      .s_axi_rlast    (rlast),
      .s_axi_awvalid  (awvalid),
      .s_axi_awready  (awready),
      .s_axi_awid     (awid),
      .s_axi_awaddr   (awaddr),
      .s_axi_awlen    (awlen),
      .s_axi_awsize   (awsize),
      .s_axi_awburst  (awburst),
      .s_axi_wvalid   (wvalid),
      .s_axi_wready   (wready),
      .s_axi_wdata    (wdata),
      .s_axi_wstrb    (wstrb),
      .s_axi_wlast    (wlast),
      .s_axi_bvalid   (bvalid),
      .s_axi_bready   (bready),
      .s_axi_bid      (bid),
      .s_axi_bresp    (bresp)
  );

  // REFERENCE MEMORY
  byte unsigned    reference[longint unsigned];
  bit              poisoned [longint unsigned];
  longint unsigned pool     [$];

  function automatic byte unsigned reference_byte(longint unsigned address);
    if (reference.exists(address)) return reference[address];
    return init_byte(address);
  endfunction

  function automatic logic [63:0] reference_word(longint unsigned address);
    logic [63:0] word;
    for (int b = 0; b < 8; b++) word[b*8+:8] = reference_byte((address & ~64'd7) + longint'(b));
    return word;
  endfunction

  // LOAD QUEUE MODEL
  typedef struct {
    int              state;
    longint unsigned addr;
    int              mshr;
    longint          wake;
    longint          born;
  } lq_t;

  typedef struct {
    bit              valid;
    int              entry;
    longint unsigned addr;
    logic [63:0]     expected;
    bit              dc1_hit;
  } stage_t;

  lq_t    lq[LqSize];
  stage_t stage_dc1;
  stage_t stage_dc2;
  stage_t stage_ag;

  // RANDOM SOURCE
  longint unsigned rng_state;

  function automatic int unsigned random_u32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[47:16];
  endfunction

  function automatic int random_range(int low, int high);
    if (high <= low) return low;
    return low + int'(random_u32() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(random_u32() % 100) < percent;
  endfunction

  // RESULTS
  int     seed;
  int     errors;
  longint cycle;
  int     hit_count;
  int     miss_count;
  int     secondary_count;
  int     full_count;
  int     retry_count;
  int     fault_count;
  int     store_count;
  int     clean_count;
  int     reset_count;
  int     starve_count;
  int     fill_error_event_count;
  int     write_error_event_count;
  int     write_error_base;
  int     first_access_count;
  int     lead_alloc_count;

  function automatic void fail(string message);
    errors++;
    if (errors < 20) $display("TB ERROR cycle %0d: %s", cycle, message);
  endfunction

  // ADDRESSES
  // Three sets get twelve lines each, more than the eight ways, so dirty
  // lines are evicted often. The rest are spread over the cache.
  task automatic build_pool();
    int hot_sets[3] = '{5, 17, 40};
    for (int s = 0; s < 3; s++) begin
      for (int t = 0; t < 12; t++) begin
        longint unsigned tag;
        tag = longint'(random_u32() & 32'h0FFF_FFFF);
        pool.push_back((tag << 12) | (longint'(hot_sets[s]) << 6));
      end
    end
    for (int l = 0; l < 160; l++) begin
      longint unsigned tag;
      tag = longint'(random_u32() & 32'h0FFF_FFFF);
      pool.push_back((tag << 12) | (longint'(random_range(0, 63)) << 6));
    end
  endtask

  function automatic longint unsigned random_address();
    longint unsigned line;
    if (chance(hot_pct)) line = pool[random_range(0, 35)];
    else line = pool[random_range(36, pool.size()-1)];
    return line | longint'(random_range(0, 7) * 8);
  endfunction

  // PHASES
  task automatic set_phase(int phase);
    ready_pct       = 70;
    beat_pct        = 80;
    read_delay_min  = 0;
    read_delay_max  = 20;
    write_delay_min = 0;
    write_delay_max = 20;
    read_error_pct  = 2;
    write_error_pct = 3;
    load_pct        = 60;
    lead_pct        = 10;
    new_load_pct    = 50;
    store_pct       = 30;
    hot_pct         = 60;
    case (phase)
      1: begin  // every MSHR busy
        read_delay_min = 80;
        read_delay_max = 300;
        hot_pct        = 10;
        new_load_pct   = 90;
        load_pct       = 80;
      end
      2: begin  // slow write responses against reads of evicted lines
        write_delay_min = 60;
        write_delay_max = 200;
        store_pct       = 60;
        hot_pct         = 95;
      end
      3: begin  // dense loads, so background jobs starve
        load_pct     = 100;
        new_load_pct = 100;
        store_pct    = 50;
        hot_pct      = 80;
      end
      4: begin  // errors on both channels
        read_error_pct  = 20;
        write_error_pct = 20;
        store_pct       = 60;
        hot_pct         = 50;
      end
      5: begin  // heavy backpressure
        ready_pct = 25;
        beat_pct  = 30;
        store_pct = 40;
      end
      default: begin
      end
    endcase
  endtask

  // CLEAN SEQUENCE STATE
  int clean_state;  // 0 idle, 1 stopping stores, 2 requested, 3 done
  bit stores_enabled;
  bit loads_enabled;

  function automatic void compare_memory(string when);
    int mismatches = 0;
    foreach (pool[i]) begin
      if (!poisoned.exists(pool[i] >> 6)) begin
        for (int b = 0; b < LineBytes; b++) begin
          longint unsigned address;
          address = pool[i] + longint'(b);
          if (u_l2.read_byte(address) != reference_byte(address)) mismatches++;
        end
      end
    end
    if (mismatches != 0)
      fail($sformatf("%0d bytes differ between L2 and reference %s", mismatches, when));
  endfunction

  function automatic void reset_model();
    for (int i = 0; i < LqSize; i++) lq[i].state = LqFree;
    stage_ag.valid  = 0;
    stage_dc1.valid = 0;
    stage_dc2.valid = 0;
    reference.delete();
    poisoned.delete();
    foreach (u_l2.memory[a]) reference[a] = u_l2.memory[a];
    write_error_event_count = 0;
    write_error_base = u_l2.write_error_count;
  endfunction

  // PER-CYCLE CHECKS AND STIMULUS
  int reset_cycles;
  bit reset_request;
  int reset_length;

  task automatic process_cycle();
    // reset behaviour
    if (!rst_n) begin
      reset_cycles++;
      if (reset_cycles >= 2) begin
        if (arvalid || awvalid || wvalid || rready || bready || store_ready || load_resp_valid ||
            fill_valid || starve)
          fail("an output is active during reset");
      end
      reset_model();
      load_valid  <= 1'b0;
      store_valid <= 1'b0;
      lead_valid  <= chance(lead_pct);
      lead_line   <= 34'(random_address() >> 6);
      // a load in the first cycle after reset
      if (reset_cycles >= reset_length) begin
        rst_n <= 1'b1;
        lq[0].state = LqPipe;
        lq[0].addr = random_address();
        lq[0].born = cycle;
        stage_ag.valid = 1;
        stage_ag.entry = 0;
        stage_ag.addr = lq[0].addr;
        first_access_count++;
        load_valid <= 1'b1;
        load_addr  <= 40'(lq[0].addr);
      end
      clean_req <= 1'b0;
      clean_state = 0;
      return;
    end
    reset_cycles = 0;

    // fill events come before this cycle's responses, because a load is told
    // MISS strictly before its fill
    if (fill_valid) begin
      int id;
      id = int'(fill_mshr);
      if (id >= NUM_MSHRS) fail("fill names an MSHR out of range");
      else begin
        if (!u_l2.read_complete[id])
          fail($sformatf("fill of MSHR %0d without a completed read", id));
        if (fill_error != u_l2.last_read_error[id])
          fail($sformatf("fill_error %0d differs from the read response", fill_error));
        u_l2.read_complete[id] = 0;
        if (fill_error_event) begin
          fill_error_event_count++;
          poisoned[u_l2.last_read_line[id]] = 1;
        end
        for (int i = 0; i < LqSize; i++) begin
          if (lq[i].state == LqFill && lq[i].mshr == id) begin
            if (fill_error) begin
              fault_count++;
              lq[i].state = LqFree;
            end else begin
              lq[i].state = LqReady;
            end
          end
        end
      end
    end
    if (fill_error_event && !(fill_valid && fill_error))
      fail("fill_error_event without a failed fill");
    if (write_error_event) write_error_event_count++;
    if (starve) starve_count++;

    // DC2 response
    if (stage_dc2.valid != load_resp_valid)
      fail("load response valid out of step with the request");
    if (stage_dc2.valid && load_resp_valid) begin
      int entry;
      entry = stage_dc2.entry;
      if (stage_dc2.dc1_hit != (load_resp_status == 2'd0))
        fail("load_dc1_hit disagrees with the DC2 status");
      case (load_resp_status)
        2'd0: begin
          hit_count++;
          if (!poisoned.exists(stage_dc2.addr >> 6) && load_resp_data !== stage_dc2.expected)
            fail($sformatf(
                 "load %h returned %h, expected %h",
                 stage_dc2.addr,
                 load_resp_data,
                 stage_dc2.expected
                 ));
          lq[entry].state = LqFree;
        end
        2'd1: begin
          miss_count++;
          if (int'(load_resp_mshr) >= NUM_MSHRS) fail("MISS names an MSHR out of range");
          for (int i = 0; i < LqSize; i++)
          if (i != entry && lq[i].state == LqFill && lq[i].mshr == int'(load_resp_mshr)) begin
            if ((lq[i].addr >> 6) != (stage_dc2.addr >> 6)) fail("two lines wait on one MSHR");
            secondary_count++;
            break;
          end
          lq[entry].state = LqFill;
          lq[entry].mshr  = int'(load_resp_mshr);
        end
        2'd2: begin
          full_count++;
          lq[entry].state = LqFull;
        end
        default: begin
          retry_count++;
          lq[entry].state = LqRetry;
          lq[entry].wake  = cycle + longint'(random_range(1, 6));
        end
      endcase
    end

    // shift the pipe; the AG load is snapshotted before this cycle's store
    stage_dc2 = stage_dc1;
    stage_dc1 = stage_ag;
    stage_dc1.dc1_hit = 0;
    if (stage_dc1.valid) stage_dc1.expected = reference_word(stage_dc1.addr);
    if (stage_dc2.valid) stage_dc2.dc1_hit = load_dc1_hit;
    else if (load_dc1_hit) fail("load_dc1_hit without a load in DC1");

    // store acceptance
    if (store_valid && store_ready) begin
      store_count++;
      for (int b = 0; b < 8; b++)
      if (store_mask[b]) reference[longint'(store_addr)+longint'(b)] = store_data[b*8+:8];
    end

    // hang detection
    for (int i = 0; i < LqSize; i++)
      if (lq[i].state != LqFree && cycle - lq[i].born > Timeout) begin
        fail($sformatf("load %h stuck in state %0d", lq[i].addr, lq[i].state));
        $display(
            "DEBUG job %0d sb %0d addr %h mask %h clean %0d mshr busy %b wbb busy %b filled %b",
            dut.u_ctrl.job_state_reg, dut.u_ctrl.sb_valid_reg, {dut.u_ctrl.sb_addr_reg, 3'b0},
            dut.u_ctrl.sb_mask_reg, dut.u_ctrl.clean_state_reg, dut.mshr_busy, dut.wbb_busy,
            dut.mshr_filled);
        lq[i].state = LqFree;
      end

    // new loads
    if (loads_enabled && chance(new_load_pct)) begin
      for (int i = 0; i < LqSize; i++)
      if (lq[i].state == LqFree) begin
        lq[i].state = LqReady;
        lq[i].addr  = random_address();
        lq[i].born  = cycle;
        break;
      end
    end

    // next load request, skipped for a cycle after a starve request
    stage_ag.valid = 0;
    if (chance(load_pct) && !starve) begin
      int candidates[$];
      for (int i = 0; i < LqSize; i++)
      if (lq[i].state == LqReady || (lq[i].state == LqFull && mshr_free) ||
            (lq[i].state == LqRetry && lq[i].wake <= cycle))
        candidates.push_back(i);
      if (candidates.size() > 0) begin
        int entry;
        entry = candidates[random_range(0, candidates.size()-1)];
        lq[entry].state = LqPipe;
        stage_ag.valid = 1;
        stage_ag.entry = entry;
        stage_ag.addr = lq[entry].addr;
      end
    end
    load_valid <= stage_ag.valid;
    load_addr  <= stage_ag.valid ? 40'(stage_ag.addr) : 40'd0;

    // lead fills, which must change no load answer, half of them to lines
    // that no load uses
    lead_valid <= loads_enabled && chance(lead_pct);
    if (chance(50)) lead_line <= 34'(random_address() >> 6);
    else lead_line <= 34'({random_u32() & 32'h0FFF_FFFF, 6'(random_range(0, 63))});
    if (dut.lead_alloc) lead_alloc_count++;

    // next store, held until accepted
    if (!store_valid || store_ready) begin
      if (stores_enabled && clean_state == 0 && chance(store_pct)) begin
        logic [7:0] mask;
        case (random_range(
            0, 4
        ))
          0: mask = 8'hFF;
          1: mask = 8'h01 << random_range(0, 7);
          2: mask = 8'h03 << (2 * random_range(0, 3));
          3: mask = 8'h0F << (4 * random_range(0, 1));
          default: mask = 8'(random_range(1, 255));
        endcase
        store_valid <= 1'b1;
        store_addr  <= 40'(random_address());
        store_data  <= {random_u32(), random_u32()};
        store_mask  <= mask;
      end else begin
        store_valid <= 1'b0;
      end
    end

    // clean sequence
    case (clean_state)
      1:
      if (!store_valid || store_ready) begin
        store_valid <= 1'b0;
        clean_req   <= 1'b1;
        clean_state = 2;
      end
      2:
      if (clean_done) begin
        clean_count++;
        compare_memory("after a clean");
        clean_req <= 1'b0;
        clean_state = 3;
      end
      3: if (!clean_done) clean_state = 0;
      default: begin
      end
    endcase

    // reset request
    if (reset_request) begin
      reset_request = 0;
      reset_count++;
      reset_length = random_range(1, 3);
      rst_n <= 1'b0;
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    process_cycle();
  end

  // SEQUENCE
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic do_clean();
    longint start;
    start = cycle;
    clean_state = 1;
    while (clean_state != 0 && rst_n) begin
      @(posedge clk);
      if (cycle - start == Timeout) begin
        fail("clean did not finish");
        $display("DEBUG job %0d sb %0d clean %0d set %0d mshr busy %b filled %b wbb busy %b",
                 dut.u_ctrl.job_state_reg, dut.u_ctrl.sb_valid_reg, dut.u_ctrl.clean_state_reg,
                 dut.u_ctrl.clean_set_reg, dut.mshr_busy, dut.mshr_filled, dut.wbb_busy);
        $finish;
      end
    end
  endtask

  initial begin
    int drained;
    if (!$value$plusargs("seed=%d", seed)) seed = SEED;
    rng_state = longint'(seed) * 64'h9E3779B97F4A7C15 + 64'd7;
    errors = 0;
    cycle = 0;
    reset_cycles = 0;
    reset_request = 0;
    reset_length = 2;
    clean_state = 0;
    stores_enabled = 1;
    loads_enabled = 1;
    build_pool();
    set_phase(0);
    rst_n = 1'b0;
    load_valid = 1'b0;
    load_addr = 40'd0;
    lead_valid = 1'b0;
    lead_line = 34'd0;
    store_valid = 1'b0;
    store_addr = 40'd0;
    store_data = 64'd0;
    store_mask = 8'd0;
    clean_req = 1'b0;
    for (int i = 0; i < LqSize; i++) lq[i].state = LqFree;

    for (int round = 0; round < 2; round++) begin
      for (int phase = 0; phase < NumPhases; phase++) begin
        set_phase(phase);
        wait_cycles(PHASE_CYCLES / 2);
        // reset in mid-traffic in some phases
        if ((phase + round) % 3 == 1) begin
          reset_request = 1;
          wait_cycles(8);
        end
        wait_cycles(PHASE_CYCLES / 2);
        do_clean();
      end
    end

    // drain and final check
    loads_enabled  = 0;
    stores_enabled = 0;
    set_phase(0);
    read_error_pct = 0;
    drained = 0;
    for (int c = 0; c < Timeout && !drained; c++) begin
      @(posedge clk);
      drained = 1;
      for (int i = 0; i < LqSize; i++) if (lq[i].state != LqFree) drained = 0;
    end
    if (!drained) fail("loads did not drain");
    wait_cycles(10);
    do_clean();
    wait_cycles(400);
    if (!idle) fail("cache not idle at the end");
    if (write_error_event_count != u_l2.write_error_count - write_error_base)
      fail($sformatf(
           "%0d write error events for %0d error responses",
           write_error_event_count,
           u_l2.write_error_count - write_error_base
           ));

    // coverage of the required cases
    if (full_count == 0) fail("no FULL response: every MSHR busy was not reached");
    if (secondary_count == 0) fail("no secondary miss");
    if (retry_count == 0) fail("no RETRY response");
    if (u_l2.aw_count == 0) fail("no dirty eviction");
    if (u_l2.raw_count == 0) fail("no read shortly after a writeback of its line");
    if (u_l2.read_error_count == 0 || fault_count == 0) fail("no read error reached a load");
    if (u_l2.write_error_count == 0) fail("no write error");
    if (fill_error_event_count == 0) fail("no committed store was dropped by a read error");
    if (u_l2.interleave_count == 0) fail("no interleaved read beats");
    if (clean_count < 2) fail("too few cleans");
    if (reset_count == 0 || first_access_count == 0) fail("no reset in mid-traffic");
    if (starve_count == 0) fail("no starve request");
    if (lead_alloc_count == 0) fail("no lead fill took an MSHR");

    errors += u_l2.errors;
    $display(
        "dcache NUM_MSHRS=%0d seed=%0d: %0d cycles, %0d hits, %0d misses, %0d secondary, %0d full, %0d retry, %0d faults, %0d stores, %0d writebacks, %0d read-after-writeback, %0d fill error events, %0d write errors, %0d cleans, %0d resets, %0d starves, %0d lead fills",
        NUM_MSHRS, seed, cycle, hit_count, miss_count, secondary_count, full_count, retry_count,
        fault_count, store_count, u_l2.aw_count, u_l2.raw_count, fill_error_event_count,
        u_l2.write_error_count, clean_count, reset_count, starve_count, lead_alloc_count);
    if (errors == 0) $display("RESULT PASS");
    else $display("RESULT FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
