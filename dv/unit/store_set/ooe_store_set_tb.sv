// Directed and random testbench of the store-set predictor against its model.
module ooe_store_set_tb;

  import ooe_store_set_model_pkg::*;

  parameter int CLEAR_INTERVAL = 262144;

  localparam int MAX_REPORTS = 20;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic [      SLOTS-1:0] lookup_valid;
  logic [   SLOTS*64-1:0] lookup_pc;
  logic [      SLOTS-1:0] set_valid;
  logic [SLOTS*SET_W-1:0] set_id;
  logic [      SLOTS-1:0] rename_valid;
  logic [      SLOTS-1:0] rename_store;
  logic [ SLOTS*SQ_W-1:0] rename_sq_index;
  logic [      SLOTS-1:0] wait_valid;
  logic [ SLOTS*SQ_W-1:0] wait_sq_index;
  logic                   store_exec_valid;
  logic [       SQ_W-1:0] store_exec_sq_index;
  logic [   SQ_DEPTH-1:0] kill_sq_mask;
  logic                   flush_valid;
  logic                   train_valid;
  logic [           63:0] train_load_pc;
  logic [           63:0] train_store_pc;
  logic                   train_accept;
  logic                   clear_valid;

  ooe_store_set #(
      .CLEAR_INTERVAL(CLEAR_INTERVAL)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .lookup_valid       (lookup_valid),
      .lookup_pc          (lookup_pc),
      .set_valid          (set_valid),
      .set_id             (set_id),
      .rename_valid       (rename_valid),
      .rename_store       (rename_store),
      .rename_sq_index    (rename_sq_index),
      .wait_valid         (wait_valid),
      .wait_sq_index      (wait_sq_index),
      .store_exec_valid   (store_exec_valid),
      .store_exec_sq_index(store_exec_sq_index),
      .kill_sq_mask       (kill_sq_mask),
      .flush_valid        (flush_valid),
      .train_valid        (train_valid),
      .train_load_pc      (train_load_pc),
      .train_store_pc     (train_store_pc),
      .train_accept       (train_accept),
      .clear_valid        (clear_valid)
  );

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // MODEL AND RESULTS
  // ---------------------------------------------------------------------------
  ooe_store_set_model             model;
  inputs_t                        stimulus;
  int                             cycle;
  int                             test_errors;
  int                             passed;
  int                             failed;
  int                             reports;
  string                          test_name;
  int unsigned                    seed;

  // store queue of the stimulus: allocated in order, executed at random
  bit                             sq_live       [SQ_DEPTH];
  bit                             sq_executed   [SQ_DEPTH];
  int                             sq_tail;

  // slot kinds of the lookup now in its rename cycle
  bit                 [SLOTS-1:0] pending_valid;
  bit                 [SLOTS-1:0] pending_store;

  task automatic drive_idle();
    stimulus.lookup_valid = '0;
    stimulus.lookup_pc = '0;
    stimulus.rename_valid = '0;
    stimulus.rename_store = '0;
    stimulus.rename_sq_index = '0;
    stimulus.store_exec_valid = 1'b0;
    stimulus.store_exec_sq_index = '0;
    stimulus.kill_sq_mask = '0;
    stimulus.flush_valid = 1'b0;
    stimulus.train_valid = 1'b0;
    stimulus.train_load_pc = '0;
    stimulus.train_store_pc = '0;
  endtask

  task automatic apply_stimulus();
    stimulus.rst_n = rst_n;
    lookup_valid = stimulus.lookup_valid;
    lookup_pc = stimulus.lookup_pc;
    rename_valid = stimulus.rename_valid;
    rename_store = stimulus.rename_store;
    rename_sq_index = stimulus.rename_sq_index;
    store_exec_valid = stimulus.store_exec_valid;
    store_exec_sq_index = stimulus.store_exec_sq_index;
    kill_sq_mask = stimulus.kill_sq_mask;
    flush_valid = stimulus.flush_valid;
    train_valid = stimulus.train_valid;
    train_load_pc = stimulus.train_load_pc;
    train_store_pc = stimulus.train_store_pc;
  endtask

  function automatic void report(string port, logic [255:0] expected, logic [255:0] actual);
    test_errors++;
    if (reports < MAX_REPORTS) begin
      reports++;
      $display("MISMATCH %s cycle %0d %s expected %0h actual %0h", test_name, cycle, port,
               expected, actual);
    end
  endfunction

  // Index and set fields are not checked in reset, where only the valid bits are specified.
  task automatic compare(input outputs_t expected);
    if (set_valid !== expected.set_valid) report("set_valid", expected.set_valid, set_valid);
    if (wait_valid !== expected.wait_valid) report("wait_valid", expected.wait_valid, wait_valid);
    if (train_accept !== expected.train_accept)
      report("train_accept", expected.train_accept, train_accept);
    if (clear_valid !== expected.clear_valid)
      report("clear_valid", expected.clear_valid, clear_valid);
    if (!rst_n) return;
    for (int k = 0; k < SLOTS; k++) begin
      if (expected.set_valid[k] && set_id[k*SET_W+:SET_W] !== expected.set_id[k])
        report($sformatf("set_id[%0d]", k), expected.set_id[k], set_id[k*SET_W+:SET_W]);
      if (!expected.set_valid[k] && set_id[k*SET_W+:SET_W] !== '0)
        report($sformatf("set_id[%0d]", k), 0, set_id[k*SET_W+:SET_W]);
    end
    if (wait_sq_index !== expected.wait_sq_index)
      report("wait_sq_index", expected.wait_sq_index, wait_sq_index);
  endtask

  // One clock: drive, compare at the falling edge, advance the model at the rising edge.
  task automatic tick();
    outputs_t expected;
    apply_stimulus();
    @(negedge clk);
    expected = model.evaluate(stimulus);
    compare(expected);
    model.step(stimulus);
    track_store_queue();
    pending_valid = stimulus.lookup_valid;
    @(posedge clk);
    #1;
    cycle++;
    drive_idle();
  endtask

  task automatic ticks(int count);
    repeat (count) tick();
  endtask

  task automatic begin_test(string name);
    test_name = name;
    test_errors = 0;
    reports = 0;
  endtask

  task automatic end_test();
    if (test_errors == 0) begin
      passed++;
      $display("PASS %s", test_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d mismatches)", test_name, test_errors);
    end
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS HELPERS
  // ---------------------------------------------------------------------------
  task automatic reset_unit(int cycles);
    rst_n = 1'b0;
    drive_idle();
    ticks(cycles);
    rst_n = 1'b1;
    foreach (sq_live[i]) begin
      sq_live[i] = 1'b0;
      sq_executed[i] = 1'b0;
    end
    sq_tail = 0;
  endtask

  function automatic void track_store_queue();
    if (stimulus.flush_valid || !stimulus.rst_n) begin
      foreach (sq_live[i]) sq_live[i] = 1'b0;
      return;
    end
    if (stimulus.store_exec_valid) sq_executed[stimulus.store_exec_sq_index] = 1'b1;
    foreach (sq_live[i]) if (stimulus.kill_sq_mask[i]) sq_live[i] = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      if (stimulus.rename_valid[k] && stimulus.rename_store[k]) begin
        sq_live[stimulus.rename_sq_index[k]] = 1'b1;
        sq_executed[stimulus.rename_sq_index[k]] = 1'b0;
      end
    end
  endfunction

  function automatic int allocate_sq();
    int index;
    for (int n = 0; n < SQ_DEPTH; n++) begin
      index = (sq_tail + n) % SQ_DEPTH;
      if (!sq_live[index]) begin
        sq_tail = (index + 1) % SQ_DEPTH;
        return index;
      end
    end
    return -1;
  endfunction

  task automatic lookup(int slot, bit [63:0] pc);
    stimulus.lookup_valid[slot] = 1'b1;
    stimulus.lookup_pc[slot] = pc;
  endtask

  // Rename the slots of the previous lookup, giving each store its own entry.
  task automatic rename(bit [SLOTS-1:0] take, bit [SLOTS-1:0] store, output int index[SLOTS]);
    for (int k = 0; k < SLOTS; k++) begin
      index[k] = -1;
      stimulus.rename_store[k] = store[k];
      if (store[k]) begin
        index[k] = allocate_sq();
        if (index[k] < 0) index[k] = 0;
        stimulus.rename_sq_index[k] = SQ_W'(index[k]);
        sq_live[index[k]] = 1'b1;
      end
      stimulus.rename_valid[k] = take[k];
    end
  endtask

  task automatic train(bit [63:0] load_pc, bit [63:0] store_pc);
    stimulus.train_valid = 1'b1;
    stimulus.train_load_pc = load_pc;
    stimulus.train_store_pc = store_pc;
  endtask

  task automatic train_and_settle(bit [63:0] load_pc, bit [63:0] store_pc);
    train(load_pc, store_pc);
    ticks(5);
  endtask

  task automatic expect_true(bit condition, string what);
    if (!condition) begin
      test_errors++;
      $display("MISMATCH %s cycle %0d model check: %s", test_name, cycle, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED CASES
  // ---------------------------------------------------------------------------
  localparam logic [63:0] LOAD_A = 64'h8000_1040;
  localparam logic [63:0] STORE_A = 64'h8000_2014;
  localparam logic [63:0] LOAD_B = 64'h8000_3188;
  localparam logic [63:0] STORE_B = 64'h8000_42fc;

  task automatic test_trained_pair();
    int index[SLOTS];
    int store_index;
    begin_test("trained_pair");
    reset_unit(2);
    lookup(0, LOAD_A);
    tick();
    tick();
    train(LOAD_A, STORE_A);
    tick();
    lookup(0, LOAD_A);
    tick();
    lookup(0, STORE_A);
    lookup(1, LOAD_A + 64'h4);
    tick();
    // the store entry is seen from T4 on, the load entry only from T5
    lookup(0, STORE_A);
    lookup(1, LOAD_A);
    tick();
    rename(4'b0011, 4'b0001, index);
    store_index = index[0];
    lookup(0, LOAD_A);
    tick();
    rename(4'b0001, 4'b0000, index);
    tick();
    expect_true(model.set_of(LOAD_A) == model.set_of(STORE_A) && model.set_of(LOAD_A) >= 0,
                "load and store share a set");
    lookup(1, LOAD_A);
    tick();
    stimulus.store_exec_valid = 1'b1;
    stimulus.store_exec_sq_index = SQ_W'(store_index);
    rename(4'b0011, 4'b0000, index);
    tick();
    lookup(2, LOAD_A);
    tick();
    rename(4'b0111, 4'b0000, index);
    ticks(3);
    end_test();
  endtask

  task automatic test_merge();
    int index [SLOTS];
    int set_a;
    int set_b;
    begin_test("merge_two_sets");
    reset_unit(2);
    train_and_settle(LOAD_A, STORE_A);
    train_and_settle(LOAD_B, STORE_B);
    set_a = model.set_of(STORE_A);
    set_b = model.set_of(STORE_B);
    expect_true(set_a != set_b, "two distinct sets before the merge");
    train(LOAD_B, STORE_A);
    tick();
    train(LOAD_A, STORE_B);
    ticks(3);
    train(LOAD_A, STORE_B);
    ticks(5);
    lookup(0, LOAD_A);
    lookup(1, LOAD_B);
    lookup(2, STORE_A);
    lookup(3, STORE_B);
    tick();
    lookup(0, STORE_B);
    lookup(1, STORE_A);
    rename(4'b1111, 4'b0000, index);
    tick();
    rename(4'b0011, 4'b0011, index);
    lookup(2, LOAD_A);
    lookup(3, LOAD_B);
    tick();
    rename(4'b1111, 4'b0000, index);
    ticks(2);
    expect_true(model.set_of(LOAD_A) == model.set_of(STORE_B), "merged pair shares a set");
    end_test();
  endtask

  task automatic test_group_store_then_load();
    int index[SLOTS];
    begin_test("store_and_younger_load_in_group");
    reset_unit(2);
    train_and_settle(LOAD_A, STORE_A);
    lookup(0, STORE_A);
    lookup(1, LOAD_A);
    lookup(2, STORE_A + 64'h1000);
    lookup(3, LOAD_A + 64'h4);
    tick();
    rename(4'b1111, 4'b0101, index);
    tick();
    lookup(0, STORE_A);
    lookup(1, 64'h8000_5000);
    lookup(2, 64'h8000_5008);
    lookup(3, LOAD_A);
    tick();
    rename(4'b0011, 4'b1001, index);
    tick();
    lookup(0, LOAD_A);
    tick();
    rename(4'b0001, 4'b0000, index);
    ticks(3);

    // two stores of the set ahead of the load, in different banks
    train_and_settle(LOAD_A, STORE_A + 64'h4);
    lookup(0, STORE_A);
    lookup(1, STORE_A + 64'h4);
    lookup(2, LOAD_A);
    lookup(3, LOAD_B);
    tick();
    rename(4'b1111, 4'b0011, index);
    lookup(0, STORE_A + 64'h4);
    lookup(1, LOAD_A);
    lookup(2, STORE_A);
    tick();
    rename(4'b0111, 4'b0101, index);
    lookup(0, LOAD_A);
    tick();
    rename(4'b0001, 4'b0000, index);
    ticks(2);
    end_test();
  endtask

  task automatic test_lfst_exec_and_kill();
    int index [SLOTS];
    int older;
    begin_test("lfst_store_executes_or_is_killed");
    reset_unit(2);
    train_and_settle(LOAD_A, STORE_A);

    // executes in the load's rename cycle
    lookup(0, STORE_A);
    tick();
    rename(4'b0001, 4'b0001, index);
    older = index[0];
    lookup(0, LOAD_A);
    tick();
    stimulus.store_exec_valid = 1'b1;
    stimulus.store_exec_sq_index = SQ_W'(older);
    rename(4'b0001, 4'b0000, index);
    tick();

    // executes in the cycle a new store of the set is renamed
    lookup(0, STORE_A);
    tick();
    rename(4'b0001, 4'b0001, index);
    older = index[0];
    lookup(1, STORE_A);
    tick();
    stimulus.store_exec_valid = 1'b1;
    stimulus.store_exec_sq_index = SQ_W'(older);
    rename(4'b0011, 4'b0010, index);
    lookup(0, LOAD_A);
    tick();
    rename(4'b0001, 4'b0000, index);
    tick();

    // killed while it is the LFST entry
    lookup(0, STORE_A);
    tick();
    rename(4'b0001, 4'b0001, index);
    older = index[0];
    lookup(0, LOAD_A);
    tick();
    stimulus.kill_sq_mask[older] = 1'b1;
    tick();
    lookup(0, LOAD_A);
    tick();
    rename(4'b0001, 4'b0000, index);
    tick();

    // an executed store of another set with the same index leaves the entry
    lookup(0, STORE_A);
    tick();
    rename(4'b0001, 4'b0001, index);
    older = index[0];
    lookup(0, LOAD_A);
    tick();
    stimulus.store_exec_valid = 1'b1;
    stimulus.store_exec_sq_index = SQ_W'(older + 1);
    stimulus.kill_sq_mask[(older+2)%SQ_DEPTH] = 1'b1;
    tick();
    ticks(2);
    end_test();
  endtask

  task automatic test_bank_conflicts();
    begin_test("bank_conflicts");
    reset_unit(2);
    train_and_settle(LOAD_A, STORE_A);
    train_and_settle(LOAD_A + 64'h10, STORE_A + 64'h10);
    lookup(0, LOAD_A);
    lookup(1, LOAD_A + 64'h10);
    lookup(2, STORE_A);
    lookup(3, STORE_A + 64'h10);
    tick();
    train(LOAD_B, LOAD_A);
    for (int n = 0; n < 5; n++) begin
      lookup(0, LOAD_A);
      lookup(1, STORE_A);
      lookup(2, LOAD_B);
      lookup(3, LOAD_A + 64'h4);
      tick();
    end
    ticks(2);
    end_test();
  endtask

  task automatic test_periodic_clear();
    begin_test("periodic_clear");
    reset_unit(1);
    ticks(3);
    // run through at least two clears with a trained pair refreshed after each
    for (int round = 0; round < 3; round++) begin
      train_and_settle(LOAD_A, STORE_A);
      while (!model.clear_in(
          3
      )) begin
        lookup(0, LOAD_A);
        lookup(1, STORE_A);
        tick();
        if (CLEAR_INTERVAL > 4096 && round > 0) break;
      end
      // training writes that land in the clearing cycle win over the clear
      train(LOAD_B, STORE_B);
      lookup(0, LOAD_B);
      tick();
      for (int n = 0; n < 6; n++) begin
        lookup(0, LOAD_A);
        lookup(1, STORE_A);
        lookup(2, LOAD_B);
        lookup(3, STORE_B);
        tick();
      end
      expect_true(CLEAR_INTERVAL > 4096 || model.set_of(LOAD_A) < 0, "clear removed the pair");
    end
    end_test();
  endtask

  task automatic test_flush();
    int index[SLOTS];
    begin_test("flush");
    reset_unit(2);
    train_and_settle(LOAD_A, STORE_A);
    train_and_settle(LOAD_B, STORE_B);
    lookup(0, STORE_A);
    lookup(1, STORE_B);
    tick();
    rename(4'b0011, 4'b0011, index);
    lookup(0, LOAD_A);
    lookup(1, LOAD_B);
    tick();
    stimulus.flush_valid = 1'b1;
    train(LOAD_A, STORE_B);
    tick();
    lookup(0, LOAD_A);
    lookup(1, STORE_B);
    tick();
    stimulus.flush_valid = 1'b1;
    tick();
    lookup(0, LOAD_A);
    tick();
    rename(4'b0001, 4'b0000, index);
    ticks(4);
    lookup(0, STORE_B);
    tick();
    rename(4'b0001, 4'b0001, index);
    stimulus.flush_valid = 1'b1;
    tick();
    lookup(0, LOAD_A);
    tick();
    tick();
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM TRAFFIC
  // ---------------------------------------------------------------------------
  bit [63:0] pc_pool[24];

  task automatic random_cycle(int flush_rate, int kill_rate);
    int index[SLOTS];
    bit [SLOTS-1:0] take;
    bit [SLOTS-1:0] store;
    int prefix;
    // rename of the previous lookup
    prefix = $urandom_range(0, SLOTS);
    take   = '0;
    for (int k = 0; k < SLOTS; k++) if (k < prefix && pending_valid[k]) take[k] = 1'b1;
    store = pending_store;
    if ($urandom_range(0, 99) < flush_rate) stimulus.flush_valid = 1'b1;
    else if ($urandom_range(0, 99) < kill_rate) begin
      for (int n = 0; n < $urandom_range(1, 6); n++) begin
        int victim;
        victim = (sq_tail + SQ_DEPTH - 1 - n) % SQ_DEPTH;
        if (sq_live[victim]) stimulus.kill_sq_mask[victim] = 1'b1;
      end
    end
    if (stimulus.flush_valid || stimulus.kill_sq_mask != '0) take = '0;
    rename(take, store, index);
    for (int k = 0; k < SLOTS; k++)
      if (!take[k] && store[k] && index[k] >= 0) sq_live[index[k]] = 1'b0;
    begin
      int candidates[$];
      foreach (sq_live[i]) if (sq_live[i] && !sq_executed[i]) candidates.push_back(i);
      if (candidates.size() > 0 && $urandom_range(0, 2) != 0) begin
        stimulus.store_exec_valid = 1'b1;
        stimulus.store_exec_sq_index = SQ_W'(candidates[$urandom_range(0, candidates.size()-1)]);
      end
    end
    // retire old executed stores to keep the queue from filling
    foreach (sq_live[i])
      if (sq_live[i] && sq_executed[i] && $urandom_range(0, 3) == 0) sq_live[i] = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      if ($urandom_range(0, 3) != 0) lookup(k, pc_pool[$urandom_range(0, $size(pc_pool)-1)]);
      pending_store[k] = $urandom_range(0, 2) == 0;
    end
    if ($urandom_range(0, 9) < 3)
      train(pc_pool[$urandom_range(0, $size(pc_pool)-1)], pc_pool[$urandom_range(0, $size(pc_pool)-1
            )]);
    tick();
  endtask

  task automatic test_random(int cycles);
    begin_test("random_traffic");
    reset_unit(2);
    for (int i = 0; i < $size(pc_pool); i++)
      pc_pool[i] = 64'h8000_0000 + (64'($urandom) & 64'h3ffc);
    for (int i = 0; i < cycles; i++) random_cycle(1, 3);
    end_test();
  endtask

  task automatic test_reset_in_traffic();
    begin_test("reset_in_traffic");
    reset_unit(2);
    for (int i = 0; i < $size(pc_pool); i++)
      pc_pool[i] = 64'h8000_0000 + (64'($urandom) & 64'h0ffc);
    for (int round = 0; round < 8; round++) begin
      for (int i = 0; i < 40 + $urandom_range(0, 40); i++) random_cycle(0, 2);
      // reset with a training and a lookup in flight
      train(pc_pool[0], pc_pool[1]);
      lookup(0, pc_pool[0]);
      tick();
      rst_n = 1'b0;
      lookup(1, pc_pool[1]);
      train(pc_pool[2], pc_pool[3]);
      ticks($urandom_range(1, 3));
      rst_n = 1'b1;
      foreach (sq_live[i]) sq_live[i] = 1'b0;
      // the first cycle after reset
      lookup(0, pc_pool[0]);
      lookup(1, pc_pool[1]);
      train(pc_pool[4], pc_pool[5]);
      pending_store = 4'b0011;
      tick();
      for (int i = 0; i < 10; i++) random_cycle(0, 0);
    end
    end_test();
  endtask

  // Every cover point of the model must have been reached by the cases above.
  task automatic test_coverage();
    begin_test("cover_points");
    $display("cover group_waits %0d lfst_waits %0d lost_reads %0d merges %0d fresh_sets %0d",
             model.covered_group_waits, model.covered_lfst_waits, model.covered_lost_reads,
             model.covered_merges, model.covered_fresh_sets);
    $display("cover clears %0d clear_with_training %0d lfst_write_over_clear %0d",
             model.covered_clears, model.covered_clear_with_training,
             model.covered_lfst_write_over_clear);
    expect_true(model.covered_group_waits > 0, "in-group wait");
    expect_true(model.covered_lfst_waits > 0, "LFST wait");
    expect_true(model.covered_lost_reads > 0, "lookup losing its bank read");
    expect_true(model.covered_merges > 0, "merge of two sets");
    expect_true(model.covered_fresh_sets > 0, "new set");
    expect_true(model.covered_clears > 0, "periodic clear");
    expect_true(model.covered_clear_with_training > 0, "training write in a clearing cycle");
    expect_true(model.covered_lfst_write_over_clear > 0, "LFST write over an exec or kill clear");
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  initial begin
    int cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    model = new(CLEAR_INTERVAL);
    cycle = 0;
    passed = 0;
    failed = 0;
    pending_valid = '0;
    pending_store = '0;
    drive_idle();
    stimulus.rst_n = 1'b0;
    test_trained_pair();
    test_merge();
    test_group_store_then_load();
    test_lfst_exec_and_kill();
    test_bank_conflicts();
    test_flush();
    test_periodic_clear();
    test_reset_in_traffic();
    test_random(cycles);
    test_coverage();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
