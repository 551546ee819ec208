// Directed and random testbench of the speculation governor against its model.
module ooe_governor_tb;

  import ooe_governor_model_pkg::*;

  parameter int INT_IQ_DEPTH = 24;
  parameter int MEM_IQ_DEPTH = 20;
  parameter int WINDOW_ISSUES = 1024;
  parameter int HIGH_WATER = 48;
  parameter int LOW_WATER = 16;

  localparam int MAX_REPORTS = 20;
  localparam logic [7:0] SPEC_CTL_RESET = 8'h20;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  logic [         7:0] spec_ctl;
  logic [   SLOTS-1:0] lookup_valid;
  logic [SLOTS*64-1:0] lookup_pc;
  logic [   SLOTS-1:0] hit_predict;
  logic [   SLOTS-1:0] addr_allow;
  logic [   SLOTS-1:0] fill_allow;
  logic [   SLOTS-1:0] lead_allow;
  logic                hit_train_valid;
  logic [        63:0] hit_train_pc;
  logic                hit_train_hit;
  logic                train_speculated;
  logic                train_predicted;
  logic                addr_train_valid;
  logic [        63:0] addr_train_pc;
  logic                addr_train_correct;
  logic [QUEUES*2-1:0] issue_count;
  logic [QUEUES*6-1:0] reissue_count;
  logic [         1:0] throttle_level;
  logic [         5:0] iq0_reserve_cap;
  logic [         5:0] iq1_reserve_cap;
  logic [         5:0] mq_reserve_cap;

  ooe_governor #(
      .INT_IQ_DEPTH (INT_IQ_DEPTH),
      .MEM_IQ_DEPTH (MEM_IQ_DEPTH),
      .WINDOW_ISSUES(WINDOW_ISSUES),
      .HIGH_WATER   (HIGH_WATER),
      .LOW_WATER    (LOW_WATER)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .spec_ctl          (spec_ctl),
      .lookup_valid      (lookup_valid),
      .lookup_pc         (lookup_pc),
      .hit_predict       (hit_predict),
      .addr_allow        (addr_allow),
      .fill_allow        (fill_allow),
      .lead_allow        (lead_allow),
      .hit_train_valid   (hit_train_valid),
      .hit_train_pc      (hit_train_pc),
      .hit_train_hit     (hit_train_hit),
      .train_speculated  (train_speculated),
      .train_predicted   (train_predicted),
      .addr_train_valid  (addr_train_valid),
      .addr_train_pc     (addr_train_pc),
      .addr_train_correct(addr_train_correct),
      .issue_count       (issue_count),
      .reissue_count     (reissue_count),
      .throttle_level    (throttle_level),
      .iq0_reserve_cap   (iq0_reserve_cap),
      .iq1_reserve_cap   (iq1_reserve_cap),
      .mq_reserve_cap    (mq_reserve_cap)
  );

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // MODEL AND RESULTS
  // ---------------------------------------------------------------------------
  ooe_governor_model       model;
  inputs_t                 stimulus;
  logic              [7:0] spec_ctl_value;
  int                      cycle;
  int                      test_errors;
  int                      passed;
  int                      failed;
  int                      reports;
  string                   test_name;
  int unsigned             seed;

  task automatic drive_idle();
    stimulus.lookup_valid = '0;
    stimulus.lookup_pc = '0;
    stimulus.hit_train_valid = 1'b0;
    stimulus.hit_train_pc = '0;
    stimulus.hit_train_hit = 1'b0;
    stimulus.train_speculated = 1'b0;
    stimulus.train_predicted = 1'b0;
    stimulus.addr_train_valid = 1'b0;
    stimulus.addr_train_pc = '0;
    stimulus.addr_train_correct = 1'b0;
    stimulus.issue_count = '0;
    stimulus.reissue_count = '0;
  endtask

  task automatic apply_stimulus();
    stimulus.rst_n = rst_n;
    stimulus.spec_ctl = spec_ctl_value;
    spec_ctl = stimulus.spec_ctl;
    lookup_valid = stimulus.lookup_valid;
    lookup_pc = stimulus.lookup_pc;
    hit_train_valid = stimulus.hit_train_valid;
    hit_train_pc = stimulus.hit_train_pc;
    hit_train_hit = stimulus.hit_train_hit;
    train_speculated = stimulus.train_speculated;
    train_predicted = stimulus.train_predicted;
    addr_train_valid = stimulus.addr_train_valid;
    addr_train_pc = stimulus.addr_train_pc;
    addr_train_correct = stimulus.addr_train_correct;
    issue_count = stimulus.issue_count;
    reissue_count = stimulus.reissue_count;
  endtask

  function automatic void report(string port, logic [63:0] expected, logic [63:0] actual);
    test_errors++;
    if (reports < MAX_REPORTS) begin
      reports++;
      $display("MISMATCH %s cycle %0d %s expected %0h actual %0h", test_name, cycle, port,
               expected, actual);
    end
  endfunction

  task automatic compare(input outputs_t expected);
    if (hit_predict !== expected.hit_predict)
      report("hit_predict", expected.hit_predict, hit_predict);
    if (addr_allow !== expected.addr_allow) report("addr_allow", expected.addr_allow, addr_allow);
    if (fill_allow !== expected.fill_allow) report("fill_allow", expected.fill_allow, fill_allow);
    if (lead_allow !== expected.lead_allow) report("lead_allow", expected.lead_allow, lead_allow);
    if (throttle_level !== expected.throttle_level)
      report("throttle_level", expected.throttle_level, throttle_level);
    if (iq0_reserve_cap !== expected.iq0_reserve_cap)
      report("iq0_reserve_cap", expected.iq0_reserve_cap, iq0_reserve_cap);
    if (iq1_reserve_cap !== expected.iq1_reserve_cap)
      report("iq1_reserve_cap", expected.iq1_reserve_cap, iq1_reserve_cap);
    if (mq_reserve_cap !== expected.mq_reserve_cap)
      report("mq_reserve_cap", expected.mq_reserve_cap, mq_reserve_cap);
  endtask

  // One clock: drive, compare at the falling edge, advance the model at the rising edge.
  task automatic tick();
    apply_stimulus();
    @(negedge clk);
    compare(model.evaluate(stimulus));
    model.step(stimulus);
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

  task automatic expect_true(bit condition, string what);
    if (!condition) begin
      test_errors++;
      $display("MISMATCH %s cycle %0d model check: %s", test_name, cycle, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS HELPERS
  // ---------------------------------------------------------------------------
  task automatic reset_unit(int cycles);
    rst_n = 1'b0;
    spec_ctl_value = SPEC_CTL_RESET;
    drive_idle();
    ticks(cycles);
    rst_n = 1'b1;
  endtask

  task automatic lookup(int slot, bit [63:0] pc);
    stimulus.lookup_valid[slot] = 1'b1;
    stimulus.lookup_pc[slot] = pc;
  endtask

  task automatic lookup_all(bit [63:0] pc);
    for (int k = 0; k < SLOTS; k++) lookup(k, pc + 64'(k * 4));
  endtask

  task automatic lookup_same(bit [63:0] pc);
    for (int k = 0; k < SLOTS; k++) lookup(k, pc);
  endtask

  // The kind of the training load, shared by both training ports of a cycle
  task automatic train_kind(bit speculated, bit predicted);
    stimulus.train_speculated = speculated;
    stimulus.train_predicted  = predicted;
  endtask

  // a hit-speculated load
  task automatic train_hit(bit [63:0] pc, bit hit);
    stimulus.hit_train_valid = 1'b1;
    stimulus.hit_train_pc = pc;
    stimulus.hit_train_hit = hit;
    train_kind(1'b1, 1'b0);
  endtask

  // a predicted load
  task automatic train_addr(bit [63:0] pc, bit correct);
    stimulus.addr_train_valid = 1'b1;
    stimulus.addr_train_pc = pc;
    stimulus.addr_train_correct = correct;
    train_kind(1'b1, 1'b1);
  endtask

  task automatic drive_issues(int iq0, int iq1, int mq, int reissue0, int reissue1, int reissue2);
    stimulus.issue_count[0]   = 2'(iq0);
    stimulus.issue_count[1]   = 2'(iq1);
    stimulus.issue_count[2]   = 2'(mq);
    stimulus.reissue_count[0] = 6'(reissue0);
    stimulus.reissue_count[1] = 6'(reissue1);
    stimulus.reissue_count[2] = 6'(reissue2);
  endtask

  // Issues of one window, with the given reissues spread over it and lookups
  // of pc every cycle so that the level is seen at the ports.
  task automatic run_window(int reissues, bit [63:0] pc);
    int replayed;
    replayed = 0;
    while (model.issue_total_reg + 8 < WINDOW_ISSUES) begin
      int extra;
      extra = (replayed < reissues) ? 1 : 0;
      drive_issues(3, 3, 2, extra, 0, 0);
      replayed += extra;
      lookup_all(pc);
      tick();
    end
    // close the window exactly on its last issue with the rest of the reissues
    begin
      int remaining;
      int first;
      int second;
      remaining = WINDOW_ISSUES - model.issue_total_reg;
      first = remaining > 3 ? 3 : remaining;
      second = remaining - first > 3 ? 3 : remaining - first;
      drive_issues(first, second, remaining - first - second, 0,
                   reissues - replayed > 63 ? 63 : reissues - replayed, 0);
    end
    lookup_all(pc);
    tick();
    lookup_all(pc);
    tick();
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED CASES
  // ---------------------------------------------------------------------------
  localparam logic [63:0] PC_A = 64'h8000_0100;
  localparam logic [63:0] PC_B = 64'h8000_0904;  // aliases PC_A's entry
  localparam logic [63:0] PC_C = 64'h8000_0230;

  task automatic test_hit_training();
    begin_test("hit_training_and_lookup");
    reset_unit(2);
    spec_ctl_value = 8'h00;
    lookup_all(PC_A);
    tick();
    // a miss clears the counter, seen from the next lookup on
    train_hit(PC_A, 1'b0);
    lookup_all(PC_A);
    tick();
    lookup_all(PC_A);
    tick();
    for (int n = 0; n < 4; n++) begin
      train_hit(PC_A, 1'b1);
      lookup_all(PC_A);
      tick();
    end
    lookup(0, PC_A);
    lookup(2, PC_C);
    tick();
    // an aliasing pc shares the counter
    train_hit(PC_B, 1'b0);
    lookup(1, PC_A);
    lookup(3, PC_B);
    tick();
    lookup(1, PC_A);
    tick();
    for (int n = 0; n < 3; n++) begin
      train_hit(PC_C, n != 1);
      train_addr(PC_C, 1'b1);
      lookup(0, PC_C);
      lookup(1, PC_A);
      tick();
    end
    ticks(2);
    end_test();
  endtask

  task automatic test_address_confidence();
    begin_test("address_confidence_lost_and_regained");
    reset_unit(2);
    spec_ctl_value = 8'h00;
    for (int n = 0; n < 6; n++) begin
      train_addr(PC_A, 1'b0);
      lookup_all(PC_A);
      tick();
      lookup_all(PC_A);
      tick();
    end
    expect_true(model.confidence_counter[table_index(PC_A)] == 0, "confidence at 0");
    for (int n = 0; n < 4; n++) begin
      train_addr(PC_A, 1'b1);
      lookup_all(PC_A);
      tick();
    end
    expect_true(model.confidence_counter[table_index(PC_A)] == 3, "confidence back at 3");
    train_addr(PC_A, 1'b0);
    lookup(0, PC_A);
    tick();
    lookup(0, PC_A);
    tick();
    ticks(2);
    end_test();
  endtask

  // A predicted access may start a fill only at full confidence, and a wrong
  // prediction that cost a fill takes that back at once.
  task automatic test_fill_confidence();
    begin_test("fill_only_at_full_confidence");
    reset_unit(2);
    spec_ctl_value = 8'h00;
    lookup_same(PC_A);
    tick();
    expect_true(addr_allow == 4'hf && fill_allow == 4'h0, "no fill at the reset confidence");
    train_addr(PC_A, 1'b1);
    lookup_same(PC_A);
    tick();
    lookup_same(PC_A);
    tick();
    expect_true(fill_allow == 4'hf, "fill allowed at full confidence");
    lookup(0, PC_A);
    lookup(1, PC_C);
    tick();
    expect_true(fill_allow == 4'h1, "fill allowed only for the confident pc");
    train_addr(PC_A, 1'b0);
    lookup_same(PC_A);
    tick();
    lookup_same(PC_A);
    tick();
    expect_true(addr_allow == 4'h0 && fill_allow == 4'h0, "a wrong prediction clears the fill");
    for (int n = 0; n < 3; n++) begin
      train_addr(PC_A, 1'b1);
      lookup_same(PC_A);
      tick();
    end
    spec_ctl_value = 8'h01;
    lookup_same(PC_A);
    tick();
    lookup_same(PC_A);
    tick();
    expect_true(fill_allow == 4'h0, "no fill with address prediction off");
    ticks(2);
    end_test();
  endtask

  // Unspeculated loads that stay right lift a counter only to 2, and a
  // predicted load's hit is not taken, so a pc reaches full confidence only
  // through a speculation that paid.
  task automatic test_paid_confidence();
    begin_test("full_confidence_needs_a_paid_speculation");
    reset_unit(2);
    spec_ctl_value = 8'h00;
    for (int n = 0; n < 4; n++) begin
      train_addr(PC_A, 1'b1);
      train_kind(1'b0, 1'b0);
      lookup_same(PC_A);
      tick();
    end
    lookup_same(PC_A);
    tick();
    expect_true(model.confidence_counter[table_index(PC_A)] == 2, "unused predictions hold at 2");
    expect_true(addr_allow == 4'hf && fill_allow == 4'h0, "allowed at level 0, no fill");
    train_addr(PC_A, 1'b1);
    lookup_same(PC_A);
    tick();
    lookup_same(PC_A);
    tick();
    expect_true(fill_allow == 4'hf, "a used prediction that paid gives full confidence");
    train_addr(PC_A, 1'b0);
    tick();
    for (int n = 0; n < 3; n++) begin
      train_addr(PC_A, 1'b1);
      train_kind(1'b0, 1'b0);
      tick();
    end
    expect_true(model.confidence_counter[table_index(PC_A)] == 2, "held at 2 after a failure");

    for (int n = 0; n < 4; n++) begin
      train_hit(PC_C, 1'b1);
      train_kind(1'b0, 1'b0);
      lookup_same(PC_C);
      tick();
    end
    expect_true(model.hit_counter[table_index(PC_C)] == 2, "untagged hits hold at 2");
    train_hit(PC_C, 1'b1);
    train_kind(1'b1, 1'b1);
    lookup_same(PC_C);
    tick();
    expect_true(model.hit_counter[table_index(PC_C)] == 2, "a predicted load's hit is not taken");
    train_hit(PC_C, 1'b1);
    lookup_same(PC_C);
    tick();
    lookup_same(PC_C);
    tick();
    expect_true(model.hit_counter[table_index(PC_C)] == 3 && lead_allow == 4'h0,
                "a hit-speculated hit gives full confidence");
    train_hit(PC_C, 1'b0);
    train_kind(1'b1, 1'b1);
    lookup_same(PC_C);
    tick();
    expect_true(model.hit_counter[table_index(PC_C)] == 0, "a predicted load's miss is taken");
    ticks(2);
    end_test();
  endtask

  // A lead fill is allowed for a load that missed in one of its last three
  // reads, at any address confidence, and never with address prediction off.
  task automatic test_lead_allow();
    begin_test("lead_allow_after_a_miss");
    reset_unit(2);
    spec_ctl_value = 8'h00;
    lookup_same(PC_A);
    tick();
    expect_true(lead_allow == 4'hf, "lead allowed at the reset hit counter");
    train_hit(PC_A, 1'b1);
    lookup_same(PC_A);
    tick();
    lookup_same(PC_A);
    tick();
    expect_true(lead_allow == 4'h0, "no lead for a load that hits");
    lookup(0, PC_A);
    lookup(1, PC_C);
    tick();
    expect_true(lead_allow == 4'h2, "lead only for the pc that has not hit");
    train_hit(PC_A, 1'b0);
    train_addr(PC_A, 1'b0);
    lookup_same(PC_A);
    tick();
    lookup_same(PC_A);
    tick();
    expect_true(lead_allow == 4'hf && fill_allow == 4'h0, "a miss allows the lead again");
    spec_ctl_value = 8'h02;
    lookup_same(PC_A);
    tick();
    lookup_same(PC_A);
    tick();
    expect_true(lead_allow == 4'hf, "hit speculation off leaves the lead");
    spec_ctl_value = 8'h01;
    lookup_same(PC_A);
    tick();
    lookup_same(PC_A);
    tick();
    expect_true(lead_allow == 4'h0, "no lead with address prediction off");
    ticks(2);
    end_test();
  endtask

  task automatic test_replay_windows();
    begin_test("replay_rate_windows");
    reset_unit(2);
    spec_ctl_value = 8'h00;
    // counters at 3 for PC_A and 2 for PC_C, so each level shows at the ports
    for (int n = 0; n < 2; n++) begin
      train_hit(PC_A, 1'b1);
      tick();
      train_addr(PC_A, 1'b1);
      tick();
    end
    run_window(HIGH_WATER, PC_A);
    expect_true(model.level_reg == 0, "kept at level 0 on the mark");
    run_window(HIGH_WATER + 1, PC_A);
    expect_true(model.level_reg == 1, "level 1 after a window above the mark");
    run_window(HIGH_WATER + 5, PC_C);
    expect_true(model.level_reg == 2, "level 2 after two windows above the mark");
    run_window(HIGH_WATER * 2, PC_A);
    expect_true(model.level_reg == 2, "level saturates at 2");
    run_window(LOW_WATER + 1, PC_C);
    expect_true(model.level_reg == 2, "kept between the marks");
    run_window(LOW_WATER, PC_C);
    expect_true(model.level_reg == 1, "lowered at the low mark");
    run_window(HIGH_WATER, PC_A);
    expect_true(model.level_reg == 1, "kept at level 1 on the mark");
    run_window(0, PC_A);
    run_window(0, PC_C);
    expect_true(model.level_reg == 0, "back to level 0");

    // a window closed by an overshooting cycle, with reissues in the closing cycle
    while (model.issue_total_reg + 9 < WINDOW_ISSUES) begin
      drive_issues(3, 3, 3, 0, 0, 0);
      tick();
    end
    drive_issues(3, 3, 3, 20, 20, 20);
    tick();
    drive_issues(3, 3, 3, 63, 63, 63);
    lookup_all(PC_A);
    tick();
    lookup_all(PC_A);
    tick();

    // reissues with no issues saturate the counter
    for (int n = 0; n < 30; n++) begin
      drive_issues(0, 0, 0, 63, 63, 63);
      tick();
    end
    run_window(0, PC_A);
    ticks(2);
    end_test();
  endtask

  task automatic test_spec_ctl_changes();
    begin_test("mspecctl_under_traffic");
    reset_unit(2);
    for (int n = 0; n < 400; n++) begin
      if ($urandom_range(0, 3) == 0) spec_ctl_value = 8'($urandom);
      for (int k = 0; k < SLOTS; k++)
      if ($urandom_range(0, 3) != 0) lookup(k, 64'h8000_0000 + 64'($urandom_range(0, 15) * 4));
      if ($urandom_range(0, 1) != 0)
        train_hit(64'h8000_0000 + 64'($urandom_range(0, 15) * 4), 1'($urandom));
      if ($urandom_range(0, 1) != 0)
        train_addr(64'h8000_0000 + 64'($urandom_range(0, 15) * 4), $urandom_range(0, 3) != 0);
      drive_issues($urandom_range(0, 3), $urandom_range(0, 3), $urandom_range(0, 2), $urandom_range(
                   0, 2), $urandom_range(0, 2), $urandom_range(0, 1));
      tick();
    end
    end_test();
  endtask

  task automatic test_reserve_caps();
    begin_test($sformatf("reserve_caps_int%0d_mem%0d", INT_IQ_DEPTH, MEM_IQ_DEPTH));
    reset_unit(2);
    tick();
    for (int reserve = 0; reserve < 16; reserve++) begin
      spec_ctl_value = {4'(reserve), 4'($urandom)};
      tick();
      tick();
    end
    for (int reserve = 15; reserve >= 0; reserve--) begin
      spec_ctl_value = {4'(reserve), 4'b0000};
      tick();
    end
    spec_ctl_value = 8'hf3;
    tick();
    // reset brings the caps back to a reserve of 2
    rst_n = 1'b0;
    tick();
    rst_n = 1'b1;
    spec_ctl_value = 8'h70;
    tick();
    tick();
    end_test();
  endtask

  // reissues per thousand issues, changed every few hundred cycles
  int replay_permille = 0;
  int replay_rates[6] = '{0, 8, 25, 45, 70, 150};

  task automatic random_cycle();
    if ($urandom_range(0, 99) == 0)
      spec_ctl_value = {4'($urandom_range(0, 15)), 2'b00, 2'($urandom)};
    for (int k = 0; k < SLOTS; k++)
      if ($urandom_range(0, 3) != 0) lookup(k, 64'h8000_0000 + 64'($urandom_range(0, 63) * 4));
    if ($urandom_range(0, 1) != 0)
      train_hit(64'h8000_0000 + 64'($urandom_range(0, 63) * 4), $urandom_range(0, 4) != 0);
    if ($urandom_range(0, 1) != 0)
      train_addr(64'h8000_0000 + 64'($urandom_range(0, 63) * 4), $urandom_range(0, 6) != 0);
    if ($urandom_range(0, 2) == 0) train_kind(1'($urandom), 1'($urandom));
    if ($urandom_range(0, 299) == 0) replay_permille = replay_rates[$urandom_range(0, 5)];
    drive_issues($urandom_range(0, 2), $urandom_range(0, 3), $urandom_range(0, 2), ($urandom_range(
                 0, 2999) < replay_permille * 4) ? $urandom_range(1, 2) : 0, ($urandom_range(0, 2999
                 ) < replay_permille * 4) ? 1 : 0, ($urandom_range(0, 2999
                 ) < replay_permille * 4) ? $urandom_range(1, 3) : 0);
    tick();
  endtask

  task automatic test_random(int cycles);
    begin_test("random_traffic");
    reset_unit(2);
    spec_ctl_value = 8'h00;
    for (int i = 0; i < cycles; i++) random_cycle();
    end_test();
  endtask

  task automatic test_reset_in_traffic();
    begin_test("reset_in_traffic");
    reset_unit(2);
    spec_ctl_value = 8'h00;
    for (int round = 0; round < 8; round++) begin
      for (int i = 0; i < 100 + $urandom_range(0, 400); i++) random_cycle();
      lookup_all(PC_A);
      train_hit(PC_A, 1'b0);
      drive_issues(3, 3, 3, 9, 9, 9);
      rst_n = 1'b0;
      spec_ctl_value = SPEC_CTL_RESET;
      tick();
      ticks($urandom_range(0, 2));
      rst_n = 1'b1;
      // the first cycle after reset
      spec_ctl_value = 8'h00;
      lookup_all(PC_A);
      train_hit(PC_A, 1'b1);
      train_addr(PC_A, 1'b0);
      drive_issues(3, 3, 3, 1, 1, 1);
      tick();
      lookup_all(PC_A);
      tick();
    end
    end_test();
  endtask

  // Every cover point of the model must have been reached by the cases above.
  task automatic test_coverage();
    begin_test("cover_points");
    $display(
        "cover windows %0d raises %0d lowers %0d holds %0d level_two %0d overshoot %0d saturated %0d held %0d %0d",
        model.covered_windows, model.covered_raises, model.covered_lowers, model.covered_holds,
        model.covered_level_two, model.covered_overshoot, model.covered_reissue_saturated,
        model.covered_hit_held, model.covered_addr_held);
    expect_true(model.covered_raises > 0, "level raised");
    expect_true(model.covered_lowers > 0, "level lowered");
    expect_true(model.covered_holds > 0, "level kept");
    expect_true(model.covered_level_two > 0, "level 2");
    expect_true(model.covered_overshoot > 0, "window closed past its end");
    expect_true(model.covered_reissue_saturated > 0, "reissue counter saturated");
    expect_true(model.covered_hit_held > 0, "hit counter held at 2");
    expect_true(model.covered_addr_held > 0, "confidence held at 2");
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
    model = new(INT_IQ_DEPTH, MEM_IQ_DEPTH, WINDOW_ISSUES, HIGH_WATER, LOW_WATER);
    cycle = 0;
    passed = 0;
    failed = 0;
    spec_ctl_value = SPEC_CTL_RESET;
    drive_idle();
    stimulus.rst_n = 1'b0;
    test_hit_training();
    test_address_confidence();
    test_fill_confidence();
    test_paid_confidence();
    test_lead_allow();
    test_replay_windows();
    test_spec_ctl_changes();
    test_reserve_caps();
    test_reset_in_traffic();
    test_random(cycles);
    test_coverage();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
