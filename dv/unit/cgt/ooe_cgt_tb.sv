// Random and directed testbench of the collapsed graph table against its model.
`timescale 1ns / 1ps

module ooe_cgt_tb;
  import ooe_cgt_model_pkg::*;

  parameter NUM_TAGS = 16;

  localparam TAG_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1;
  localparam CKPT_W = 4;
  localparam AREG_W = 5;
  localparam NONE = -1;

  typedef bit [NUM_TAGS-1:0] vector_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                      clk = 1'b0;
  logic                      rst_n;
  logic [         SLOTS-1:0] rename_valid;
  logic [  SLOTS*AREG_W-1:0] rename_rs1;
  logic [  SLOTS*AREG_W-1:0] rename_rs2;
  logic [         SLOTS-1:0] rename_rs1_valid;
  logic [         SLOTS-1:0] rename_rs2_valid;
  logic [  SLOTS*AREG_W-1:0] rename_rd;
  logic [         SLOTS-1:0] rename_rd_valid;
  logic [         SLOTS-1:0] rename_own_valid;
  logic [   SLOTS*TAG_W-1:0] rename_own_tag;
  logic [         SLOTS-1:0] rename_predicted;
  wire  [SLOTS*NUM_TAGS-1:0] source_vector;
  logic                      checkpoint_valid;
  logic [        CKPT_W-1:0] checkpoint_id;
  logic                      kill_valid;
  logic [        CKPT_W-1:0] kill_checkpoint;
  logic                      flush_valid;
  logic [      NUM_TAGS-1:0] tag_clear;

  always #5 clk = ~clk;

  ooe_cgt #(
      .NUM_TAGS(NUM_TAGS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rename_valid    (rename_valid),
      .rename_rs1      (rename_rs1),
      .rename_rs2      (rename_rs2),
      .rename_rs1_valid(rename_rs1_valid),
      .rename_rs2_valid(rename_rs2_valid),
      .rename_rd       (rename_rd),
      .rename_rd_valid (rename_rd_valid),
      .rename_own_valid(rename_own_valid),
      .rename_own_tag  (rename_own_tag),
      .rename_predicted(rename_predicted),
      .source_vector   (source_vector),
      .checkpoint_valid(checkpoint_valid),
      .checkpoint_id   (checkpoint_id),
      .kill_valid      (kill_valid),
      .kill_checkpoint (kill_checkpoint),
      .flush_valid     (flush_valid),
      .tag_clear       (tag_clear)
  );

  // ---------------------------------------------------------------------------
  // MODEL AND STIMULUS STATE
  // ---------------------------------------------------------------------------
  ooe_cgt_model #(NUM_TAGS) model;

  // tag pool stand-in
  bit tag_owned[NUM_TAGS];
  bit [CHECKPOINTS-1:0] tag_mask[NUM_TAGS];  // checkpoints older than the owner
  int tag_free_from[NUM_TAGS];  // first cycle the tag can be granted again

  // live checkpoints, oldest first
  int checkpoint_order[$];

  int cycle;
  int test_errors;
  int checks;
  int passed;
  int failed;
  int kills_seen;
  int kill_clears_seen;
  int capture_clears_seen;
  int flushes_seen;
  int resets_seen;
  int forwards_seen;
  int predicted_seen;
  int hit_seen;
  int x0_writes_seen;
  int exhausted_seen;
  int ignored_inputs_seen;

  cgt_slot_t slot_in[SLOTS];
  bit ckpt_valid_in;
  int ckpt_id_in;
  bit kill_in;
  int kill_id_in;
  bit flush_in;
  vector_t clear_in;

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function automatic int rand_below(int limit);
    return (limit <= 0) ? 0 : int'($urandom % limit);
  endfunction

  function automatic bit chance(int percent);
    return rand_below(100) < percent;
  endfunction

  function automatic vector_t tag_bit(int tag);
    return vector_t'(1) << tag;
  endfunction

  function automatic string vector_text(vector_t value);
    return $sformatf("%0h", value);
  endfunction

  task automatic report_error(string what);
    test_errors++;
    if (test_errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic cgt_slot_t idle_slot();
    cgt_slot_t slot;
    slot.valid = 1'b0;
    slot.rs1 = '0;
    slot.rs1_valid = 1'b0;
    slot.rs2 = '0;
    slot.rs2_valid = 1'b0;
    slot.rd = '0;
    slot.rd_valid = 1'b0;
    slot.own_valid = 1'b0;
    slot.own_tag = 0;
    slot.predicted = 1'b0;
    return slot;
  endfunction

  function automatic cgt_slot_t alu_slot(int rd, int rs1, int rs2);
    cgt_slot_t slot = idle_slot();
    slot.valid = 1'b1;
    slot.rd = AREG_W'(rd);
    slot.rd_valid = 1'b1;
    slot.rs1 = AREG_W'(rs1);
    slot.rs1_valid = 1'b1;
    slot.rs2 = AREG_W'((rs2 < 0) ? 0 : rs2);
    slot.rs2_valid = (rs2 >= 0);
    return slot;
  endfunction

  function automatic cgt_slot_t load_slot(int rd, int rs1, int tag, bit predicted);
    cgt_slot_t slot = alu_slot(rd, rs1, NONE);
    slot.own_valid = (tag >= 0);
    slot.own_tag   = (tag >= 0) ? tag : 0;
    slot.predicted = predicted;
    return slot;
  endfunction

  function automatic cgt_slot_t read_slot(int rs1, int rs2);
    cgt_slot_t slot = alu_slot(0, rs1, rs2);
    slot.rd_valid = 1'b0;
    return slot;
  endfunction

  task automatic clear_inputs();
    foreach (slot_in[index]) slot_in[index] = idle_slot();
    ckpt_valid_in = 1'b0;
    ckpt_id_in = 0;
    kill_in = 1'b0;
    kill_id_in = 0;
    flush_in = 1'b0;
    clear_in = '0;
  endtask

  task automatic drive_pins();
    for (int index = 0; index < SLOTS; index++) begin
      rename_valid[index] = slot_in[index].valid;
      rename_rs1[index*AREG_W+:AREG_W] = slot_in[index].rs1;
      rename_rs1_valid[index] = slot_in[index].rs1_valid;
      rename_rs2[index*AREG_W+:AREG_W] = slot_in[index].rs2;
      rename_rs2_valid[index] = slot_in[index].rs2_valid;
      rename_rd[index*AREG_W+:AREG_W] = slot_in[index].rd;
      rename_rd_valid[index] = slot_in[index].rd_valid;
      rename_own_valid[index] = slot_in[index].own_valid;
      rename_own_tag[index*TAG_W+:TAG_W] = TAG_W'(slot_in[index].own_tag);
      rename_predicted[index] = slot_in[index].predicted;
    end
    checkpoint_valid = ckpt_valid_in;
    checkpoint_id = CKPT_W'(ckpt_id_in);
    kill_valid = kill_in;
    kill_checkpoint = CKPT_W'(kill_id_in);
    flush_valid = flush_in;
    tag_clear = clear_in;
  endtask

  // Drives one cycle, checks every accepted slot against the model and returns
  // the model's vectors so that directed tests can also check fixed values.
  task automatic run_cycle(output vector_t expected[SLOTS]);
    vector_t actual;
    drive_pins();
    #1;
    model.step(slot_in, ckpt_valid_in, ckpt_id_in, kill_in, kill_id_in, flush_in, clear_in,
               expected);
    if (!flush_in && !kill_in) begin
      for (int index = 0; index < SLOTS; index++) begin
        if (!slot_in[index].valid) continue;
        actual = source_vector[index*NUM_TAGS+:NUM_TAGS];
        checks++;
        if (actual !== expected[index]) begin
          report_error($sformatf(
                       "slot %0d source_vector %s, model %s (rs1 x%0d/%0b rs2 x%0d/%0b clear %s)",
                       index,
                       vector_text(
                           actual
                       ),
                       vector_text(
                           expected[index]
                       ),
                       slot_in[index].rs1,
                       slot_in[index].rs1_valid,
                       slot_in[index].rs2,
                       slot_in[index].rs2_valid,
                       vector_text(
                           clear_in
                       )
                       ));
        end
      end
    end
    @(posedge clk);
    #1;
    cycle++;
    clear_inputs();
    drive_pins();
  endtask

  task automatic expect_vector(vector_t actual, vector_t wanted, string what);
    checks++;
    if (actual !== wanted)
      report_error($sformatf(
                   "%s: expected %s, model gives %s", what, vector_text(wanted), vector_text(actual)
                   ));
  endtask

  task automatic reset_stimulus();
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      tag_owned[tag] = 1'b0;
      tag_mask[tag] = '0;
      tag_free_from[tag] = 0;
    end
    checkpoint_order.delete();
  endtask

  task automatic apply_reset(int cycles);
    clear_inputs();
    drive_pins();
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cycle += cycles;
    model.reset();
    reset_stimulus();
    resets_seen++;
  endtask

  task automatic close_test(string name);
    if (test_errors == 0) begin
      passed++;
      $display("PASS cgt NUM_TAGS=%0d %s", NUM_TAGS, name);
    end else begin
      failed++;
      $display("FAIL cgt NUM_TAGS=%0d %s (%0d mismatches)", NUM_TAGS, name, test_errors);
    end
    test_errors = 0;
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED TESTS
  // ---------------------------------------------------------------------------

  // A kill restores a checkpoint that holds a tag verifying in the kill cycle.
  task automatic test_kill_restore_clear();
    vector_t expected[SLOTS];
    int tag_a = 1 % NUM_TAGS;
    int tag_b = NUM_TAGS - 1;
    int tag_c = 2 % NUM_TAGS;
    int tag_d = 4 % NUM_TAGS;
    apply_reset(3);

    // r5 <- predicted load (A), r6 <- hit load on r5 (B), r4 <- hit load on x0 (D),
    // branch on r6 and r4 takes checkpoint 3
    clear_inputs();
    slot_in[0] = load_slot(5, 1, tag_a, 1'b1);
    slot_in[1] = load_slot(6, 5, tag_b, 1'b0);
    slot_in[2] = load_slot(4, 0, tag_d, 1'b0);
    slot_in[3] = read_slot(6, 4);
    ckpt_valid_in = 1'b1;
    ckpt_id_in = 3;
    run_cycle(expected);
    expect_vector(expected[1], tag_bit(tag_a), "hit load on predicted load");
    expect_vector(expected[3], tag_bit(tag_a) | tag_bit(tag_b) | tag_bit(tag_d),
                  "branch on r6 and r4");

    // younger op overwrites r5 with a third tag while D verifies
    clear_inputs();
    slot_in[0] = load_slot(5, 6, tag_c, 1'b0);
    clear_in   = tag_bit(tag_d);
    run_cycle(expected);

    // kill checkpoint 3 while A verifies
    clear_inputs();
    kill_in = 1'b1;
    kill_id_in = 3;
    clear_in = tag_bit(tag_a);
    run_cycle(expected);

    clear_inputs();
    slot_in[0] = read_slot(5, NONE);
    slot_in[1] = read_slot(6, NONE);
    slot_in[2] = read_slot(5, 6);
    slot_in[3] = read_slot(4, NONE);
    run_cycle(expected);
    expect_vector(expected[0], '0, "restored r5 after A verified");
    expect_vector(expected[1], tag_bit(tag_b), "restored r6 keeps B");
    expect_vector(expected[2], tag_bit(tag_b), "restored r5 and r6");
    expect_vector(expected[3], '0, "restored r4 after D verified in the checkpoint");

    // the verified tag is granted again and must not be seen in the table
    clear_inputs();
    slot_in[0] = load_slot(7, 5, tag_a, 1'b0);
    slot_in[1] = read_slot(7, 5);
    run_cycle(expected);
    expect_vector(expected[1], tag_bit(tag_a), "reused tag alone");
    close_test("kill_restore_clear");
  endtask

  // A checkpoint captured in the cycle a tag verifies never holds the tag.
  task automatic test_capture_clear();
    vector_t expected[SLOTS];
    int tag_a = 3 % NUM_TAGS;
    int tag_b = 4 % NUM_TAGS;
    apply_reset(2);

    clear_inputs();
    slot_in[0] = load_slot(8, 2, tag_a, 1'b0);
    slot_in[1] = load_slot(9, 8, tag_b, 1'b1);
    run_cycle(expected);

    // JAL-like op links into r10 from r8, takes checkpoint 7 while A verifies
    clear_inputs();
    slot_in[0] = alu_slot(10, 8, 9);
    ckpt_valid_in = 1'b1;
    ckpt_id_in = 7;
    clear_in = tag_bit(tag_a);
    run_cycle(expected);
    expect_vector(expected[0], tag_bit(tag_b), "capture cycle reads without A");

    clear_inputs();
    slot_in[0] = alu_slot(10, 0, NONE);
    slot_in[1] = alu_slot(9, 0, NONE);
    run_cycle(expected);

    clear_inputs();
    kill_in = 1'b1;
    kill_id_in = 7;
    run_cycle(expected);

    clear_inputs();
    slot_in[0] = read_slot(8, NONE);
    slot_in[1] = read_slot(9, 10);
    run_cycle(expected);
    expect_vector(expected[0], '0, "restored r8 after capture-cycle clear");
    expect_vector(expected[1], tag_bit(tag_b), "restored r9 and r10");
    close_test("capture_clear");
  endtask

  // Four dependent ops in one group, with a rewrite of one register.
  task automatic test_chain_four();
    vector_t expected[SLOTS];
    int tag_a = 0;
    int tag_b = 5 % NUM_TAGS;
    int tag_c = 6 % NUM_TAGS;
    int tag_d = 7 % NUM_TAGS;
    apply_reset(2);

    clear_inputs();
    slot_in[0] = load_slot(3, 0, tag_b, 1'b0);
    run_cycle(expected);
    expect_vector(expected[0], '0, "load on x0");

    // r1 <- pred load on r3 (A), r2 <- r1 + r3, r4 <- hit load on r2 (C), r5 <- r4 + r1
    clear_inputs();
    slot_in[0] = load_slot(1, 3, tag_a, 1'b1);
    slot_in[1] = alu_slot(2, 1, 3);
    slot_in[2] = load_slot(4, 2, tag_c, 1'b0);
    slot_in[3] = alu_slot(5, 4, 1);
    run_cycle(expected);
    expect_vector(expected[0], tag_bit(tag_b), "chain slot 0");
    expect_vector(expected[1], tag_bit(tag_a) | tag_bit(tag_b), "chain slot 1");
    expect_vector(expected[2], tag_bit(tag_a) | tag_bit(tag_b), "chain slot 2");
    expect_vector(expected[3], tag_bit(tag_a) | tag_bit(tag_b) | tag_bit(tag_c), "chain slot 3");

    // rewrites of one register inside a group, with B verifying in the cycle
    clear_inputs();
    slot_in[0] = alu_slot(1, 5, NONE);
    slot_in[1] = load_slot(1, 1, tag_d, 1'b1);
    slot_in[2] = alu_slot(1, 1, 2);
    slot_in[3] = alu_slot(0, 1, NONE);
    clear_in   = tag_bit(tag_b);
    run_cycle(expected);
    expect_vector(expected[0], tag_bit(tag_a) | tag_bit(tag_c), "rewrite slot 0");
    expect_vector(expected[1], tag_bit(tag_a) | tag_bit(tag_c), "rewrite slot 1");
    expect_vector(expected[2], tag_bit(tag_a) | tag_bit(tag_d), "rewrite slot 2");
    expect_vector(expected[3], tag_bit(tag_a) | tag_bit(tag_d), "write to x0");

    clear_inputs();
    slot_in[0] = read_slot(1, NONE);
    slot_in[1] = read_slot(0, 3);
    slot_in[2] = read_slot(2, 5);
    run_cycle(expected);
    expect_vector(expected[0], tag_bit(tag_a) | tag_bit(tag_d), "r1 after group");
    expect_vector(expected[1], '0, "x0 and r3 after B verified");
    expect_vector(expected[2], tag_bit(tag_a) | tag_bit(tag_c), "r2 and r5 after B verified");
    close_test("chain_four");
  endtask

  // A flush and a reset empty every checkpoint, so a later kill to a checkpoint
  // not taken since then restores an empty table.
  task automatic test_flush_empties_checkpoints();
    vector_t expected[SLOTS];
    int tag_a = 1 % NUM_TAGS;
    int tag_b = 3 % NUM_TAGS;
    apply_reset(3);

    // kill to a checkpoint never taken since the reset
    clear_inputs();
    kill_in = 1'b1;
    kill_id_in = 4;
    run_cycle(expected);
    clear_inputs();
    for (int index = 0; index < SLOTS; index++) begin
      slot_in[index] = read_slot(1 + 2 * index, 2 + 2 * index);
    end
    run_cycle(expected);
    for (int index = 0; index < SLOTS; index++) begin
      expect_vector(expected[index], '0, "model after reset and kill");
    end

    // r5 <- predicted load (A), r6 <- hit load on r5 (B), checkpoint 2 taken
    clear_inputs();
    slot_in[0] = load_slot(5, 1, tag_a, 1'b1);
    slot_in[1] = load_slot(6, 5, tag_b, 1'b0);
    ckpt_valid_in = 1'b1;
    ckpt_id_in = 2;
    run_cycle(expected);

    clear_inputs();
    flush_in = 1'b1;
    run_cycle(expected);

    clear_inputs();
    kill_in = 1'b1;
    kill_id_in = 2;
    run_cycle(expected);

    clear_inputs();
    slot_in[0] = read_slot(5, 6);
    slot_in[1] = read_slot(6, NONE);
    run_cycle(expected);
    expect_vector(expected[0], '0, "model r5 and r6 after flush and kill");
    expect_vector(expected[1], '0, "model r6 after flush and kill");
    close_test("flush_empties_checkpoints");
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM STIMULUS
  // ---------------------------------------------------------------------------
  function automatic int pick_register();
    if (chance(8)) return 0;
    if (chance(70)) return 1 + rand_below(7);
    return rand_below(32);
  endfunction

  function automatic bit [CHECKPOINTS-1:0] live_mask();
    bit [CHECKPOINTS-1:0] mask = '0;
    foreach (checkpoint_order[index]) mask[checkpoint_order[index]] = 1'b1;
    return mask;
  endfunction

  function automatic int free_checkpoint();
    bit [CHECKPOINTS-1:0] live = live_mask();
    int candidates[$];
    for (int ckpt = 0; ckpt < CHECKPOINTS; ckpt++) if (!live[ckpt]) candidates.push_back(ckpt);
    if (candidates.size() == 0) return NONE;
    return candidates[rand_below(candidates.size())];
  endfunction

  function automatic int grant_tag();
    int candidates[$];
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      if (!tag_owned[tag] && tag_free_from[tag] <= cycle) candidates.push_back(tag);
    end
    if (candidates.size() == 0) return NONE;
    return candidates[rand_below(candidates.size())];
  endfunction

  task automatic random_clear(int percent, bit [CHECKPOINTS-1:0] killed);
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      if (!tag_owned[tag] || (tag_mask[tag] & killed) != '0) continue;
      if (chance(percent)) begin
        clear_in[tag] = 1'b1;
        tag_owned[tag] = 1'b0;
        tag_free_from[tag] = cycle + 1;
      end
    end
  endtask

  task automatic random_kill();
    int position = rand_below(checkpoint_order.size());
    bit [CHECKPOINTS-1:0] killed = '0;
    kill_in = 1'b1;
    kill_id_in = checkpoint_order[position];
    while (checkpoint_order.size() > position) killed[checkpoint_order.pop_back()] = 1'b1;
    random_clear(20, killed);
    if (clear_in != '0) kill_clears_seen++;
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      if (tag_owned[tag] && (tag_mask[tag] & killed) != '0) begin
        tag_owned[tag] = 1'b0;
        tag_free_from[tag] = cycle + 1;
      end
    end
    kills_seen++;
  endtask

  task automatic random_resolve();
    int position = rand_below(checkpoint_order.size());
    int ckpt = checkpoint_order[position];
    checkpoint_order.delete(position);
    for (int tag = 0; tag < NUM_TAGS; tag++) tag_mask[tag][ckpt] = 1'b0;
  endtask

  task automatic random_group(int tag_percent);
    bit [CHECKPOINTS-1:0] older = live_mask();
    bit group_dst[32];
    bit holes = chance(10);
    int width = 1 + rand_below(SLOTS);
    foreach (group_dst[index]) group_dst[index] = 1'b0;
    for (int index = 0; index < width; index++) begin
      int kind = rand_below(100);
      if (holes && chance(30)) continue;
      slot_in[index] = idle_slot();
      slot_in[index].valid = 1'b1;
      slot_in[index].rs1 = AREG_W'(pick_register());
      slot_in[index].rs2 = AREG_W'(pick_register());
      slot_in[index].rd = AREG_W'(pick_register());
      slot_in[index].rs1_valid = chance(85);
      slot_in[index].rs2_valid = chance(55);
      slot_in[index].rd_valid = chance(85);
      if ((slot_in[index].rs1_valid && group_dst[slot_in[index].rs1]) ||
          (slot_in[index].rs2_valid && group_dst[slot_in[index].rs2]))
        forwards_seen++;

      // loads of both kinds
      if (kind < 40) begin
        bit wants_tag = chance(tag_percent);
        int tag = wants_tag ? grant_tag() : NONE;
        slot_in[index].rs2_valid = 1'b0;
        if (wants_tag && tag == NONE) exhausted_seen++;
        if (tag != NONE) begin
          slot_in[index].own_valid = 1'b1;
          slot_in[index].own_tag = tag;
          slot_in[index].predicted = chance(50);
          tag_owned[tag] = 1'b1;
          tag_mask[tag] = older;
          if (slot_in[index].predicted) predicted_seen++;
          else hit_seen++;
        end
      end

      if (slot_in[index].rd_valid) begin
        if (slot_in[index].rd == 0) x0_writes_seen++;
        else group_dst[slot_in[index].rd] = 1'b1;
      end

      // control op ends the group with a checkpoint
      if (kind >= 40 && kind < 55) begin
        int ckpt = free_checkpoint();
        if (ckpt == NONE) begin
          slot_in[index] = idle_slot();
          break;
        end
        ckpt_valid_in = 1'b1;
        ckpt_id_in = ckpt;
        checkpoint_order.push_back(ckpt);
        break;
      end
    end
  endtask

  // Rename and capture inputs that a kill or flush cycle must ignore.
  task automatic ignored_group();
    if (!chance(30)) return;
    for (int index = 0; index < SLOTS; index++) begin
      slot_in[index] = alu_slot(pick_register(), pick_register(), pick_register());
      slot_in[index].valid = chance(70);
      slot_in[index].own_valid = chance(40);
      slot_in[index].own_tag = rand_below(NUM_TAGS);
      slot_in[index].predicted = chance(50);
    end
    ckpt_valid_in = chance(50);
    ckpt_id_in = rand_below(CHECKPOINTS);
    ignored_inputs_seen++;
  endtask

  // Reads every register without writing, so that a wrong entry shows at once.
  task automatic scan_table();
    vector_t expected[SLOTS];
    for (int base = 0; base < 32; base += 2 * SLOTS) begin
      clear_inputs();
      for (int index = 0; index < SLOTS; index++) begin
        slot_in[index] = read_slot(base + 2 * index, base + 2 * index + 1);
      end
      if (chance(20)) random_clear(10, '0);
      run_cycle(expected);
    end
  endtask

  task automatic test_random(int cycles);
    vector_t expected[SLOTS];
    int tag_percent = 80;
    int clear_percent = 12;
    apply_reset(2);
    for (int step = 0; step < cycles; step++) begin
      clear_inputs();

      // phases: long-lived tags, fast turnover, tag exhaustion
      if (step % 2000 == 0) begin
        int phase = rand_below(3);
        clear_percent = (phase == 0) ? 3 : (phase == 1) ? 25 : 1;
        tag_percent   = (phase == 2) ? 100 : 70;
      end

      if (step % 1500 == 777) begin
        apply_reset(1 + rand_below(3));
      end else if (chance(1) && chance(25)) begin
        flush_in = 1'b1;
        random_clear(clear_percent, '0);
        for (int tag = 0; tag < NUM_TAGS; tag++) begin
          if (tag_owned[tag]) begin
            tag_owned[tag] = 1'b0;
            tag_free_from[tag] = cycle + 1;
          end
        end
        checkpoint_order.delete();
        flushes_seen++;
        ignored_group();
      end else if (checkpoint_order.size() != 0 && chance(4)) begin
        random_kill();
        ignored_group();
      end else begin
        if (checkpoint_order.size() != 0 && chance(8)) random_resolve();
        random_clear(clear_percent, '0);
        random_group(tag_percent);
        if (ckpt_valid_in && clear_in != '0) capture_clears_seen++;
      end
      run_cycle(expected);

      if (kill_in || chance(1)) scan_table();
    end
    close_test($sformatf("random_%0d", cycles));
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    int cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    model = new();
    rst_n = 1'b0;
    clear_inputs();
    drive_pins();

    test_kill_restore_clear();
    test_capture_clear();
    test_chain_four();
    test_flush_empties_checkpoints();
    test_random(cycles);

    $display(
        "cgt NUM_TAGS %0d seed %0d: %0d cycles, %0d checks, %0d kills (%0d with a clear), %0d captures with a clear, %0d flushes, %0d resets, %0d forwards, %0d predicted and %0d hit loads, %0d x0 writes, %0d loads without a free tag, %0d kill or flush cycles with rename inputs",
        NUM_TAGS, seed, cycle, checks, kills_seen, kill_clears_seen, capture_clears_seen,
        flushes_seen, resets_seen, forwards_seen, predicted_seen, hit_seen, x0_writes_seen,
        exhausted_seen, ignored_inputs_seen);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
