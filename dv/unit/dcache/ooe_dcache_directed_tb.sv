// Directed data-cache tests of merging, victim order, reset, refills, tag writes and no-fill loads.
module ooe_dcache_directed_tb
  import ooe_dcache_tb_pkg::*;
#(
    parameter int NUM_MSHRS = 8,
    parameter int SEED = 1
);

  localparam int Ways = 8;
  localparam int WaitLimit = 2000;
  localparam int FillDelay = 200;
  localparam int LeadReserve = 1;

  // LOAD STATUS
  localparam logic [1:0] StatusHit = 2'd0;
  localparam logic [1:0] StatusMiss = 2'd1;
  localparam logic [1:0] StatusFull = 2'd2;
  localparam logic [1:0] StatusRetry = 2'd3;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic         rst_n;
  logic         load_valid;
  logic         load_no_fill;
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

  // L2 KNOBS
  int           ready_pct = 100;
  int           beat_pct = 100;
  int           read_delay_min = 2;
  int           read_delay_max = 6;
  int           write_delay_min = 2;
  int           write_delay_max = 6;
  int           read_error_pct = 0;
  int           write_error_pct = 0;

  // DUT AND L2
  ooe_dcache #(
      .NUM_MSHRS   (NUM_MSHRS),
      .LEAD_RESERVE(LeadReserve)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .load_valid       (load_valid),
      .load_no_fill     (load_no_fill),
      .load_addr        (load_addr),
      .load_dc1_hit     (load_dc1_hit),
      .load_resp_valid  (load_resp_valid),
      .load_resp_status (load_resp_status),
      .load_resp_data   (load_resp_data),
      .load_resp_mshr   (load_resp_mshr),
      .lead_valid       (lead_valid),
      .lead_line        (lead_line),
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
      .SEED        (SEED + 2000)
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

  // RESULTS
  string           test_name;
  int              errors;
  int              passed;
  int              failed;
  longint          cycle;

  // REFERENCE MEMORY
  byte unsigned    reference         [longint unsigned];

  // BUS MONITOR
  int              reads_of_line     [longint unsigned];
  int              read_id_of_line   [longint unsigned];
  longint          read_cycle_of_line[longint unsigned];
  int              writes_of_line    [longint unsigned];
  int              read_count;
  int              write_count;
  bit              fill_seen         [NUM_MSHRS];
  bit              beat_seen         [NUM_MSHRS];
  longint          first_beat_cycle  [NUM_MSHRS];

  // INSTALL MONITOR
  // The victim check needs the way each line went to. It is taken from the
  // tag-array write port, and the expected victim comes from the model below.
  bit              install_seen;
  int              install_set;
  int              install_way;
  longint unsigned install_tag;
  int              install_meets_hit;
  longint unsigned installed_tag     [int];

  // VICTIM WATCH
  // Loads to the line being replaced are classed at their address stage by
  // the sequencer's fill progress and checked when they answer.
  localparam logic [2:0] JobVictim = 3'd3;
  localparam logic [2:0] JobFill = 3'd5;
  typedef struct {
    longint unsigned address;
    bit              window;
  } watched_load_t;
  bit              victim_watch;
  int              victim_set;
  int              victim_way;
  longint unsigned victim_line;
  watched_load_t   watched_loads   [$];
  int              window_loads;
  int              window_hits;
  int              in_flight_loads;
  int              in_flight_hits;

  // TAG WRITE WATCH
  // The store test places a store against the tag write of one fill, taken
  // from the tag-array write port like the install monitor.
  int              watch_set;
  longint unsigned watch_tag;
  longint          watch_write_cycle;
  longint          last_load_cycle;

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

  function automatic void fail(string message);
    errors++;
    if (errors < 20) $display("TB ERROR %s cycle %0d: %s", test_name, cycle, message);
  endfunction

  function automatic byte unsigned reference_byte(longint unsigned address);
    if (reference.exists(address)) return reference[address];
    return u_l2.read_byte(address);
  endfunction

  function automatic logic [63:0] reference_word(longint unsigned address);
    logic [63:0] word;
    for (int b = 0; b < 8; b++) word[b*8+:8] = reference_byte((address & ~64'd7) + longint'(b));
    return word;
  endfunction

  function automatic longint unsigned line_address(longint unsigned tag, int set);
    return (tag << 12) | (longint'(set) << 6);
  endfunction

  // TREE PLRU MODEL
  // Seven node bits per set in heap order. Node 1 is the root, way bit 2
  // chooses its subtree and way bit 0 the leaf. A node bit names the subtree
  // that was used less recently, so the victim walk follows the bits.
  bit [7:1] tree[64];

  function automatic void tree_touch(int set, int way);
    int node = 1;
    for (int level = 2; level >= 0; level--) begin
      int side = (way >> level) & 1;
      tree[set][node] = side == 0;
      node = 2 * node + side;
    end
  endfunction

  function automatic int tree_victim(int set);
    int node = 1;
    int way = 0;
    for (int level = 0; level < 3; level++) begin
      int side = int'(tree[set][node]);
      way  = 2 * way + side;
      node = 2 * node + side;
    end
    return way;
  endfunction

  // MONITORS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (arvalid && arready) begin
        longint unsigned line;
        line = longint'(araddr) >> 6;
        if (!reads_of_line.exists(line)) reads_of_line[line] = 0;
        reads_of_line[line]++;
        read_id_of_line[line] = int'(arid);
        read_cycle_of_line[line] = cycle;
        read_count++;
      end
      if (awvalid && awready) begin
        longint unsigned line;
        line = longint'(awaddr) >> 6;
        if (!writes_of_line.exists(line)) writes_of_line[line] = 0;
        writes_of_line[line]++;
        write_count++;
      end
      if (rvalid && rready && int'(rid) < NUM_MSHRS && !beat_seen[rid]) begin
        beat_seen[rid] = 1;
        first_beat_cycle[rid] = cycle;
      end
      if (fill_valid && int'(fill_mshr) < NUM_MSHRS) fill_seen[fill_mshr] = 1;
      if (dut.u_tags.write_enable && dut.u_tags.write_tag_enable && dut.u_tags.write_valid) begin
        install_seen = 1;
        install_set = int'(dut.u_tags.write_set);
        install_way = int'(dut.u_tags.write_way);
        install_tag = longint'(dut.u_tags.write_tag);
        installed_tag[install_set*Ways+install_way] = install_tag;
        if (load_dc1_hit) install_meets_hit++;
        if (install_set == watch_set && install_tag == watch_tag && watch_write_cycle < 0)
          watch_write_cycle = cycle;
      end
      if (load_valid) last_load_cycle = cycle;
      if (victim_watch) watch_victim_loads();
    end
  end

  // A load is in the window when at least one data write of the fill into
  // the victim way is done and the tag write is still ahead. A load that is
  // in DC1 during the first data write read its tag and data just before it.
  function automatic void watch_victim_loads();
    bit fill_here;
    bit window;
    fill_here = dut.u_ctrl.job_state_reg == JobFill && int'(dut.u_ctrl.job_set_reg) == victim_set &&
        int'(dut.u_ctrl.job_way_reg) == victim_way;
    window = fill_here && dut.u_ctrl.chunk_reg >= 3'd1 && dut.u_ctrl.chunk_reg <= 3'd3;

    if (load_resp_valid) begin
      watched_load_t done;
      if (watched_loads.size() == 0) begin
        fail("a response without a watched load");
      end else begin
        done = watched_loads.pop_front();
        if (load_resp_status == StatusHit) begin
          logic [63:0] expected;
          expected = reference_word(done.address);
          if (done.window) window_hits++;
          if (load_resp_data !== expected)
            fail($sformatf(
                 "load %h hit with %h, expected %h (window %0d)",
                 done.address,
                 load_resp_data,
                 expected,
                 done.window
                 ));
        end
      end
    end

    if (dut.dc1_valid_reg && longint'(dut.dc1_line) == victim_line && fill_here &&
        dut.u_ctrl.chunk_reg == 3'd0 && dut.u_ctrl.array_write) begin
      in_flight_loads++;
      if (dut.load_dc1_hit) in_flight_hits++;
    end

    if (load_valid) begin
      watched_load_t issued;
      issued.address = longint'(load_addr);
      issued.window  = window && (longint'(load_addr) >> 6) == victim_line;
      watched_loads.push_back(issued);
      if (issued.window) window_loads++;
    end
  endfunction

  // DRIVERS, inputs change and outputs are read at the falling edge
  task automatic step();
    @(negedge clk);
  endtask

  task automatic clear_monitors();
    reads_of_line.delete();
    read_id_of_line.delete();
    read_cycle_of_line.delete();
    writes_of_line.delete();
    read_count   = 0;
    write_count  = 0;
    install_seen = 0;
    for (int i = 0; i < NUM_MSHRS; i++) begin
      fill_seen[i] = 0;
      beat_seen[i] = 0;
    end
  endtask

  task automatic apply_reset();
    step();
    rst_n        = 1'b0;
    load_valid   = 1'b0;
    load_no_fill = 1'b0;
    lead_valid   = 1'b0;
    store_valid  = 1'b0;
    clean_req    = 1'b0;
    repeat (2) step();
    rst_n = 1'b1;
    reference.delete();
    clear_monitors();
  endtask

  // One load through DC1 and DC2. The status is HIT, MISS, FULL or RETRY.
  task automatic load(input longint unsigned address, output logic [1:0] status,
                      output logic [63:0] data, output int mshr);
    int waited = 0;
    while (starve) step();
    load_valid = 1'b1;
    load_addr  = 40'(address);
    step();
    load_valid = 1'b0;
    while (!load_resp_valid && waited < 4) begin
      step();
      waited++;
    end
    if (!load_resp_valid) begin
      fail($sformatf("no response to the load of %h", address));
      status = 2'd3;
      data   = 64'd0;
      mshr   = 0;
    end else begin
      status = load_resp_status;
      data   = load_resp_data;
      mshr   = int'(load_resp_mshr);
    end
    step();
  endtask

  // Loads issued back to back with random one-cycle gaps. Responses return in
  // order, so each is matched to the oldest load without one.
  task automatic load_burst(input longint unsigned addresses[$], input int gap_pct,
                            output logic [1:0] statuses[$], output int mshrs[$]);
    int issued = 0;
    int pending = 0;
    int waited = 0;
    statuses.delete();
    mshrs.delete();
    while ((issued < addresses.size() || pending > 0) && waited < WaitLimit) begin
      if (load_resp_valid) begin
        statuses.push_back(load_resp_status);
        mshrs.push_back(int'(load_resp_mshr));
        pending--;
      end
      if (issued < addresses.size() && !starve && random_range(0, 99) >= gap_pct) begin
        load_valid = 1'b1;
        load_addr  = 40'(addresses[issued]);
        issued++;
        pending++;
      end else begin
        load_valid = 1'b0;
      end
      step();
      waited++;
    end
    load_valid = 1'b0;
    if (waited == WaitLimit) fail("a load burst did not finish");
  endtask

  // Loads until the line hits, waiting on each miss for its fill.
  task automatic load_until_hit(input longint unsigned address, output logic [63:0] data,
                                output int misses);
    logic [1:0] status;
    int mshr;
    int tries = 0;
    misses = 0;
    forever begin
      load(address, status, data, mshr);
      if (status == StatusHit) break;
      if (status == StatusMiss) begin
        int waited = 0;
        misses++;
        while (!fill_seen[mshr] && waited < WaitLimit) begin
          step();
          waited++;
        end
        fill_seen[mshr] = 0;
        if (waited == WaitLimit) fail($sformatf("no fill for the miss of %h", address));
      end else if (status == StatusFull) begin
        while (!mshr_free) step();
      end else begin
        repeat (3) step();
      end
      tries++;
      if (tries == 50) begin
        fail($sformatf("load of %h never hit", address));
        break;
      end
    end
  endtask

  task automatic check_load(input longint unsigned address);
    logic [63:0] data;
    int misses;
    load_until_hit(address, data, misses);
    if (data !== reference_word(address))
      fail($sformatf("load %h returned %h, expected %h", address, data, reference_word(address)));
  endtask

  // Presents one committed store and returns the cycle of its handshake.
  task automatic store(input longint unsigned address, input logic [63:0] value,
                       input logic [7:0] mask, output longint accepted);
    int waited = 0;
    store_valid = 1'b1;
    store_addr  = 40'(address & ~64'd7);
    store_data  = value;
    store_mask  = mask;
    while (!store_ready && waited < WaitLimit) begin
      step();
      waited++;
    end
    if (waited == WaitLimit) fail($sformatf("store to %h never accepted", address));
    accepted = cycle;
    step();
    store_valid = 1'b0;
    for (int b = 0; b < 8; b++)
      if (mask[b]) reference[(address&~64'd7)+longint'(b)] = value[b*8+:8];
  endtask

  task automatic clean();
    int waited = 0;
    clean_req = 1'b1;
    while (!clean_done && waited < 20 * WaitLimit) begin
      step();
      waited++;
    end
    if (!clean_done) fail("clean did not finish");
    clean_req = 1'b0;
    step();
    waited = 0;
    while (!idle && waited < WaitLimit) begin
      step();
      waited++;
    end
    if (!idle) fail("cache not idle after the clean");
  endtask

  function automatic void compare_line(longint unsigned line);
    for (int b = 0; b < LineBytes; b++) begin
      longint unsigned address;
      address = (line << 6) + longint'(b);
      if (u_l2.read_byte(address) != reference_byte(address)) begin
        fail($sformatf(
             "L2 byte %h is %h after the clean, expected %h",
             address,
             u_l2.read_byte(
                 address
             ),
             reference_byte(
                 address
             )
             ));
        break;
      end
    end
  endfunction

  task automatic begin_test(input string name);
    test_name = name;
    errors = 0;
    ready_pct = 100;
    beat_pct = 100;
    read_delay_min = 2;
    read_delay_max = 6;
    write_delay_min = 2;
    write_delay_max = 6;
    read_error_pct = 0;
    write_error_pct = 0;
    apply_reset();
  endtask

  task automatic end_test();
    errors += u_l2.errors;
    u_l2.errors = 0;
    if (errors == 0) begin
      passed++;
      $display("PASS %s", test_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", test_name, errors);
    end
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  // Stores to a line whose fill is outstanding merge into its MSHR, so the
  // one-entry store buffer frees long before the fill and the line is read
  // once. The written-back line carries the stores over the fill data.
  task automatic test_store_merge_into_mshr(input int set);
    longint unsigned line_base;
    logic [1:0] status;
    logic [63:0] data;
    int mshr;
    int waited;
    longint accepted[4];
    logic [7:0] masks[4] = '{8'hFF, 8'h0F, 8'h30, 8'h81};
    int words[4] = '{0, 3, 5, 3};

    begin_test($sformatf("store_merge_into_pending_fill_set%0d", set));
    line_base = line_address(longint'(random_u32() & 32'h0FFF_FFFF), set);
    read_delay_min = FillDelay;
    read_delay_max = FillDelay;

    load(line_base + 8, status, data, mshr);
    if (status != StatusMiss) fail("first load of the line did not miss");
    waited = 0;
    while (read_count == 0 && waited < 100) begin
      step();
      waited++;
    end

    for (int s = 0; s < 4; s++)
      store(line_base + longint'(words[s] * 8), {random_u32(), random_u32()}, masks[s],
            accepted[s]);

    // every store is taken before the first fill beat
    if (status == StatusMiss) begin
      if (beat_seen[mshr] && first_beat_cycle[mshr] <= accepted[3])
        fail($sformatf(
             "the last store waited for the fill (accepted at %0d, first beat at %0d)",
             accepted[3],
             first_beat_cycle[mshr]
             ));
      waited = 0;
      while (!fill_seen[mshr] && waited < WaitLimit) begin
        step();
        waited++;
      end
      if (!fill_seen[mshr]) fail("no fill for the pending line");
    end

    for (int word = 0; word < 8; word++) check_load(line_base + longint'(word * 8));
    if (reads_of_line[line_base>>6] != 1)
      fail($sformatf("line read %0d times, expected once", reads_of_line[line_base>>6]));

    clean();
    if (!writes_of_line.exists(line_base >> 6) || writes_of_line[line_base>>6] != 1)
      fail("the merged line was not written back exactly once");
    compare_line(line_base >> 6);
    end_test();
  endtask

  // Each round uses every resident line of the set in a random order, so the
  // tree state depends only on that order. A miss to a new line must then
  // replace the way that the model names.
  task automatic test_victim_order(input int set, input int rounds);
    longint unsigned resident[Ways];
    bit present[Ways];
    int filled;
    logic [63:0] data;
    int misses;

    begin_test($sformatf("victim_order_tree_plru_set%0d", set));
    for (int w = 0; w < Ways; w++) present[w] = 0;

    // fill the set
    filled = 0;
    for (int attempt = 0; attempt < 4 * Ways && filled < Ways; attempt++) begin
      longint unsigned tag;
      tag = longint'(random_u32() & 32'h0FFF_FFFF);
      install_seen = 0;
      load_until_hit(line_address(tag, set), data, misses);
      if (!install_seen || install_set != set || install_tag != tag) begin
        fail("no install seen for a missing line");
        continue;
      end
      present[install_way] = 1;
      resident[install_way] = tag;
      filled = 0;
      for (int w = 0; w < Ways; w++) filled += int'(present[w]);
    end
    if (filled < Ways) fail("the set never filled");

    for (int round = 0; round < rounds && errors == 0; round++) begin
      int order[Ways];
      longint unsigned tag;
      int expected;

      // use every way once
      for (int w = 0; w < Ways; w++) order[w] = w;
      for (int w = Ways - 1; w > 0; w--) begin
        int other = random_range(0, w);
        int swap = order[w];
        order[w] = order[other];
        order[other] = swap;
      end
      for (int i = 0; i < Ways; i++) begin
        load_until_hit(line_address(resident[order[i]], set), data, misses);
        if (misses != 0) fail($sformatf("resident line in way %0d missed", order[i]));
        tree_touch(set, order[i]);
      end

      // one new line
      expected = tree_victim(set);
      tag = longint'(random_u32() & 32'h0FFF_FFFF);
      install_seen = 0;
      load_until_hit(line_address(tag, set), data, misses);
      if (!install_seen || install_set != set || install_tag != tag) begin
        fail("no install seen for a missing line");
      end else begin
        if (install_way != expected)
          fail($sformatf(
               "round %0d: line went to way %0d, tree PLRU victim is way %0d",
               round,
               install_way,
               expected
               ));
        resident[install_way] = tag;
        tree_touch(set, install_way);
      end
    end
    end_test();
  endtask

  // Loads to one set run back to back with gaps while fills of another set
  // install, so hit and fill updates of the tree meet in one cycle. Every hit
  // still counts, and the next new line of the loaded set must go to the way
  // that the model names.
  task automatic test_victim_order_under_fills(input int set, input int other_set,
                                               input int rounds);
    longint unsigned resident[Ways];
    bit present[Ways];
    int filled;
    logic [63:0] data;
    int misses;
    int checked;

    begin_test($sformatf("victim_order_under_fills_set%0d", set));
    for (int w = 0; w < Ways; w++) present[w] = 0;

    // fill the set, then use every way once
    filled = 0;
    for (int attempt = 0; attempt < 4 * Ways && filled < Ways; attempt++) begin
      longint unsigned tag;
      tag = longint'(random_u32() & 32'h0FFF_FFFF);
      install_seen = 0;
      load_until_hit(line_address(tag, set), data, misses);
      if (!install_seen || install_set != set || install_tag != tag) continue;
      present[install_way] = 1;
      resident[install_way] = tag;
      filled = 0;
      for (int w = 0; w < Ways; w++) filled += int'(present[w]);
    end
    if (filled < Ways) fail("the set never filled");
    for (int w = 0; w < Ways; w++) begin
      load_until_hit(line_address(resident[w], set), data, misses);
      tree_touch(set, w);
    end

    checked = 0;
    install_meets_hit = 0;
    for (int round = 0; round < rounds && errors == 0; round++) begin
      longint unsigned addresses[$];
      int ways[$];
      logic [1:0] statuses[$];
      int mshrs[$];
      longint unsigned tag;
      int expected;
      int waited;

      // new lines of the other set first, then hits on this set
      addresses.delete();
      ways.delete();
      for (int i = 0; i < 2; i++) begin
        addresses.push_back(line_address(longint'(random_u32() & 32'h0FFF_FFFF), other_set));
        ways.push_back(-1);
      end
      for (int i = 0; i < 24; i++) begin
        int way = random_range(0, Ways - 1);
        addresses.push_back(line_address(resident[way], set) | longint'(random_range(0, 7) * 8));
        ways.push_back(way);
      end
      load_burst(addresses, 35, statuses, mshrs);
      if (statuses.size() != addresses.size()) begin
        fail("responses missing in a load burst");
        break;
      end
      foreach (statuses[i]) begin
        if (ways[i] >= 0 && statuses[i] == StatusHit) tree_touch(set, ways[i]);
        if (ways[i] >= 0 && statuses[i] == StatusMiss)
          fail($sformatf("resident line in way %0d missed", ways[i]));
      end

      // let the other set's fills finish
      waited = 0;
      while (!idle && waited < WaitLimit) begin
        step();
        waited++;
      end
      repeat (10) step();

      // one new line of this set
      expected = tree_victim(set);
      tag = longint'(random_u32() & 32'h0FFF_FFFF);
      install_seen = 0;
      load_until_hit(line_address(tag, set), data, misses);
      if (!install_seen || install_set != set || install_tag != tag) begin
        fail("no install seen for a missing line");
      end else begin
        if (install_way != expected)
          fail($sformatf(
               "round %0d: line went to way %0d, tree PLRU victim is way %0d",
               round,
               install_way,
               expected
               ));
        resident[install_way] = tag;
        tree_touch(set, install_way);
        checked++;
      end
    end
    if (checked < rounds && errors == 0) fail("rounds were skipped");
    if (install_meets_hit == 0) fail("no fill met a load hit");
    $display("  %0d rounds, %0d fills met a load hit", checked, install_meets_hit);
    end_test();
  endtask

  // After reset the cache holds no line, so a clean writes nothing back and
  // lines that are only read leave without a writeback, also after a reset
  // that dropped dirty lines.
  task automatic test_reset_leaves_nothing_dirty(input int set);
    logic [63:0] data;
    int misses;
    longint accepted;

    begin_test("clean_after_reset_writes_nothing");
    clean();
    if (write_count != 0) fail($sformatf("%0d writebacks from an empty cache", write_count));
    end_test();

    begin_test($sformatf("read_lines_evict_clean_set%0d", set));
    for (int i = 0; i < 3 * Ways; i++)
      load_until_hit(line_address(longint'(random_u32() & 32'h0FFF_FFFF), set), data, misses);
    clean();
    if (write_count != 0) fail($sformatf("%0d writebacks of lines never written", write_count));
    end_test();

    begin_test($sformatf("dirty_lines_lost_at_reset_set%0d", set));
    for (int i = 0; i < Ways; i++) begin
      longint unsigned address;
      address = line_address(longint'(random_u32() & 32'h0FFF_FFFF), set);
      load_until_hit(address, data, misses);
      store(address, {random_u32(), random_u32()}, 8'hFF, accepted);
    end
    repeat (20) step();
    apply_reset();
    for (int i = 0; i < 3 * Ways; i++)
      load_until_hit(line_address(longint'(random_u32() & 32'h0FFF_FFFF), set), data, misses);
    clean();
    if (write_count != 0) fail($sformatf("%0d writebacks after the reset", write_count));
    end_test();
  endtask

  // A clean victim is replaced while loads to its old line keep coming. The
  // fill's data writes can only take cycles without a load, so loads with
  // random gaps fall between the first and the last of its four writes. Any
  // hit must return the old line's word, and the loads pick words that the
  // fill has already overwritten. The L2 timing does not set the window,
  // because a fill starts writing only after its fourth beat is in.
  task automatic test_clean_victim_during_fill(input int set, input int rounds);
    longint unsigned resident[Ways];
    int filled;
    logic [63:0] data;
    int misses;

    begin_test($sformatf("load_to_clean_victim_during_fill_set%0d", set));
    read_delay_min = 20;
    read_delay_max = 40;
    beat_pct = 50;
    window_loads = 0;
    window_hits = 0;
    in_flight_loads = 0;
    in_flight_hits = 0;

    // fill the set
    filled = 0;
    for (int attempt = 0; attempt < 4 * Ways && filled < Ways; attempt++) begin
      longint unsigned tag;
      tag = longint'(random_u32() & 32'h0FFF_FFFF);
      install_seen = 0;
      load_until_hit(line_address(tag, set), data, misses);
      if (!install_seen || install_set != set || install_tag != tag) continue;
      resident[install_way] = tag;
      filled++;
    end
    if (filled < Ways) fail("the set never filled");

    for (int round = 0; round < rounds && errors == 0; round++) begin
      int order[Ways];
      int expected;
      longint unsigned new_tag;
      longint unsigned new_line;
      logic [1:0] status;
      int mshr;
      int waited;

      // use every way once, so the tree names the victim
      for (int w = 0; w < Ways; w++) order[w] = w;
      for (int w = Ways - 1; w > 0; w--) begin
        int other = random_range(0, w);
        int swap = order[w];
        order[w] = order[other];
        order[other] = swap;
      end
      for (int i = 0; i < Ways; i++) begin
        load_until_hit(line_address(resident[order[i]], set), data, misses);
        if (misses != 0) fail($sformatf("resident line in way %0d missed", order[i]));
        tree_touch(set, order[i]);
      end
      expected = tree_victim(set);
      victim_set = set;
      victim_way = expected;
      victim_line = line_address(resident[expected], set) >> 6;

      // miss to a new line of the set
      new_tag = longint'(random_u32() & 32'h0FFF_FFFF);
      new_line = line_address(new_tag, set) >> 6;
      for (int word = 0; word < 8; word++) begin
        logic [63:0] new_word;
        logic [63:0] old_word;
        new_word = reference_word((new_line << 6) + longint'(word * 8));
        old_word = reference_word((victim_line << 6) + longint'(word * 8));
        if (new_word === old_word) fail($sformatf("word %0d of the new line equals the old", word));
      end
      load(new_line << 6, status, data, mshr);
      if (status != StatusMiss) fail("the new line did not miss");

      // wait for the victim choice
      waited = 0;
      while (!(dut.u_ctrl.job_state_reg == JobVictim && int'(dut.u_ctrl.install_set) == set) &&
             waited < WaitLimit) begin
        step();
        waited++;
      end
      if (waited == WaitLimit) begin
        fail("the fill never chose its victim");
        break;
      end
      if (int'(dut.u_ctrl.fill_way) != expected)
        fail($sformatf(
             "fill chose way %0d, tree PLRU victim is way %0d", dut.u_ctrl.fill_way, expected));
      if (!dut.u_tags.valid_reg[set*Ways+expected] || dut.u_tags.dirty_reg[set*Ways+expected])
        fail("the victim is not a clean valid line");

      // loads to the victim until the fill is installed
      victim_watch = 1;
      waited = 0;
      while (!fill_seen[mshr] && waited < WaitLimit) begin
        int written;
        written = int'(dut.u_ctrl.chunk_reg);
        if (dut.u_ctrl.job_state_reg != JobFill || written == 0) written = 1;
        if (!starve && random_range(0, 99) >= 40) begin
          load_valid = 1'b1;
          load_addr  = 40'((victim_line << 6) + longint'(random_range(0, 2 * written - 1) * 8));
        end else begin
          load_valid = 1'b0;
        end
        step();
        waited++;
      end
      load_valid = 1'b0;
      repeat (3) step();
      victim_watch = 0;
      if (waited == WaitLimit) fail("the new line was never installed");
      if (watched_loads.size() != 0) fail("a watched load got no response");
      watched_loads.delete();
      fill_seen[mshr] = 0;

      // both lines read back, the victim from the L2
      waited = 0;
      while (!idle && waited < WaitLimit) begin
        step();
        waited++;
      end
      for (int word = 0; word < 8; word++) begin
        check_load((new_line << 6) + longint'(word * 8));
        check_load((victim_line << 6) + longint'(word * 8));
      end

      // the victim came back into another way
      for (int w = 0; w < Ways; w++) resident[w] = installed_tag[set*Ways+w];
      if (resident[expected] != new_tag) fail("the new line is not in the victim way");
    end
    if (window_loads == 0) fail("no load met the fill between its first and last data write");
    if (in_flight_loads == 0) fail("no load was in DC1 at the first data write");
    $display("  %0d loads in the window (%0d hits), %0d in DC1 at the first write (%0d hits)",
             window_loads, window_hits, in_flight_loads, in_flight_hits);
    end_test();
  endtask

  // A committed store is accepted a few cycles before, in or after the tag
  // write of a fill into its own set. The store goes to the line being
  // installed, to the line being replaced, to a line in another way or to a
  // line of the set that is absent. Each case starts from a clean, fully
  // valid set with a known tree, so the victim and the fill timing are fixed,
  // and the store is placed by the fill's latency measured without a store.
  // Offsets are counted from the tag write seen at the tag-array port, and
  // every class must reach offsets -1, 0 and +1.
  localparam int StoreNewLine = 0;
  localparam int StoreOldLine = 1;
  localparam int StoreOtherWay = 2;
  localparam int StoreMiss = 3;
  localparam int StoreClasses = 4;
  localparam int OffsetLow = -4;
  localparam int OffsetHigh = 2;

  function automatic string store_class_name(int kind);
    case (kind)
      StoreNewLine: return "new line";
      StoreOldLine: return "old line";
      StoreOtherWay: return "other way";
      default: return "miss";
    endcase
  endfunction

  function automatic bit set_holds(int set, longint unsigned tag);
    for (int w = 0; w < Ways; w++)
      if (dut.u_tags.valid_reg[set*Ways+w] && installed_tag[set*Ways+w] == tag) return 1;
    return 0;
  endfunction

  function automatic longint unsigned absent_tag(int set, longint unsigned other);
    longint unsigned tag;
    do tag = longint'(random_u32() & 32'h0FFF_FFFF); while (set_holds(set, tag) || tag == other);
    return tag;
  endfunction

  function automatic void check_set_tags(int set);
    for (int w = 0; w < Ways; w++)
      for (int v = w + 1; v < Ways; v++)
        if (dut.u_tags.valid_reg[set*Ways+w] && dut.u_tags.valid_reg[set*Ways+v] &&
            installed_tag[set*Ways+w] == installed_tag[set*Ways+v])
          fail($sformatf("ways %0d and %0d both hold tag %h", w, v, installed_tag[set*Ways+w]));
  endfunction

  task automatic wait_idle();
    int waited = 0;
    while (!idle && waited < WaitLimit) begin
      step();
      waited++;
    end
    if (!idle) fail("cache not idle");
  endtask

  // Every resident line is loaded once in a random order, so the tree names
  // the next victim. Returns that way.
  task automatic touch_set(input int set, output int victim);
    int order[Ways];
    logic [63:0] data;
    int misses;
    for (int w = 0; w < Ways; w++) order[w] = w;
    for (int w = Ways - 1; w > 0; w--) begin
      int other = random_range(0, w);
      int swap = order[w];
      order[w] = order[other];
      order[other] = swap;
    end
    for (int i = 0; i < Ways; i++) begin
      load_until_hit(line_address(installed_tag[set*Ways+order[i]], set), data, misses);
      tree_touch(set, order[i]);
    end
    victim = tree_victim(set);
  endtask

  task automatic test_store_meets_tag_write(input int set);
    longint unsigned touched[$];
    int reached[StoreClasses][int];
    int latency;
    int cases;
    int rounds_done;
    logic [63:0] data;
    int misses;

    begin_test($sformatf("store_meets_fill_tag_write_set%0d", set));
    read_delay_min = 8;
    read_delay_max = 8;
    write_delay_min = 4;
    write_delay_max = 4;
    watch_set = set;
    latency = -1;
    cases = 0;
    rounds_done = 0;

    // fill the set
    for (int attempt = 0; attempt < 4 * Ways; attempt++) begin
      int filled = 0;
      for (int w = 0; w < Ways; w++) filled += int'(dut.u_tags.valid_reg[set*Ways+w]);
      if (filled == Ways) break;
      load_until_hit(line_address(absent_tag(set, 0), set), data, misses);
    end
    for (int w = 0; w < Ways; w++)
      if (!dut.u_tags.valid_reg[set*Ways+w]) fail("the set never filled");

    // one calibration fill, then every class at every offset
    for (int round = -1; round < StoreClasses * (OffsetHigh - OffsetLow + 1) && errors == 0;
         round++) begin
      int kind;
      int offset;
      int victim;
      int other_way;
      longint unsigned new_tag;
      longint unsigned old_tag;
      longint unsigned store_line;
      longint unsigned store_word;
      logic [1:0] status;
      int mshr;
      longint accepted;
      int measured;
      int errors_before;

      errors_before = errors;
      measured = 0;
      kind = (round < 0) ? -1 : round % StoreClasses;
      offset = (round < 0) ? 0 : OffsetLow + round / StoreClasses;

      // clean set with a known victim
      clean();
      touch_set(set, victim);
      old_tag = installed_tag[set*Ways+victim];
      new_tag = absent_tag(set, 0);
      do other_way = random_range(0, Ways - 1); while (other_way == victim);
      case (kind)
        StoreNewLine: store_line = line_address(new_tag, set) >> 6;
        StoreOldLine: store_line = line_address(old_tag, set) >> 6;
        StoreOtherWay: store_line = line_address(installed_tag[set*Ways+other_way], set) >> 6;
        default: store_line = line_address(absent_tag(set, new_tag), set) >> 6;
      endcase
      store_word = (store_line << 6) + longint'(random_range(0, 7) * 8);
      touched.push_back(line_address(new_tag, set) >> 6);
      touched.push_back(line_address(old_tag, set) >> 6);
      if (kind >= 0) touched.push_back(store_line);

      // the miss that refills the victim
      watch_tag = new_tag;
      watch_write_cycle = -1;
      load(line_address(new_tag, set) + longint'(random_range(0, 7) * 8), status, data, mshr);
      if (status != StatusMiss) fail("the new line did not miss");

      if (round < 0) begin
        wait_idle();
        if (watch_write_cycle < 0) begin
          fail("no tag write for the calibration fill");
          break;
        end
        latency = int'(watch_write_cycle - last_load_cycle);
      end else begin
        longint target;
        logic [7:0] mask;
        target = last_load_cycle + longint'(latency + offset);
        if (cycle > target) fail($sformatf("offset %0d is already past", offset));
        while (cycle < target) step();
        do mask = 8'(random_u32()); while (mask == 8'h00);
        store(store_word, {random_u32(), random_u32()}, mask, accepted);
        wait_idle();
        if (watch_write_cycle < 0) begin
          fail("no tag write for the new line");
        end else begin
          measured = int'(accepted - watch_write_cycle);
          if (!reached[kind].exists(measured)) reached[kind][measured] = 0;
          reached[kind][measured]++;
        end
        if (installed_tag[set*Ways+victim] != new_tag)
          fail($sformatf("the new line did not go to way %0d, the tree victim", victim));
        cases++;
      end

      // every word of the three lines, then the L2 after a clean
      for (int word = 0; word < 8; word++) begin
        check_load((line_address(new_tag, set)) + longint'(word * 8));
        check_load((line_address(old_tag, set)) + longint'(word * 8));
        if (kind >= 0) check_load((store_line << 6) + longint'(word * 8));
      end
      check_set_tags(set);
      clean();
      foreach (touched[i]) compare_line(touched[i]);
      check_set_tags(set);
      if (errors != errors_before && kind >= 0)
        $display("  failing case: %s store, offset %0d, accepted at %0d of the tag write",
                 store_class_name(kind), offset, measured);
      if (errors == 0) rounds_done = round + 1;
    end
    if (rounds_done != StoreClasses * (OffsetHigh - OffsetLow + 1))
      fail($sformatf("%0d of %0d cases passed before the first failure", rounds_done,
                     StoreClasses * (OffsetHigh - OffsetLow + 1)));

    for (int kind = 0; kind < StoreClasses && rounds_done == cases; kind++) begin
      int row[int];
      string counts;
      row = reached[kind];
      counts = "";
      for (int offset = -1; offset <= 1; offset++)
        if (!row.exists(offset))
          fail($sformatf("no %s store accepted at offset %0d", store_class_name(kind), offset));
      for (int offset = OffsetLow; offset <= OffsetHigh; offset++)
        counts = {counts, $sformatf(" %0d:%0d", offset, row.exists(offset) ? row[offset] : 0)};
      $display("  %s stores, offset:count%s", store_class_name(kind), counts);
    end
    $display("  %0d cases, tag write %0d cycles after the miss", cases, latency);
    watch_set = -1;
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // NO-FILL LOADS
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned address;
    bit              no_fill;
    int              gap;      // idle cycles before the request
  } request_t;

  typedef struct {
    longint unsigned address;
    bit              no_fill;
    longint          issued;
    logic [1:0]      status;
    logic [63:0]     data;
    int              mshr;
    bit              dc1_hit;
  } answer_t;

  function automatic request_t request(longint unsigned address, bit no_fill, int gap);
    request_t made;
    made.address = address;
    made.no_fill = no_fill;
    made.gap     = gap;
    return made;
  endfunction

  function automatic string status_name(logic [1:0] status);
    case (status)
      StatusHit: return "HIT";
      StatusMiss: return "MISS";
      StatusFull: return "FULL";
      default: return "RETRY";
    endcase
  endfunction

  function automatic string answer_name(answer_t answer);
    if (answer.status == StatusMiss) return $sformatf("MISS on MSHR %0d", answer.mshr);
    return status_name(answer.status);
  endfunction

  // Responses return in order, so each is matched to the oldest request
  // without one. A request waits past its gap while starve is high.
  task automatic run_loads(input request_t requests[$], output answer_t answers[$]);
    answer_t pending[$];
    bit dc1_hit_before;
    int next;
    int idle_cycles;
    int waited;
    answers.delete();
    dc1_hit_before = 0;
    next = 0;
    idle_cycles = 0;
    waited = 0;
    while ((next < requests.size() || pending.size() > 0) && waited < WaitLimit) begin
      if (load_resp_valid) begin
        if (pending.size() == 0) begin
          fail("a load response without a request");
        end else begin
          answer_t done;
          done = pending.pop_front();
          done.status = load_resp_status;
          done.data = load_resp_data;
          done.mshr = int'(load_resp_mshr);
          done.dc1_hit = dc1_hit_before;
          answers.push_back(done);
        end
      end
      dc1_hit_before = load_dc1_hit;

      load_valid = 1'b0;
      load_no_fill = 1'b0;
      if (next < requests.size()) begin
        if (idle_cycles < requests[next].gap || starve) begin
          idle_cycles++;
        end else begin
          answer_t sent;
          sent.address = requests[next].address;
          sent.no_fill = requests[next].no_fill;
          sent.issued  = cycle;
          pending.push_back(sent);
          load_valid   = 1'b1;
          load_no_fill = requests[next].no_fill;
          load_addr    = 40'(requests[next].address);
          next++;
          idle_cycles = 0;
        end
      end
      step();
      waited++;
    end
    load_valid   = 1'b0;
    load_no_fill = 1'b0;
    if (answers.size() != requests.size())
      fail($sformatf("%0d of %0d loads answered", answers.size(), requests.size()));
  endtask

  // Hit data comes from the reference memory. A MISS must name the MSHR
  // given, or any MSHR when that is negative.
  function automatic void check_answer(answer_t answer, logic [1:0] status, int mshr);
    string name;
    if (answer.no_fill) name = $sformatf("no-fill load %h", answer.address);
    else name = $sformatf("ordinary load %h", answer.address);
    if (answer.dc1_hit != (answer.status == StatusHit))
      fail($sformatf(
           "%s: load_dc1_hit %0d with %s", name, answer.dc1_hit, status_name(answer.status)));
    if (answer.status == StatusHit && answer.data !== reference_word(answer.address))
      fail($sformatf(
           "%s returned %h, expected %h", name, answer.data, reference_word(answer.address)));
    if (answer.status == StatusMiss && answer.mshr >= NUM_MSHRS)
      fail($sformatf("%s names MSHR %0d", name, answer.mshr));
    if (answer.status != status)
      fail($sformatf("%s answered %s, expected %s", name, answer_name(answer),
                     status_name(status)));
    else if (status == StatusMiss && mshr >= 0 && answer.mshr != mshr)
      fail($sformatf("%s waits on MSHR %0d, expected %0d", name, answer.mshr, mshr));
  endfunction

  function automatic int reads_of(longint unsigned line);
    return reads_of_line.exists(line) ? reads_of_line[line] : 0;
  endfunction

  function automatic void check_one_read(longint unsigned line, int mshr);
    if (reads_of(line) != 1)
      fail($sformatf("line %h read %0d times, expected once", line << 6, reads_of(line)));
    else if (read_id_of_line[line] != mshr)
      fail($sformatf(
           "line %h read with ID %0d, its miss named MSHR %0d",
           line << 6,
           read_id_of_line[line],
           mshr
           ));
  endfunction

  function automatic longint unsigned new_line_in(int set);
    longint unsigned line;
    line = line_address(longint'(random_u32() & 32'h0FFF_FFFF), set) >> 6;
    while (reads_of_line.exists(line))
      line = line_address(longint'(random_u32() & 32'h0FFF_FFFF), set) >> 6;
    return line;
  endfunction

  task automatic wait_fill(input int mshr);
    int waited = 0;
    while (!fill_seen[mshr] && waited < WaitLimit) begin
      step();
      waited++;
    end
    if (!fill_seen[mshr]) fail($sformatf("no fill from MSHR %0d", mshr));
    fill_seen[mshr] = 0;
  endtask

  // Stops at the first cycle that breaks the rule, to keep the log short.
  task automatic hold_quiet(input int cycles, input string after);
    for (int i = 0; i < cycles; i++) begin
      if (arvalid || !mshr_free || !idle) begin
        fail($sformatf(
             "the cache is busy %s (arvalid %0d, mshr_free %0d, idle %0d)",
             after,
             arvalid,
             mshr_free,
             idle
             ));
        break;
      end
      step();
    end
  endtask

  // Ordinary misses to new lines of consecutive sets, far enough apart that
  // each sees the one before it allocated. Returns the MSHR each one named.
  task automatic take_mshrs(input int set, input int count, output longint unsigned lines[$],
                            output int mshrs[$]);
    request_t requests[$];
    answer_t answers[$];
    bit named[NUM_MSHRS];
    lines.delete();
    mshrs.delete();
    for (int i = 0; i < NUM_MSHRS; i++) named[i] = 0;
    for (int i = 0; i < count; i++) begin
      lines.push_back(new_line_in((set + i) % 64));
      requests.push_back(request((lines[i] << 6) + longint'(random_range(0, 7) * 8), 1'b0, 4));
    end
    run_loads(requests, answers);
    foreach (answers[i]) begin
      check_answer(answers[i], StatusMiss, -1);
      if (answers[i].status == StatusMiss && answers[i].mshr < NUM_MSHRS) begin
        if (named[answers[i].mshr]) fail($sformatf("MSHR %0d named by two lines", answers[i].mshr));
        named[answers[i].mshr] = 1;
      end
      mshrs.push_back(answers[i].mshr);
    end
  endtask

  task automatic release_mshrs(input longint unsigned lines[$], input int mshrs[$]);
    foreach (mshrs[i]) begin
      if (mshrs[i] >= NUM_MSHRS) continue;
      wait_fill(mshrs[i]);
      check_one_read(lines[i], mshrs[i]);
    end
    wait_idle();
  endtask

  // An ordinary load of a line that only no-fill loads have touched must
  // miss, read the line once and then hit on every word.
  task automatic fill_normally(input longint unsigned line);
    logic [1:0] status;
    logic [63:0] data;
    int mshr;
    load((line << 6) + longint'(random_range(0, 7) * 8), status, data, mshr);
    if (status != StatusMiss) begin
      fail($sformatf(
           "ordinary load of line %h answered %s, expected MISS", line << 6, status_name(status)));
      return;
    end
    wait_fill(mshr);
    check_one_read(line, mshr);
    for (int word = 0; word < 8; word++) check_load((line << 6) + longint'(word * 8));
    if (reads_of(line) != 1) fail($sformatf("line %h read again after its fill", line << 6));
  endtask

  // No-fill loads that hit return their word, including a stored one, and
  // read nothing from the L2.
  task automatic test_no_fill_hit(input int set);
    longint unsigned line;
    longint accepted;
    request_t requests[$];
    answer_t answers[$];
    int reads_before;

    begin_test($sformatf("no_fill_hit_set%0d", set));
    line = new_line_in(set);
    check_load(line << 6);
    store((line << 6) + 24, {random_u32(), random_u32()}, 8'h3C, accepted);
    wait_idle();
    reads_before = read_count;

    for (int word = 0; word < 8; word++)
      requests.push_back(request((line << 6) + longint'(word * 8), 1'b1, random_range(0, 1)));
    requests.push_back(request((line << 6) + 24, 1'b0, 0));
    requests.push_back(request((line << 6) + 24, 1'b1, 0));
    run_loads(requests, answers);
    foreach (answers[i]) check_answer(answers[i], StatusHit, -1);
    if (read_count != reads_before)
      fail($sformatf("%0d line reads during no-fill hits", read_count - reads_before));
    end_test();
  endtask

  // No-fill misses of an absent line retry and leave every MSHR free, so
  // NUM_MSHRS ordinary misses then take an MSHR each and one more is FULL.
  task automatic test_no_fill_miss_takes_no_mshr(input int set);
    longint unsigned line;
    longint unsigned lines[$];
    int mshrs[$];
    request_t requests[$];
    answer_t answers[$];

    begin_test($sformatf("no_fill_miss_takes_no_mshr_set%0d", set));
    read_delay_min = FillDelay;
    read_delay_max = FillDelay;
    line = new_line_in(set);

    for (int i = 0; i < 6; i++)
      requests.push_back(request(
                         (line << 6) + longint'(random_range(0, 7) * 8), 1'b1, random_range(0, 2)));
    run_loads(requests, answers);
    foreach (answers[i]) check_answer(answers[i], StatusRetry, -1);
    hold_quiet(40, "after no-fill misses alone");

    // every MSHR still free
    take_mshrs(set + 1, NUM_MSHRS, lines, mshrs);
    requests.delete();
    requests.push_back(request(new_line_in((set + 1 + NUM_MSHRS) % 64) << 6, 1'b0, 4));
    run_loads(requests, answers);
    foreach (answers[i]) check_answer(answers[i], StatusFull, -1);
    release_mshrs(lines, mshrs);
    if (reads_of(line) != 0) fail("the no-fill line was read");

    fill_normally(line);
    end_test();
  endtask

  // While a line is being filled, no-fill loads of it wait on its MSHR as
  // ordinary loads do, and hit once the fill is in.
  task automatic test_no_fill_on_pending_fill(input int set);
    longint unsigned line;
    logic [1:0] status;
    logic [63:0] data;
    int mshr;
    int waited;
    request_t requests[$];
    answer_t answers[$];

    begin_test($sformatf("no_fill_on_pending_fill_set%0d", set));
    read_delay_min = FillDelay;
    read_delay_max = FillDelay;
    line = new_line_in(set);
    load((line << 6) + 8, status, data, mshr);
    if (status != StatusMiss) begin
      fail($sformatf("first load of the line answered %s", status_name(status)));
      end_test();
      return;
    end
    waited = 0;
    while (!reads_of_line.exists(line) && waited < 100) begin
      step();
      waited++;
    end

    for (int word = 0; word < 8; word++)
      requests.push_back(request((line << 6) + longint'(word * 8), word != 5, random_range(0, 2)));
    run_loads(requests, answers);
    foreach (answers[i]) check_answer(answers[i], StatusMiss, mshr);
    if (fill_seen[mshr]) fail("the fill came before the no-fill loads were answered");

    wait_fill(mshr);
    requests.delete();
    for (int word = 0; word < 8; word++)
      requests.push_back(request((line << 6) + longint'(word * 8), 1'b1, 0));
    run_loads(requests, answers);
    foreach (answers[i]) check_answer(answers[i], StatusHit, -1);
    wait_idle();
    check_one_read(line, mshr);
    end_test();
  endtask

  // With every MSHR busy an ordinary miss is FULL and a no-fill miss
  // retries, while a no-fill load of a pending line still waits on its MSHR.
  task automatic test_no_fill_with_every_mshr_busy(input int set);
    longint unsigned line;
    longint unsigned lines[$];
    int mshrs[$];
    int pick;
    request_t requests[$];
    answer_t answers[$];

    begin_test($sformatf("no_fill_with_every_mshr_busy_set%0d", set));
    read_delay_min = FillDelay;
    read_delay_max = FillDelay;
    take_mshrs(set, NUM_MSHRS, lines, mshrs);
    repeat (2) step();
    if (mshr_free) fail("mshr_free high with every MSHR busy");

    line = new_line_in((set + NUM_MSHRS) % 64);
    pick = random_range(0, NUM_MSHRS - 1);
    requests.push_back(request((line << 6) + 16, 1'b0, 0));
    requests.push_back(request((line << 6) + 16, 1'b1, 0));
    requests.push_back(request((lines[pick] << 6) + 40, 1'b1, 0));
    requests.push_back(request((line << 6) + 56, 1'b1, 1));
    run_loads(requests, answers);
    if (answers.size() == requests.size()) begin
      check_answer(answers[0], StatusFull, -1);
      check_answer(answers[1], StatusRetry, -1);
      check_answer(answers[2], StatusMiss, mshrs[pick]);
      check_answer(answers[3], StatusRetry, -1);
    end
    if (fill_seen[mshrs[pick]]) fail("a fill came before the loads were answered");

    release_mshrs(lines, mshrs);
    if (reads_of(line) != 0) fail("the no-fill line was read");
    fill_normally(line);
    end_test();
  endtask

  // Two loads of one absent line from reset, the ordinary one first for a
  // positive offset and second for a negative one.
  task automatic load_pair_from_reset(input longint unsigned line, input int offset,
                                      input bit no_fill, output answer_t answers[$],
                                      output int read_delay);
    request_t requests[$];
    longint unsigned ordinary_address;
    longint unsigned other_address;
    int miss;
    int mshr;

    apply_reset();
    ordinary_address = (line << 6) + 8;
    other_address = (line << 6) + 48;
    if (offset > 0) begin
      requests.push_back(request(ordinary_address, 1'b0, 0));
      requests.push_back(request(other_address, no_fill, offset - 1));
    end else begin
      requests.push_back(request(other_address, no_fill, 0));
      requests.push_back(request(ordinary_address, 1'b0, -offset - 1));
    end
    run_loads(requests, answers);
    read_delay = -1;
    if (answers.size() != 2) return;
    if (answers[1].issued - answers[0].issued != longint'(offset < 0 ? -offset : offset))
      fail($sformatf(
           "loads went %0d cycles apart, not %0d", answers[1].issued - answers[0].issued, offset));

    miss = (offset > 0) ? 0 : 1;
    mshr = answers[miss].mshr;
    if (answers[miss].status == StatusMiss && mshr < NUM_MSHRS) begin
      if (read_cycle_of_line.exists(line))
        read_delay = int'(read_cycle_of_line[line] - answers[miss].issued);
      wait_fill(mshr);
      wait_idle();
      check_one_read(line, mshr);
      check_load(ordinary_address);
      check_load(other_address);
    end
  endtask

  // A no-fill load follows an ordinary miss of the same line by one to four
  // cycles, so it is in DC1 or DC2 while the MSHR is allocated and the read
  // goes out. It must take no second MSHR or read and is answered as an
  // ordinary load in its place, which is run first from the same reset state.
  // A no-fill load one cycle ahead of the miss is the one that would
  // allocate, so it retries.
  task automatic test_no_fill_beside_allocating_miss(input int set);
    longint unsigned line;
    int read_delay;

    begin_test($sformatf("no_fill_beside_allocating_miss_set%0d", set));
    read_delay_min = 20;
    read_delay_max = 20;
    line = new_line_in(set);

    for (int offset = -1; offset <= 4; offset++) begin
      answer_t ordinary[$];
      answer_t answers [$];
      if (offset == 0) continue;

      if (offset < 0) begin
        load_pair_from_reset(line, offset, 1'b1, answers, read_delay);
        if (answers.size() == 2) begin
          check_answer(answers[0], StatusRetry, -1);
          check_answer(answers[1], StatusMiss, -1);
          $display("  offset %0d: no-fill %s, ordinary %s", offset, answer_name(answers[0]),
                   answer_name(answers[1]));
        end
        continue;
      end

      load_pair_from_reset(line, offset, 1'b0, ordinary, read_delay);
      load_pair_from_reset(line, offset, 1'b1, answers, read_delay);
      if (ordinary.size() != 2 || answers.size() != 2) continue;
      check_answer(ordinary[0], StatusMiss, -1);
      check_answer(answers[0], StatusMiss, -1);
      if (ordinary[1].status == StatusRetry) check_answer(ordinary[1], StatusRetry, -1);
      else check_answer(ordinary[1], StatusMiss, ordinary[0].mshr);
      if (ordinary[1].status == StatusMiss) check_answer(answers[1], StatusMiss, answers[0].mshr);
      else check_answer(answers[1], ordinary[1].status, -1);
      $display("  offset %0d: read %0d cycles after the miss, second load %s, no-fill %s", offset,
               read_delay, answer_name(ordinary[1]), answer_name(answers[1]));
    end
    end_test();
  endtask


  // ---------------------------------------------------------------------------
  // LEAD FILLS
  // ---------------------------------------------------------------------------
  task automatic lead(input longint unsigned line);
    lead_valid = 1'b1;
    lead_line  = 34'(line);
    step();
    lead_valid = 1'b0;
  endtask

  // Waits for the line's read, with no load response meanwhile.
  task automatic wait_lead_read(input longint unsigned line);
    int waited = 0;
    while (reads_of(line) == 0 && waited < WaitLimit) begin
      if (load_resp_valid) fail("a load response to a lead fill");
      step();
      waited++;
    end
    if (reads_of(line) == 0) fail($sformatf("lead of line %h read nothing", line << 6));
  endtask

  task automatic check_line_hits(input longint unsigned line);
    request_t requests[$];
    answer_t answers[$];
    for (int word = 0; word < 8; word++)
      requests.push_back(request((line << 6) + longint'(word * 8), 1'b0, random_range(0, 1)));
    run_loads(requests, answers);
    foreach (answers[i]) check_answer(answers[i], StatusHit, -1);
  endtask

  // A lead of an absent line reads it once and installs it, and a lead of a
  // resident line reads nothing.
  task automatic test_lead_fills_line(input int set);
    longint unsigned line;
    int reads_before;

    begin_test($sformatf("lead_fills_line_set%0d", set));
    line = new_line_in(set);
    lead(line);
    wait_lead_read(line);
    wait_idle();
    check_line_hits(line);
    if (reads_of(line) != 1) fail($sformatf("line %h read %0d times", line << 6, reads_of(line)));

    // The lead is not idle while in its register and in DC1.
    reads_before = read_count;
    lead(line);
    repeat (2) step();
    hold_quiet(30, "after a lead of a resident line");
    if (read_count != reads_before) fail("a lead of a resident line read the L2");
    end_test();
  endtask

  // A lead takes an MSHR only while more than LeadReserve are idle. With
  // exactly LeadReserve idle it is dropped, and the line is read later only
  // by an ordinary load.
  task automatic test_lead_keeps_reserve(input int set);
    longint unsigned lines[$];
    longint unsigned dropped;
    longint unsigned taken;
    int mshrs[$];

    begin_test($sformatf("lead_keeps_reserve_set%0d", set));
    read_delay_min = FillDelay;
    read_delay_max = FillDelay;
    take_mshrs(set, NUM_MSHRS - LeadReserve, lines, mshrs);
    repeat (2) step();
    dropped = new_line_in((set + NUM_MSHRS) % 64);
    lead(dropped);
    repeat (30) begin
      if (load_resp_valid) fail("a load response to a lead fill");
      step();
    end
    if (reads_of(dropped) != 0) fail("a lead took one of the last LeadReserve MSHRs");
    release_mshrs(lines, mshrs);
    if (reads_of(dropped) != 0) fail("a dropped lead read its line later");

    take_mshrs(set, NUM_MSHRS - LeadReserve - 1, lines, mshrs);
    repeat (2) step();
    taken = new_line_in((set + NUM_MSHRS + 1) % 64);
    lead(taken);
    wait_lead_read(taken);
    release_mshrs(lines, mshrs);
    wait_idle();
    check_line_hits(taken);
    fill_normally(dropped);
    end_test();
  endtask

  // A lead waits while loads hold the address stage, and a newer lead
  // replaces one that has not gone. The loads are answered as without it.
  task automatic test_lead_waits_for_loads(input int set);
    longint unsigned resident;
    longint unsigned replaced;
    longint unsigned kept;
    longint last_issue;
    request_t requests[$];
    answer_t answers[$];

    begin_test($sformatf("lead_waits_for_loads_set%0d", set));
    resident = new_line_in(set);
    check_load(resident << 6);
    wait_idle();
    replaced = new_line_in((set + 1) % 64);
    kept = new_line_in((set + 2) % 64);

    fork
      begin
        for (int i = 0; i < 12; i++)
          requests.push_back(request((resident << 6) + longint'((i % 8) * 8), 1'b0, 0));
        run_loads(requests, answers);
      end
      begin
        step();
        lead(replaced);
        step();
        lead(kept);
      end
    join
    last_issue = answers.size() > 0 ? answers[answers.size()-1].issued : cycle;
    foreach (answers[i]) check_answer(answers[i], StatusHit, -1);
    wait_lead_read(kept);
    if (read_cycle_of_line.exists(kept) && read_cycle_of_line[kept] <= last_issue)
      fail("a lead read its line while loads held the address stage");
    wait_idle();
    if (reads_of(replaced) != 0) fail("a replaced lead read its line");
    check_line_hits(kept);
    end_test();
  endtask

  // An ordinary load of a line meets a lead of it in the cycle before or
  // after. The line is read once and the load gets its data.
  task automatic test_lead_beside_load(input int set);
    begin_test($sformatf("lead_beside_load_set%0d", set));
    read_delay_min = 20;
    read_delay_max = 20;
    for (int order = 0; order < 2; order++) begin
      longint unsigned line;
      logic [1:0] status;
      logic [63:0] data;
      int mshr;
      line = new_line_in((set + order) % 64);
      if (order == 0) begin
        lead(line);
        load((line << 6) + 16, status, data, mshr);
      end else begin
        load_valid = 1'b1;
        load_addr  = 40'((line << 6) + 16);
        lead_valid = 1'b1;
        lead_line  = 34'(line);
        step();
        load_valid = 1'b0;
        lead_valid = 1'b0;
        repeat (2) step();
      end
      wait_idle();
      check_load((line << 6) + 16);
      if (reads_of(line) != 1)
        fail($sformatf("line %h read %0d times, order %0d", line << 6, reads_of(line), order));
    end
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // IDLE
  // ---------------------------------------------------------------------------
  // A missing load in DC1, a lead fill in DC1 and a lead fill held in its
  // register behind loads each keep the cache from idle, because each can
  // still take an MSHR and read its line.
  task automatic test_idle_counts_requests(input int set);
    longint unsigned resident;
    longint unsigned missed;
    longint unsigned led;
    longint unsigned held;

    begin_test($sformatf("idle_counts_requests_set%0d", set));
    read_delay_min = 20;
    read_delay_max = 20;
    resident = new_line_in(set);
    check_load(resident << 6);
    wait_idle();

    missed = new_line_in((set + 1) % 64);
    load_valid = 1'b1;
    load_addr  = 40'(missed << 6);
    step();
    load_valid = 1'b0;
    if (idle) fail("idle with a missing load in DC1");
    repeat (2) step();
    wait_idle();
    if (reads_of(missed) != 1)
      fail($sformatf("line %h read %0d times", missed << 6, reads_of(missed)));

    led = new_line_in((set + 2) % 64);
    lead(led);
    if (idle) fail("idle with a lead fill about to enter DC1");
    step();
    if (idle) fail("idle with a lead fill in DC1");
    wait_lead_read(led);
    wait_idle();

    held = new_line_in((set + 3) % 64);
    load_valid = 1'b1;
    load_addr  = 40'(resident << 6);
    lead_valid = 1'b1;
    lead_line  = 34'(held);
    step();
    lead_valid = 1'b0;
    for (int i = 0; i < 4; i++) begin
      if (idle) fail("idle with a lead fill held behind loads");
      step();
    end
    load_valid = 1'b0;
    repeat (2) step();
    wait_lead_read(held);
    wait_idle();
    check_line_hits(missed);
    check_line_hits(led);
    check_line_hits(held);
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = SEED;
    rng_state = longint'(seed) * 64'h9E3779B97F4A7C15 + 64'd11;
    passed = 0;
    failed = 0;
    cycle = 0;
    rst_n = 1'b0;
    load_valid = 1'b0;
    load_no_fill = 1'b0;
    load_addr = 40'd0;
    lead_valid = 1'b0;
    lead_line = 34'd0;
    store_valid = 1'b0;
    store_addr = 40'd0;
    store_data = 64'd0;
    store_mask = 8'd0;
    clean_req = 1'b0;
    victim_watch = 0;
    watch_set = -1;
    watch_tag = 0;
    watch_write_cycle = -1;
    last_load_cycle = 0;
    for (int s = 0; s < 64; s++) tree[s] = 7'd0;

    test_store_merge_into_mshr(12);
    test_store_merge_into_mshr(51);
    test_victim_order(9, 24);
    test_victim_order(33, 24);
    test_victim_order_under_fills(44, 45, 40);
    test_victim_order_under_fills(2, 61, 40);
    test_reset_leaves_nothing_dirty(20);
    test_clean_victim_during_fill(27, 12);
    test_clean_victim_during_fill(58, 12);
    test_store_meets_tag_write(37);
    test_store_meets_tag_write(6);
    test_no_fill_hit(14);
    test_no_fill_miss_takes_no_mshr(23);
    test_no_fill_on_pending_fill(41);
    test_no_fill_with_every_mshr_busy(50);
    test_no_fill_beside_allocating_miss(8);
    test_no_fill_beside_allocating_miss(59);
    test_lead_fills_line(17);
    test_lead_keeps_reserve(29);
    test_lead_waits_for_loads(39);
    test_lead_beside_load(47);
    test_idle_counts_requests(53);

    $display("dcache directed NUM_MSHRS=%0d seed=%0d", NUM_MSHRS, seed);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
