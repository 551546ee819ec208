`timescale 1ns / 1ps

module ooe_viq_tb;
  import ooe_viq_model_pkg::*;

  parameter int DEPTH = 24;
  parameter int NUM_TAGS = 16;
  parameter int RANDOM_CYCLES = 20000;

  localparam int TAG_W = $clog2(NUM_TAGS);
  localparam int NO_ROW = -1;

  // op kinds of the rename stand-in
  localparam int KIND_ALU = 0;
  localparam int KIND_LOAD = 1;
  localparam int KIND_BRANCH = 2;
  localparam int KIND_OTHER_LOAD = 3;  // load of another slice
  localparam int KIND_OTHER_BRANCH = 4;

  typedef bit [NUM_TAGS-1:0] tags_t;
  typedef bit [DEPTH-1:0] rows_t;
  typedef bit [NUM_CKPT-1:0] ckpt_mask_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;

  logic [            SLOTS-1:0] alloc_request;
  logic [   SLOTS*NUM_CKPT-1:0] alloc_br_mask;
  wire  [            SLOTS-1:0] alloc_grant;
  wire  [      SLOTS*TAG_W-1:0] alloc_tag;
  wire  [            TAG_W:0]   free_count;
  wire  [         NUM_TAGS-1:0] pool_verify_request;
  wire  [         NUM_TAGS-1:0] pool_misspeculate_request;
  wire  [         NUM_TAGS-1:0] tag_clear;
  wire  [         NUM_TAGS-1:0] tag_misspeculate;
  wire  [         NUM_TAGS-1:0] owned;
  logic                         kill_valid;
  logic [         NUM_CKPT-1:0] kill_mask;
  logic [         NUM_CKPT-1:0] resolve_mask;
  logic                         flush_valid;
  logic [         NUM_TAGS-1:0] external_verify;  // other slices
  logic [         NUM_TAGS-1:0] external_misspeculate;

  logic [            SLOTS-1:0] insert_valid;
  logic [      SLOTS*DEPTH-1:0] insert_rows;
  logic [   SLOTS*NUM_TAGS-1:0] insert_vector;
  logic [            SLOTS-1:0] insert_own_valid;
  logic [      SLOTS*TAG_W-1:0] insert_own_tag;
  logic [            SLOTS-1:0] insert_dst_valid;
  logic [     SLOTS*PREG_W-1:0] insert_dst_preg;
  logic [            SLOTS-1:0] insert_branch;
  logic [     SLOTS*CKPT_W-1:0] insert_checkpoint;
  logic [            DEPTH-1:0] select_rows;
  logic [            DEPTH-1:0] row_kill;
  logic                         report_valid;
  logic                         report_pass;
  logic [            TAG_W-1:0] report_tag;
  wire  [            DEPTH-1:0] remove_rows;
  wire  [            DEPTH-1:0] reissue_rows;
  wire  [            DEPTH-1:0] select_inhibit_rows;
  wire  [            DEPTH-1:0] pending_rows;
  wire  [        NUM_PREGS-1:0] unavailable_pregs;
  wire  [         NUM_TAGS-1:0] verify_request;
  wire  [         NUM_TAGS-1:0] misspeculate_request;
  wire  [         NUM_CKPT-1:0] branch_verified;
  wire  [         NUM_CKPT-1:0] branch_reissued;

  always #5 clk = ~clk;

  // the slice and the other slices request into the pool
  assign pool_verify_request = verify_request | external_verify;
  assign pool_misspeculate_request = misspeculate_request | external_misspeculate;

  ooe_tag_pool #(
      .NUM_TAGS(NUM_TAGS)
  ) pool (
      .clk                 (clk),
      .rst_n               (rst_n),
      .alloc_request       (alloc_request),
      .alloc_br_mask       (alloc_br_mask),
      .alloc_grant         (alloc_grant),
      .alloc_tag           (alloc_tag),
      .free_count          (free_count),
      .verify_request      (pool_verify_request),
      .misspeculate_request(pool_misspeculate_request),
      .tag_clear           (tag_clear),
      .tag_misspeculate    (tag_misspeculate),
      .owned               (owned),
      .kill_valid          (kill_valid),
      .kill_mask           (kill_mask),
      .resolve_mask        (resolve_mask),
      .flush_valid         (flush_valid)
  );

  ooe_viq #(
      .DEPTH   (DEPTH),
      .NUM_TAGS(NUM_TAGS)
  ) viq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .insert_valid        (insert_valid),
      .insert_rows         (insert_rows),
      .insert_vector       (insert_vector),
      .insert_own_valid    (insert_own_valid),
      .insert_own_tag      (insert_own_tag),
      .insert_dst_valid    (insert_dst_valid),
      .insert_dst_preg     (insert_dst_preg),
      .insert_branch       (insert_branch),
      .insert_checkpoint   (insert_checkpoint),
      .select_rows         (select_rows),
      .row_kill            (row_kill),
      .tag_clear           (tag_clear),
      .tag_misspeculate    (tag_misspeculate),
      .report_valid        (report_valid),
      .report_pass         (report_pass),
      .report_tag          (report_tag),
      .remove_rows         (remove_rows),
      .reissue_rows        (reissue_rows),
      .select_inhibit_rows (select_inhibit_rows),
      .pending_rows        (pending_rows),
      .unavailable_pregs   (unavailable_pregs),
      .verify_request      (verify_request),
      .misspeculate_request(misspeculate_request),
      .branch_verified     (branch_verified),
      .branch_reissued     (branch_reissued)
  );

  // ---------------------------------------------------------------------------
  // MONITORS
  // ---------------------------------------------------------------------------
  ooe_viq_removal_monitor #(
      .DEPTH   (DEPTH),
      .NUM_TAGS(NUM_TAGS)
  ) removal_monitor (
      .clk             (clk),
      .rst_n           (rst_n),
      .insert_valid    (insert_valid),
      .insert_rows     (insert_rows),
      .insert_vector   (insert_vector),
      .insert_own_valid(insert_own_valid),
      .insert_own_tag  (insert_own_tag),
      .select_rows     (select_rows),
      .row_kill        (row_kill),
      .tag_clear       (tag_clear),
      .remove_rows     (remove_rows),
      .reissue_rows    (reissue_rows)
  );

  ooe_viq_recovery_monitor #(
      .DEPTH   (DEPTH),
      .NUM_TAGS(NUM_TAGS)
  ) recovery_monitor (
      .clk             (clk),
      .rst_n           (rst_n),
      .insert_valid    (insert_valid),
      .insert_rows     (insert_rows),
      .insert_vector   (insert_vector),
      .select_rows     (select_rows),
      .row_kill        (row_kill),
      .tag_clear       (tag_clear),
      .tag_misspeculate(tag_misspeculate),
      .remove_rows     (remove_rows),
      .reissue_rows    (reissue_rows)
  );

  // ---------------------------------------------------------------------------
  // MODEL AND RUN STATE
  // ---------------------------------------------------------------------------
  ooe_viq_model #(DEPTH, NUM_TAGS) model = new();

  longint cycle = 0;
  int errors = 0;
  int printed_errors = 0;
  int tests_passed = 0;
  int tests_failed = 0;
  string test_name = "";

  // model outputs of the last clocked cycle
  rows_t last_remove;
  rows_t last_reissue;
  ckpt_mask_t last_branch_verified;
  tags_t last_tag_clear;

  // per-test event counts taken from the model
  int row_removals[DEPTH];
  int row_reissues[DEPTH];
  int branch_verified_count[NUM_CKPT];
  int branch_reissued_count[NUM_CKPT];
  tags_t requested_tags;

  function automatic void error(string message);
    errors++;
    if (printed_errors < 40) begin
      printed_errors++;
      $display("ERROR %s cycle %0d: %s", test_name, cycle, message);
    end
  endfunction

  function automatic void expect_true(bit condition, string message);
    if (!condition) error({"expected ", message});
  endfunction

  // ---------------------------------------------------------------------------
  // CYCLE
  // ---------------------------------------------------------------------------
  // A cycle is split so that stimulus can depend on the tag broadcast and on
  // the grant: the test sets kill, flush, resolve and alloc inputs of the
  // model, calls begin_cycle, sets the rest, and calls end_cycle. One driver
  // process does the work of every cycle, to keep the simulator small.
  event begin_request;
  event grant_done;
  event end_request;
  event cycle_done;

  task automatic begin_cycle();
    ->begin_request;
    @(grant_done);
  endtask

  task automatic end_cycle();
    ->end_request;
    @(cycle_done);
  endtask

  task automatic pool_step();
    model.evaluate_pool();
    rst_n = 1'b1;
    kill_valid = model.kill_valid;
    kill_mask = model.kill_mask;
    resolve_mask = model.resolve_mask;
    flush_valid = model.flush_valid;
    for (int s = 0; s < SLOTS; s++) begin
      alloc_request[s] = model.alloc_request[s];
      alloc_br_mask[s*NUM_CKPT+:NUM_CKPT] = model.alloc_br_mask[s];
    end
    #1;
    model.evaluate_grant();
    for (int s = 0; s < SLOTS; s++) begin
      if (alloc_grant[s] !== model.alloc_grant[s])
        error($sformatf("alloc_grant[%0d] is %b, model %b", s, alloc_grant[s], model.alloc_grant[s]));
      else if (alloc_grant[s] && alloc_tag[s*TAG_W+:TAG_W] != model.alloc_tag[s])
        error($sformatf("alloc_tag[%0d] is %0d, model %0d", s, alloc_tag[s*TAG_W+:TAG_W],
                        model.alloc_tag[s]));
    end
  endtask

  task automatic drive_slice();
    insert_valid = '0;
    insert_rows = '0;
    insert_vector = '0;
    insert_own_valid = '0;
    insert_own_tag = '0;
    insert_dst_valid = '0;
    insert_dst_preg = '0;
    insert_branch = '0;
    insert_checkpoint = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (model.insert_valid[s]) begin
        insert_valid[s] = 1'b1;
        insert_rows[s*DEPTH+model.insert_row[s]] = 1'b1;
        insert_vector[s*NUM_TAGS+:NUM_TAGS] = model.insert_vector[s];
        insert_own_valid[s] = model.insert_own_valid[s];
        insert_own_tag[s*TAG_W+:TAG_W] = model.insert_own_tag[s];
        insert_dst_valid[s] = model.insert_dst_valid[s];
        insert_dst_preg[s*PREG_W+:PREG_W] = model.insert_dst_preg[s];
        insert_branch[s] = model.insert_branch[s];
        insert_checkpoint[s*CKPT_W+:CKPT_W] = model.insert_checkpoint[s];
      end
    end
    select_rows = model.select_rows;
    row_kill = model.row_kill;
    report_valid = model.report_valid;
    report_pass = model.report_pass;
    report_tag = model.report_tag;
    external_verify = model.external_verify;
    external_misspeculate = model.external_misspeculate;
  endtask

  function automatic void compare_outputs();
    if (free_count !== model.free_count)
      error($sformatf("free_count is %0d, model %0d", free_count, model.free_count));
    if (owned !== model.owned) error($sformatf("owned is %h, model %h", owned, model.owned));
    if (tag_clear !== model.tag_clear)
      error($sformatf("tag_clear is %h, model %h", tag_clear, model.tag_clear));
    if (tag_misspeculate !== model.tag_misspeculate)
      error($sformatf("tag_misspeculate is %h, model %h", tag_misspeculate, model.tag_misspeculate));
    if (remove_rows !== model.remove_rows)
      error($sformatf("remove_rows is %h, model %h", remove_rows, model.remove_rows));
    if (reissue_rows !== model.reissue_rows)
      error($sformatf("reissue_rows is %h, model %h", reissue_rows, model.reissue_rows));
    if (select_inhibit_rows !== model.select_inhibit_rows)
      error($sformatf("select_inhibit_rows is %h, model %h", select_inhibit_rows,
                      model.select_inhibit_rows));
    if (pending_rows !== model.pending_rows)
      error($sformatf("pending_rows is %h, model %h", pending_rows, model.pending_rows));
    if (unavailable_pregs !== model.unavailable_pregs)
      error($sformatf("unavailable_pregs is %h, model %h", unavailable_pregs, model.unavailable_pregs));
    if (verify_request !== model.verify_request)
      error($sformatf("verify_request is %h, model %h", verify_request, model.verify_request));
    if (misspeculate_request !== model.misspeculate_request)
      error($sformatf("misspeculate_request is %h, model %h", misspeculate_request,
                      model.misspeculate_request));
    if (branch_verified !== model.branch_verified)
      error($sformatf("branch_verified is %h, model %h", branch_verified, model.branch_verified));
    if (branch_reissued !== model.branch_reissued)
      error($sformatf("branch_reissued is %h, model %h", branch_reissued, model.branch_reissued));
  endfunction

  // corner cases reached, counted from the model
  longint memorized_checks;
  longint memorized_verifies;
  longint dropped_reports;
  longint kills_with_misspeculate;
  longint killed_broadcasts;
  longint inserts_on_clear;
  longint waiting_rows_inhibited;
  longint killed_rows_inhibited;

  function automatic void clear_corner_cases();
    memorized_checks = 0;
    memorized_verifies = 0;
    dropped_reports = 0;
    kills_with_misspeculate = 0;
    killed_broadcasts = 0;
    inserts_on_clear = 0;
    waiting_rows_inhibited = 0;
    killed_rows_inhibited = 0;
    branch_verifies = 0;
    branch_reissues = 0;
  endfunction

  function automatic void count_corner_cases();
    if (model.report_memorizes) memorized_checks++;
    if (model.memo_verify_rows != '0) memorized_verifies++;
    branch_verifies += $countones(model.branch_verified);
    branch_reissues += $countones(model.branch_reissued);
    if (model.report_valid && model.report_row < 0) dropped_reports++;
    if (model.kill_valid && model.tag_misspeculate != '0) kills_with_misspeculate++;
    if (|(model.killed_tags & model.clear_reg)) killed_broadcasts++;
    for (int s = 0; s < SLOTS; s++)
      if (model.insert_valid[s] && |(model.insert_vector[s] & model.tag_clear)) inserts_on_clear++;
    if (|(model.select_inhibit_rows & ~model.issued_reg)) waiting_rows_inhibited++;
    if (|(model.select_inhibit_rows & model.row_kill)) killed_rows_inhibited++;
  endfunction

  task automatic slice_step();
    model.evaluate_slice();
    if (model.stimulus_errors != 0) begin
      error({"illegal stimulus: ", model.last_stimulus_error});
      model.stimulus_errors = 0;
    end
    drive_slice();
    #1;
    compare_outputs();
    count_corner_cases();

    for (int r = 0; r < DEPTH; r++) begin
      if (model.remove_rows[r]) row_removals[r]++;
      if (model.reissue_rows[r]) row_reissues[r]++;
    end
    for (int c = 0; c < NUM_CKPT; c++) begin
      if (model.branch_verified[c]) branch_verified_count[c]++;
      if (model.branch_reissued[c]) branch_reissued_count[c]++;
    end
    requested_tags |= model.verify_request | model.misspeculate_request;
    last_remove = model.remove_rows;
    last_reissue = model.reissue_rows;
    last_branch_verified = model.branch_verified;
    last_tag_clear = model.tag_clear;

    @(posedge clk);
    model.clock();
    cycle++;
    #1;
    model.clear_inputs();
  endtask

  initial begin
    forever begin
      @(begin_request);
      pool_step();
      ->grant_done;
      @(end_request);
      slice_step();
      ->cycle_done;
    end
  end

  task automatic idle_cycle();
    begin_cycle();
    end_cycle();
  endtask

  task automatic idle_inputs();
    alloc_request = '0;
    alloc_br_mask = '0;
    kill_valid = 1'b0;
    kill_mask = '0;
    resolve_mask = '0;
    flush_valid = 1'b0;
    external_verify = '0;
    external_misspeculate = '0;
    insert_valid = '0;
    insert_rows = '0;
    insert_vector = '0;
    insert_own_valid = '0;
    insert_own_tag = '0;
    insert_dst_valid = '0;
    insert_dst_preg = '0;
    insert_branch = '0;
    insert_checkpoint = '0;
    select_rows = '0;
    row_kill = '0;
    report_valid = 1'b0;
    report_pass = 1'b0;
    report_tag = '0;
  endtask

  // Inputs are idle while rst_n is low, and outputs are not compared.
  task automatic reset_dut(int cycles);
    idle_inputs();
    rst_n = 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      cycle++;
    end
    #1;
    model.reset();
    model.clear_inputs();
    environment_reset();
  endtask

  function automatic void clear_counts();
    for (int r = 0; r < DEPTH; r++) begin
      row_removals[r] = 0;
      row_reissues[r] = 0;
    end
    for (int c = 0; c < NUM_CKPT; c++) begin
      branch_verified_count[c] = 0;
      branch_reissued_count[c] = 0;
    end
    requested_tags = '0;
  endfunction

  // ---------------------------------------------------------------------------
  // DIRECTED STIMULUS HELPERS
  // ---------------------------------------------------------------------------
  function automatic void put(int slot, int row, tags_t vector, bit own_valid = 1'b0,
                              int unsigned own_tag = 0, bit dst_valid = 1'b1, int unsigned dst = 0,
                              bit branch = 1'b0, int unsigned checkpoint = 0);
    model.insert_valid[slot] = 1'b1;
    model.insert_row[slot] = row;
    model.insert_vector[slot] = vector;
    model.insert_own_valid[slot] = own_valid;
    model.insert_own_tag[slot] = own_tag;
    model.insert_dst_valid[slot] = dst_valid;
    model.insert_dst_preg[slot] = dst;
    model.insert_branch[slot] = branch;
    model.insert_checkpoint[slot] = checkpoint;
  endfunction

  function automatic void report(int unsigned tag, bit pass);
    model.report_valid = 1'b1;
    model.report_tag = tag;
    model.report_pass = pass;
  endfunction

  function automatic tags_t tag_bit(int unsigned tag);
    tags_t vector = '0;
    vector[tag] = 1'b1;
    return vector;
  endfunction

  function automatic rows_t row_bit(int row);
    rows_t rows = '0;
    rows[row] = 1'b1;
    return rows;
  endfunction

  task automatic idle_cycles(int count);
    repeat (count) idle_cycle();
  endtask

  // grants loads in slots 0 .. count-1 and returns their tags
  task automatic grant_loads(int count, ckpt_mask_t mask, output int unsigned tags[SLOTS]);
    for (int s = 0; s < count; s++) begin
      model.alloc_request[s] = 1'b1;
      model.alloc_br_mask[s] = mask;
    end
    begin_cycle();
    for (int s = 0; s < SLOTS; s++) tags[s] = model.alloc_tag[s];
    for (int s = 0; s < count; s++) expect_true(model.alloc_grant[s], $sformatf("a grant for slot %0d", s));
  endtask

  function automatic void start_test(string name);
    test_name = name;
    errors = 0;
    printed_errors = 0;
    clear_counts();
  endfunction

  int monitor_errors_seen = 0;

  task automatic finish_test();
    int monitor_errors;
    monitor_errors = removal_monitor.errors + recovery_monitor.errors;
    errors += monitor_errors - monitor_errors_seen;
    monitor_errors_seen = monitor_errors;
    if (errors == 0) begin
      tests_passed++;
      $display("PASS %s", test_name);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", test_name, errors);
    end
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED TESTS
  // ---------------------------------------------------------------------------

  // Consumer C holds the tags of loads A and B and is invalidated by each.
  task automatic test_double_invalidate();
    int unsigned tags[SLOTS];
    int unsigned a, b;
    start_test("viq_double_invalidate");
    reset_dut(2);

    grant_loads(2, '0, tags);
    a = tags[0];
    b = tags[1];
    put(0, 0, '0, 1'b1, a, 1'b1, 10);
    put(1, 1, '0, 1'b1, b, 1'b1, 11);
    put(2, 2, tag_bit(a) | tag_bit(b), 1'b0, 0, 1'b1, 12);
    end_cycle();

    model.select_rows = 3'b111;
    idle_cycle();
    idle_cycle();
    begin_cycle();
    report(a, 1'b0);
    end_cycle();
    expect_true(model.unavailable_pregs[10], "A's destination unavailable on its failure");

    begin_cycle();
    expect_true(model.tag_misspeculate == tag_bit(a), "A misspeculated");
    end_cycle();
    expect_true(last_reissue == row_bit(2), "only C reissued by A");

    begin_cycle();
    model.select_rows = row_bit(2);
    end_cycle();
    expect_true(last_remove == row_bit(0), "A removed after its own failure");

    begin_cycle();
    report(b, 1'b0);
    end_cycle();
    idle_cycle();
    expect_true(last_reissue == row_bit(2), "C reissued by B");
    begin_cycle();
    model.select_rows = row_bit(2);
    end_cycle();
    idle_cycle();
    idle_cycle();
    expect_true(row_reissues[2] == 2, "C reissued twice");
    expect_true(row_removals[2] == 1, "C removed once");
    expect_true(row_reissues[0] == 0 && row_reissues[1] == 0, "no load reissued by its own failure");
    finish_test();
  endtask

  // Load B (on A) has its report dropped three ways: the LSU drops it in A's
  // misspeculate cycle, a kill of B's row in the report cycle ignores it, and
  // a report for a tag no row owns any longer is dropped.
  task automatic test_kill_report();
    int unsigned a, b;
    ckpt_mask_t younger;
    start_test("viq_kill_report");
    reset_dut(2);
    younger = ckpt_mask_t'(1) << 3;

    model.alloc_request[0] = 1'b1;
    model.alloc_request[1] = 1'b1;
    model.alloc_br_mask[1] = younger;
    begin_cycle();
    a = model.alloc_tag[0];
    b = model.alloc_tag[1];
    put(0, 0, '0, 1'b1, a, 1'b1, 20);
    put(1, 1, tag_bit(a), 1'b1, b, 1'b1, 21);
    end_cycle();

    model.select_rows = 2'b11;
    idle_cycle();
    idle_cycle();
    begin_cycle();
    report(a, 1'b0);
    end_cycle();

    // B's report would come now, in A's misspeculate cycle, so the LSU drops it
    idle_cycle();
    expect_true(last_reissue == row_bit(1), "B reissued by A");
    expect_true(requested_tags == tag_bit(a), "no request for B");

    begin_cycle();
    model.select_rows = row_bit(1);
    end_cycle();
    idle_cycle();

    model.kill_valid = 1'b1;
    model.kill_mask = younger;
    model.row_kill = row_bit(1);
    begin_cycle();
    report(b, 1'b1);
    end_cycle();
    expect_true(requested_tags == tag_bit(a), "no request from a killed row");

    begin_cycle();
    report(b, 1'b1);
    end_cycle();
    idle_cycles(3);
    expect_true(requested_tags == tag_bit(a), "no request for a tag that no row owns");
    expect_true(model.owned_reg == '0, "every tag free");
    finish_test();
  endtask

  // Load B on A fails, then A fails and B reissues with its tag resolved.
  task automatic test_reissue_without_tag();
    int unsigned tags[SLOTS];
    int unsigned a, b;
    start_test("viq_reissue_without_tag");
    reset_dut(2);

    grant_loads(2, '0, tags);
    a = tags[0];
    b = tags[1];
    put(0, 0, '0, 1'b1, a, 1'b1, 30);
    put(1, 1, tag_bit(a), 1'b1, b, 1'b1, 31);
    end_cycle();

    model.select_rows = 2'b11;
    idle_cycle();
    idle_cycle();
    begin_cycle();
    report(b, 1'b0);
    end_cycle();
    idle_cycle();
    expect_true(last_reissue == '0, "B not reissued by its own failure");
    expect_true(last_tag_clear == tag_bit(b), "B's tag cleared");

    begin_cycle();
    report(a, 1'b0);
    end_cycle();
    idle_cycle();
    expect_true(last_reissue == row_bit(1), "B reissued by A");
    requested_tags = '0;

    // B runs untagged, so the LSU sends no report
    begin_cycle();
    model.select_rows = row_bit(1);
    end_cycle();
    expect_true(last_remove == row_bit(0), "A removed");
    idle_cycle();
    expect_true(last_remove == row_bit(1), "B removed the cycle after its select");
    idle_cycles(4);
    expect_true(requested_tags == '0, "no request for B's resolved tag");
    expect_true(row_removals[1] == 1, "B removed once");
    finish_test();
  endtask

  // A's tag clears in the cycle C is inserted on it, and a later load that
  // is given the same tag does not wait on itself.
  task automatic test_clear_same_cycle();
    int unsigned tags[SLOTS];
    int unsigned a, reused;
    int others;
    start_test("viq_clear_same_cycle");
    reset_dut(2);

    // every other tag goes to loads of other slices, which never resolve here
    others = NUM_TAGS - 1;
    while (others > 0) begin
      for (int s = 0; s < SLOTS && s < others; s++) model.alloc_request[s] = 1'b1;
      begin_cycle();
      end_cycle();
      others -= (others < SLOTS) ? others : SLOTS;
    end
    grant_loads(1, '0, tags);
    a = tags[0];
    put(0, 0, '0, 1'b1, a, 1'b1, 40);
    end_cycle();
    expect_true(model.owned_reg == '1, "the pool empty");

    model.select_rows = row_bit(0);
    idle_cycle();
    idle_cycle();
    begin_cycle();
    report(a, 1'b1);
    end_cycle();
    expect_true(model.clear_reg == tag_bit(a), "A's tag verifying");

    // clear cycle: C inserted on A, and A's tag not yet free
    model.alloc_request[0] = 1'b1;
    begin_cycle();
    expect_true(model.tag_clear == tag_bit(a), "tag_clear carries A");
    expect_true(!model.alloc_grant[0], "no grant while A's tag is carried by tag_clear");
    put(0, 1, tag_bit(a), 1'b0, 0, 1'b1, 41);
    end_cycle();
    expect_true(model.vector_reg[1] == '0, "C's vector empty after the clear");

    model.alloc_request[0] = 1'b1;
    begin_cycle();
    expect_true(model.alloc_grant[0] && model.alloc_tag[0] == a, "A's tag given out again");
    reused = model.alloc_tag[0];
    put(0, 2, '0, 1'b1, reused, 1'b1, 42);
    model.select_rows = row_bit(1);
    end_cycle();
    expect_true(last_remove == row_bit(0), "A removed");

    model.select_rows = row_bit(2);
    idle_cycle();
    expect_true(last_remove == row_bit(1), "C removed the cycle after its select");
    idle_cycle();
    begin_cycle();
    report(reused, 1'b1);
    end_cycle();
    expect_true(model.verify_request == tag_bit(reused), "the new load verifies at once");
    idle_cycle();
    idle_cycle();
    expect_true(last_remove == row_bit(2), "the new load removed");
    finish_test();
  endtask

  // An untagged branch is removed the cycle after its select, before it
  // resolves. Its later misprediction kills the younger row.
  task automatic test_branch_early_remove();
    ckpt_mask_t younger;
    start_test("viq_branch_early_remove");
    reset_dut(2);
    younger = ckpt_mask_t'(1) << 5;

    begin_cycle();
    put(0, 0, '0, 1'b0, 0, 1'b0, 0, 1'b1, 5);
    end_cycle();
    begin_cycle();
    put(0, 1, '0, 1'b0, 0, 1'b1, 50);
    model.select_rows = row_bit(0);
    end_cycle();
    idle_cycle();
    expect_true(last_remove == row_bit(0) && last_branch_verified == younger,
                "branch removed with branch_verified the cycle after its select");
    idle_cycles(3);

    // resolution: a misprediction kills the younger row
    model.kill_valid = 1'b1;
    model.kill_mask = younger;
    model.row_kill = row_bit(1);
    idle_cycle();
    idle_cycles(2);
    expect_true(branch_verified_count[5] == 1, "branch_verified raised once");
    expect_true(branch_reissued_count[5] == 0, "no branch_reissued");
    expect_true(model.valid_reg == '0, "younger row killed");
    finish_test();
  endtask

  // A branch with no tags is removed one cycle after its select. A branch
  // on a tag is removed the cycle after the tag verifies.
  task automatic test_branch_remove_latency();
    int unsigned tags[SLOTS];
    int unsigned a;
    start_test("viq_branch_remove_latency");
    reset_dut(2);

    begin_cycle();
    put(0, 0, '0, 1'b0, 0, 1'b0, 0, 1'b1, 1);
    end_cycle();
    model.select_rows = row_bit(0);
    idle_cycle();
    idle_cycle();
    expect_true(last_remove == row_bit(0) && last_branch_verified[1], "untagged branch removed in one cycle");

    grant_loads(1, '0, tags);
    a = tags[0];
    put(0, 1, '0, 1'b1, a, 1'b1, 60);
    put(1, 2, tag_bit(a), 1'b0, 0, 1'b0, 0, 1'b1, 2);
    end_cycle();
    model.select_rows = row_bit(1) | row_bit(2);
    idle_cycle();
    idle_cycle();
    begin_cycle();
    report(a, 1'b1);
    end_cycle();
    idle_cycle();
    idle_cycle();
    expect_true(last_remove[2] && last_branch_verified[2], "tagged branch removed the cycle after verification");
    idle_cycles(2);
    expect_true(branch_verified_count[1] == 1 && branch_verified_count[2] == 1, "each branch verified once");
    finish_test();
  endtask

  // Kill in the cycle of a misspeculate: A's failure reissues the surviving
  // consumer. B, owned by a killed load of another slice, stays in the
  // broadcast, and its only holder is killed, so nothing acts on it.
  task automatic test_kill_with_misspeculate();
    int unsigned a, b;
    ckpt_mask_t younger;
    start_test("viq_kill_with_misspeculate");
    reset_dut(2);
    younger = ckpt_mask_t'(1) << 2;

    // slot 1 is a load of another slice, younger than branch 2
    model.alloc_request[0] = 1'b1;
    model.alloc_request[1] = 1'b1;
    model.alloc_br_mask[1] = younger;
    begin_cycle();
    a = model.alloc_tag[0];
    b = model.alloc_tag[1];
    put(0, 0, '0, 1'b1, a, 1'b1, 70);
    put(1, 1, tag_bit(a), 1'b0, 0, 1'b1, 71);
    put(2, 2, tag_bit(a) | tag_bit(b), 1'b0, 0, 1'b1, 72);
    end_cycle();
    model.select_rows = 3'b111;
    idle_cycle();
    idle_cycle();

    begin_cycle();
    report(a, 1'b0);
    model.external_misspeculate = tag_bit(b);
    end_cycle();

    model.kill_valid = 1'b1;
    model.kill_mask = younger;
    model.row_kill = row_bit(2);
    begin_cycle();
    expect_true(model.tag_misspeculate == (tag_bit(a) | tag_bit(b)) &&
                    model.tag_clear == (tag_bit(a) | tag_bit(b)),
                "B kept in the broadcast in the cycle of its owner's kill");
    end_cycle();
    expect_true(last_reissue == row_bit(1), "only the surviving consumer reissued");
    idle_cycle();
    expect_true(model.owned_reg == '0, "both tags free");
    finish_test();
  endtask

  // More loads than free tags: the extra loads get no grant and go on
  // untagged in the same cycle. Loads that find no free row belong to
  // another slice.
  task automatic test_tag_exhaustion();
    int granted;
    int next_row;
    tags_t external;
    start_test("viq_tag_exhaustion");
    reset_dut(2);
    granted = 0;
    next_row = 0;
    external = '0;
    for (int c = 0; c < (NUM_TAGS / SLOTS) + 2; c++) begin
      for (int s = 0; s < SLOTS; s++) model.alloc_request[s] = 1'b1;
      begin_cycle();
      expect_true(model.free_count == NUM_TAGS - granted, "free_count of the tags not yet given");
      for (int s = 0; s < SLOTS; s++) begin
        expect_true(model.alloc_grant[s] == (granted < NUM_TAGS), "a grant exactly while tags are free");
        if (next_row < DEPTH) begin
          put(s, next_row, '0, model.alloc_grant[s], model.alloc_tag[s], 1'b1, next_row);
          next_row++;
        end else if (model.alloc_grant[s]) begin
          external[model.alloc_tag[s]] = 1'b1;
        end
        if (model.alloc_grant[s]) granted++;
      end
      end_cycle();
    end
    expect_true(model.owned_reg == '1, "the pool empty");

    // select every row, pass every tagged load, and let the pool refill
    model.select_rows = model.valid_reg;
    idle_cycle();
    idle_cycle();
    model.external_verify = external;
    for (int r = 0; r < DEPTH; r++) begin
      if (model.own_valid_reg[r]) begin
        begin_cycle();
        report(model.own_tag_reg[r], 1'b1);
        end_cycle();
      end
    end
    idle_cycles(3);
    begin_cycle();
    expect_true(model.valid_reg == '0 && model.free_count == NUM_TAGS,
                "every row removed and every tag free");
    end_cycle();
    finish_test();
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM ENVIRONMENT
  // ---------------------------------------------------------------------------
  // Stimulus rules, which the model also checks where it can:
  // - rename accepts nothing in a kill or flush cycle, and a branch ends its
  //   group; every op gets the mask of the checkpoints live at rename, less
  //   any that resolve in the same cycle
  // - an op's vector holds only owned tags of older loads, or of earlier
  //   slots of its group, and never its own tag
  // - the queue stand-in inserts only into rows free at the start of the
  //   cycle, and selects only valid, unissued, uninhibited, unkilled rows
  // - row_kill holds exactly the rows whose mask meets kill_mask, or every
  //   valid row on a flush
  // - a checkpoint of a branch in this slice resolves only after its row was
  //   removed; other checkpoints resolve at any time
  // - the LSU stand-in reports once per tag-owning execution, 2 to 6 cycles
  //   after select and one report a cycle; it drops the report when a
  //   tag_misspeculate column meets the execution's vector or on a flush, and
  //   sometimes still delivers it in the cycle its row is killed
  // - other slices request each of their tags once, while it is owned and
  //   not killed
  int unsigned seed;
  int kill_odds = 40;
  int resolve_odds = 6;
  int flush_odds = 3000;
  int pass_percent = 75;
  int select_percent = 40;
  int empty_percent = 25;

  ckpt_mask_t row_mask[DEPTH];
  ckpt_mask_t active_checkpoints;
  ckpt_mask_t checkpoint_mask[NUM_CKPT];
  bit checkpoint_in_slice[NUM_CKPT];
  bit checkpoint_removed[NUM_CKPT];
  longint checkpoint_cycle[NUM_CKPT];

  bit external_owned[NUM_TAGS];
  ckpt_mask_t external_mask[NUM_TAGS];
  longint external_due[NUM_TAGS];

  bit execution_valid[DEPTH];
  int unsigned execution_tag[DEPTH];
  tags_t execution_vector[DEPTH];
  longint execution_due[DEPTH];

  longint random_inserts;
  longint random_selects;
  longint random_reports;
  longint random_kills;
  longint random_flushes;
  longint random_untagged_loads;
  longint branch_verifies;
  longint branch_reissues;

  function automatic void environment_reset();
    active_checkpoints = '0;
    for (int r = 0; r < DEPTH; r++) begin
      row_mask[r] = '0;
      execution_valid[r] = 1'b0;
    end
    for (int c = 0; c < NUM_CKPT; c++) begin
      checkpoint_mask[c] = '0;
      checkpoint_in_slice[c] = 1'b0;
      checkpoint_removed[c] = 1'b0;
    end
    for (int t = 0; t < NUM_TAGS; t++) external_owned[t] = 1'b0;
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic ckpt_mask_t killed_by(int checkpoint);
    ckpt_mask_t killed = '0;
    killed[checkpoint] = 1'b1;
    for (int c = 0; c < NUM_CKPT; c++) if (active_checkpoints[c] && checkpoint_mask[c][checkpoint]) killed[c] = 1'b1;
    return killed;
  endfunction

  task automatic random_cycle(bit allow_flush = 1'b1);
    ckpt_mask_t resolving, killing, live_mask;
    int kill_checkpoint;
    rows_t free_rows, eligible, inhibit;
    tags_t candidates;
    int slot_kind[SLOTS];
    int slot_row[SLOTS];
    int group_size;
    int report_row;
    bit ended;
    bit flushing;

    // flush, kill, resolve
    resolving = '0;
    killing = '0;
    kill_checkpoint = -1;
    if (allow_flush && $urandom_range(flush_odds - 1) == 0) begin
      model.flush_valid = 1'b1;
      model.row_kill = model.valid_reg;
      random_flushes++;
    end else begin
      for (int c = 0; c < NUM_CKPT; c++) begin
        if (active_checkpoints[c] && cycle > checkpoint_cycle[c] + 1 &&
            (!checkpoint_in_slice[c] || checkpoint_removed[c])) begin
          if (kill_checkpoint < 0 && $urandom_range(kill_odds - 1) == 0) kill_checkpoint = c;
          else if ($urandom_range(resolve_odds - 1) == 0) resolving[c] = 1'b1;
        end
      end
      if (kill_checkpoint >= 0) begin
        killing = killed_by(kill_checkpoint);
        resolving &= ~killing;
        model.kill_valid = 1'b1;
        model.kill_mask = ckpt_mask_t'(1) << kill_checkpoint;
        for (int r = 0; r < DEPTH; r++)
          if (model.valid_reg[r] && row_mask[r][kill_checkpoint]) model.row_kill[r] = 1'b1;
        random_kills++;
      end
      model.resolve_mask = resolving;
    end

    // rename group
    group_size = 0;
    live_mask = active_checkpoints & ~resolving;
    if (!model.kill_valid && !model.flush_valid) begin
      free_rows = ~model.valid_reg;
      ended = 1'b0;
      for (int s = 0; s < SLOTS && !ended; s++) begin
        int kind;
        int pick;
        if (chance(15)) break;
        pick = $urandom_range(99);
        kind = pick < 40 ? KIND_ALU : pick < 65 ? KIND_LOAD : pick < 75 ? KIND_BRANCH :
            pick < 92 ? KIND_OTHER_LOAD : KIND_OTHER_BRANCH;
        if ((kind == KIND_BRANCH || kind == KIND_OTHER_BRANCH) && active_checkpoints == '1)
          kind = KIND_ALU;
        slot_row[s] = NO_ROW;
        if (kind == KIND_ALU || kind == KIND_LOAD || kind == KIND_BRANCH) begin
          if (free_rows == '0) break;
          do slot_row[s] = $urandom_range(DEPTH - 1); while (!free_rows[slot_row[s]]);
          free_rows[slot_row[s]] = 1'b0;
        end
        slot_kind[s] = kind;
        if (kind == KIND_LOAD || kind == KIND_OTHER_LOAD) begin
          model.alloc_request[s] = 1'b1;
          model.alloc_br_mask[s] = live_mask;
        end
        if (kind == KIND_BRANCH || kind == KIND_OTHER_BRANCH) ended = 1'b1;
        group_size++;
      end
    end

    begin_cycle();

    // inserts
    candidates = model.owned_reg & ~model.killed_tags;
    for (int s = 0; s < group_size; s++) begin
      tags_t vector = '0;
      if (!chance(empty_percent)) begin
        for (int t = 0; t < NUM_TAGS; t++) if (candidates[t] && chance(20)) vector[t] = 1'b1;
      end
      if (slot_kind[s] == KIND_OTHER_LOAD) begin
        if (model.alloc_grant[s]) begin
          external_owned[model.alloc_tag[s]] = 1'b1;
          external_mask[model.alloc_tag[s]] = live_mask;
          external_due[model.alloc_tag[s]] = cycle + $urandom_range(3, 40);
          candidates[model.alloc_tag[s]] = 1'b1;
        end
      end else if (slot_kind[s] == KIND_OTHER_BRANCH || slot_kind[s] == KIND_BRANCH) begin
        int checkpoint;
        do checkpoint = $urandom_range(NUM_CKPT - 1); while (active_checkpoints[checkpoint] || resolving[checkpoint]);
        checkpoint_mask[checkpoint] = live_mask;
        checkpoint_in_slice[checkpoint] = (slot_kind[s] == KIND_BRANCH);
        checkpoint_removed[checkpoint] = 1'b0;
        checkpoint_cycle[checkpoint] = cycle;
        active_checkpoints[checkpoint] = 1'b1;
        if (slot_kind[s] == KIND_BRANCH) begin
          put(s, slot_row[s], vector, 1'b0, 0, chance(20), $urandom_range(NUM_PREGS - 1), 1'b1, checkpoint);
          row_mask[slot_row[s]] = live_mask;
        end
      end else begin
        bit owns = slot_kind[s] == KIND_LOAD && model.alloc_grant[s];
        if (slot_kind[s] == KIND_LOAD && !owns) random_untagged_loads++;
        put(s, slot_row[s], vector, owns, owns ? model.alloc_tag[s] : 0, chance(90),
            $urandom_range(NUM_PREGS - 1));
        row_mask[slot_row[s]] = live_mask;
        if (owns) candidates[model.alloc_tag[s]] = 1'b1;
      end
      if (slot_row[s] != NO_ROW) random_inserts++;
    end

    // selects
    inhibit = '0;
    for (int r = 0; r < DEPTH; r++) if (|(model.vector_reg[r] & model.tag_misspeculate)) inhibit[r] = 1'b1;
    eligible = model.valid_reg & ~model.issued_reg & ~inhibit & ~model.row_kill;
    for (int r = 0; r < DEPTH; r++) begin
      if (eligible[r] && chance(select_percent)) begin
        model.select_rows[r] = 1'b1;
        random_selects++;
        if (model.own_valid_reg[r] && !model.tag_clear[model.own_tag_reg[r]]) begin
          execution_valid[r] = 1'b1;
          execution_tag[r] = model.own_tag_reg[r];
          execution_vector[r] = model.vector_reg[r];
          execution_due[r] = cycle + $urandom_range(2, 6);
        end
      end
    end

    // lsu report
    report_row = NO_ROW;
    for (int r = 0; r < DEPTH; r++) begin
      if (!execution_valid[r] || model.select_rows[r]) continue;
      if (model.flush_valid || |(execution_vector[r] & model.tag_misspeculate)) begin
        execution_valid[r] = 1'b0;
        continue;
      end
      if (model.row_kill[r] && (execution_due[r] > cycle || !chance(50))) begin
        execution_valid[r] = 1'b0;
        continue;
      end
      if (execution_due[r] <= cycle && (report_row == NO_ROW || execution_due[r] < execution_due[report_row]))
        report_row = r;
    end
    if (report_row != NO_ROW) begin
      report(execution_tag[report_row], chance(pass_percent));
      execution_valid[report_row] = 1'b0;
      random_reports++;
    end

    // other slices
    if (!model.flush_valid) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (external_owned[t] && model.killed_tags[t]) external_owned[t] = 1'b0;
        if (external_owned[t] && external_due[t] <= cycle) begin
          if (chance(80)) model.external_verify[t] = 1'b1;
          else model.external_misspeculate[t] = 1'b1;
          external_owned[t] = 1'b0;
        end
      end
    end

    flushing = model.flush_valid;
    end_cycle();

    // bookkeeping after the clock
    for (int r = 0; r < DEPTH; r++) execution_vector[r] &= ~last_tag_clear;
    for (int c = 0; c < NUM_CKPT; c++) if (last_branch_verified[c]) checkpoint_removed[c] = 1'b1;
    if (killing != '0 || resolving != '0) begin
      active_checkpoints &= ~(killing | resolving);
      for (int r = 0; r < DEPTH; r++) row_mask[r] &= ~resolving;
      for (int c = 0; c < NUM_CKPT; c++) checkpoint_mask[c] &= ~resolving;
      for (int t = 0; t < NUM_TAGS; t++) external_mask[t] &= ~resolving;
    end
    if (flushing) begin
      active_checkpoints = '0;
      for (int t = 0; t < NUM_TAGS; t++) external_owned[t] = 1'b0;
      for (int r = 0; r < DEPTH; r++) execution_valid[r] = 1'b0;
    end
  endtask

  task automatic random_cycles(int count, bit allow_flush = 1'b1);
    repeat (count) random_cycle(allow_flush);
  endtask

  // The dense profile selects most ready rows, fails half the checks and
  // kills often, so that chains invalidate while their rows are issued.
  function automatic void set_profile(bit dense);
    kill_odds = dense ? 15 : 40;
    resolve_odds = dense ? 4 : 6;
    flush_odds = dense ? 1000 : 3000;
    pass_percent = dense ? 50 : 75;
    select_percent = dense ? 80 : 40;
    empty_percent = dense ? 10 : 25;
  endfunction

  task automatic test_random(string profile);
    start_test($sformatf("viq_random_%s_seed%0d", profile, seed));
    set_profile(profile == "dense");
    reset_dut(2);
    random_inserts = 0;
    random_selects = 0;
    random_reports = 0;
    random_kills = 0;
    random_flushes = 0;
    random_untagged_loads = 0;
    clear_corner_cases();
    random_cycles(RANDOM_CYCLES);
    $display("%s: %0d cycles, %0d inserts, %0d selects, %0d reports, %0d kills, %0d flushes, %0d untagged loads",
             test_name, RANDOM_CYCLES, random_inserts, random_selects, random_reports, random_kills,
             random_flushes, random_untagged_loads);
    $display("%s: %0d memorized checks, %0d memorized verifies, %0d reports dropped by the slice, %0d kills with a misspeculate, %0d broadcasts dropped by a kill, %0d inserts on a clearing tag, %0d cycles with a waiting row inhibited, %0d cycles with a killed row inhibited, %0d branches verified, %0d branches reissued",
             test_name, memorized_checks, memorized_verifies, dropped_reports, kills_with_misspeculate,
             killed_broadcasts, inserts_on_clear, waiting_rows_inhibited, killed_rows_inhibited,
             branch_verifies, branch_reissues);
    finish_test();
  endtask

  // runs on until rows and tags are both in flight
  task automatic traffic_in_flight();
    int extra = 0;
    while ((model.valid_reg == '0 || model.owned_reg == '0) && extra < 100) begin
      random_cycle(1'b0);
      extra++;
    end
    expect_true(model.valid_reg != '0 && model.owned_reg != '0, "rows and tags in flight");
  endtask

  // Flush in mid-traffic, then traffic again.
  task automatic test_flush_mid_traffic();
    start_test("viq_flush_mid_traffic");
    reset_dut(2);
    random_cycles(300, 1'b0);
    traffic_in_flight();
    model.flush_valid = 1'b1;
    model.row_kill = model.valid_reg;
    idle_cycle();
    environment_reset();
    expect_true(model.valid_reg == '0 && model.owned_reg == '0, "the slice and the pool empty after the flush");
    random_cycles(300, 1'b0);
    finish_test();
  endtask

  // Reset in mid-traffic, then inserts and grants in the first cycle after it.
  task automatic test_reset_mid_traffic();
    int unsigned tags[SLOTS];
    start_test("viq_reset_mid_traffic");
    reset_dut(2);
    random_cycles(300, 1'b0);
    traffic_in_flight();
    reset_dut(3);
    clear_counts();
    grant_loads(SLOTS, '0, tags);
    expect_true(model.free_count == NUM_TAGS, "every tag free after reset");
    for (int s = 0; s < SLOTS; s++) put(s, s, '0, 1'b1, tags[s], 1'b1, s);
    end_cycle();
    model.select_rows = 4'hf;
    idle_cycle();
    idle_cycle();
    for (int s = 0; s < SLOTS; s++) begin
      begin_cycle();
      report(tags[s], 1'b1);
      end_cycle();
    end
    idle_cycles(3);
    expect_true(row_removals[0] == 1 && row_removals[3] == 1, "the rows inserted after reset removed");
    random_cycles(300, 1'b0);
    finish_test();
  endtask

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    idle_inputs();
    environment_reset();
    $display("viq testbench: DEPTH %0d, NUM_TAGS %0d, seed %0d", DEPTH, NUM_TAGS, seed);
    @(posedge clk);
    #1;

    test_double_invalidate();
    test_kill_report();
    test_reissue_without_tag();
    test_clear_same_cycle();
    test_branch_early_remove();
    test_branch_remove_latency();
    test_kill_with_misspeculate();
    test_tag_exhaustion();
    test_flush_mid_traffic();
    test_reset_mid_traffic();
    test_random("normal");
    test_random("dense");

    removal_monitor.report("viq");
    recovery_monitor.report("viq");
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

endmodule
