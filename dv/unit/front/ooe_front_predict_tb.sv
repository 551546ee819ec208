// Directed tests of the predictor lookups and the speculation decision at rename.
`include "ooe_defs.vh"

module ooe_front_predict_tb;

  parameter int ROB_DEPTH = 128;

  localparam int W = `OOE_WIDTH;
  localparam int NUM_TAGS = 16;
  localparam int TAG_W = 4;
  localparam int ADDR_W = 40;
  localparam int SQ_W = `OOE_SQ_IDX_W;
  localparam int MAX_ERRORS = 20;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      flush_valid;
  logic [             W-1:0] s_dispatch_valid;
  logic [  W*`OOE_DOP_W-1:0] s_dispatch_op;
  logic [             W-1:0] s_dispatch_ready;
  logic [             W-1:0] tag_request;
  logic [             W-1:0] tag_grant;
  logic [       W*TAG_W-1:0] tag_grant_tag;
  logic [               2:0] rob_alloc_count;
  logic [               2:0] lq_alloc_count;
  logic [               2:0] sq_alloc_count;
  logic [ `OOE_LQ_IDX_W-1:0] lq_tail;
  logic [ `OOE_SQ_IDX_W-1:0] sq_tail;
  logic [   `OOE_LQ_IDX_W:0] lq_free_count;
  logic [             W-1:0] sb_alloc_valid;
  logic [ W*`OOE_PREG_W-1:0] sb_alloc_preg;
  logic [             W-1:0] mq_insert_valid;
  logic [             W-1:0] rob_write_valid;
  logic [  W*`OOE_MOP_W-1:0] insert_mop;
  logic [             W-1:0] insert_own_valid;
  logic [       W*TAG_W-1:0] insert_own_tag;
  logic [               7:0] spec_ctl;
  logic [`OOE_NUM_PREGS-1:0] preg_ready;
  logic [             W-1:0] lq_alloc_predicted;
  logic [             W-1:0] lq_alloc_fill_allow;
  logic [W*`OOE_LAP_ENTRY_W-1:0] lq_alloc_lap_entry;
  logic                      addr_train_valid;
  logic [              63:0] addr_train_pc;
  logic                      addr_train_correct;
  logic [             W-1:0] lq_alloc_lap_valid;
  logic [      W*ADDR_W-1:0] lq_alloc_lap_addr;
  logic [ W*`OOE_PREG_W-1:0] lq_alloc_dst_preg;
  logic [       W*TAG_W-1:0] lq_alloc_own_tag;
  logic [             W-1:0] lq_alloc_wait_valid;
  logic [        W*SQ_W-1:0] lq_alloc_wait_sq;
  logic                      lap_train_valid;
  logic [              63:0] lap_train_pc;
  logic [        ADDR_W-1:0] lap_train_addr;
  logic                      hit_train_valid;
  logic [              63:0] hit_train_pc;
  logic                      hit_train_hit;
  logic                      train_speculated;
  logic                      train_predicted;
  logic                      order_train_valid;
  logic [              63:0] order_train_load_pc;
  logic [              63:0] order_train_store_pc;
  logic                      store_exec_valid;
  logic [          SQ_W-1:0] store_exec_sq_index;
  logic [ `OOE_SQ_DEPTH-1:0] kill_sq_mask;
  logic [               1:0] throttle_level;
  logic [               5:0] iq0_reserve_cap;
  logic [               5:0] iq1_reserve_cap;
  logic [               5:0] mq_reserve_cap;

  ooe_front #(
      .ROB_DEPTH(ROB_DEPTH),
      .NUM_TAGS (NUM_TAGS)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_dispatch_valid    (s_dispatch_valid),
      .s_dispatch_op       (s_dispatch_op),
      .s_dispatch_ready    (s_dispatch_ready),
      .flush_valid         (flush_valid),
      .kill_valid          (1'b0),
      .kill_mask           ('0),
      .kill_ckpt           ('0),
      .resolve_mask        ('0),
      .tag_request         (tag_request),
      .tag_request_mask    (),
      .tag_grant           (tag_grant),
      .tag_grant_tag       (tag_grant_tag),
      .tag_clear           ('0),
      .commit_valid        ('0),
      .commit_rd           ('0),
      .commit_dst_valid    ('0),
      .commit_dst_preg     ('0),
      .commit_stale_preg   ('0),
      .rob_alloc_count     (rob_alloc_count),
      .rob_tail            ('0),
      .rob_free_count      (8'(ROB_DEPTH - 1)),
      .rob_write_valid     (rob_write_valid),
      .rob_write_idx       (),
      .rob_write_entry     (),
      .lq_alloc_count      (lq_alloc_count),
      .sq_alloc_count      (sq_alloc_count),
      .lq_tail             (lq_tail),
      .sq_tail             (sq_tail),
      .lq_free_count       (lq_free_count),
      .sq_free_count       (6'(`OOE_SQ_DEPTH)),
      .ckpt_take_valid     (),
      .ckpt_take_id        (),
      .bru_write_valid     (),
      .bru_write_ckpt      (),
      .bru_write_npc       (),
      .sb_alloc_valid      (sb_alloc_valid),
      .sb_alloc_preg       (sb_alloc_preg),
      .iq0_insert_valid    (),
      .iq1_insert_valid    (),
      .mq_insert_valid     (mq_insert_valid),
      .insert_mop          (insert_mop),
      .insert_br_mask      (),
      .insert_port         (),
      .insert_vector       (),
      .insert_own_valid    (insert_own_valid),
      .insert_own_tag      (insert_own_tag),
      .insert_branch       (),
      .iq0_free_count      (6'd24),
      .iq1_free_count      (6'd24),
      .iq0_unissued_count  (6'd0),
      .iq1_unissued_count  (6'd0),
      .mq_free_count       (6'd20),
      .spec_ctl            (spec_ctl),
      .preg_ready          (preg_ready),
      .lq_alloc_predicted  (lq_alloc_predicted),
      .lq_alloc_fill_allow (lq_alloc_fill_allow),
      .lq_alloc_lap_entry  (lq_alloc_lap_entry),
      .lq_alloc_lap_valid  (lq_alloc_lap_valid),
      .lq_alloc_lap_addr   (lq_alloc_lap_addr),
      .lq_alloc_dst_preg   (lq_alloc_dst_preg),
      .lq_alloc_own_tag    (lq_alloc_own_tag),
      .lq_alloc_wait_valid (lq_alloc_wait_valid),
      .lq_alloc_wait_sq    (lq_alloc_wait_sq),
      .lap_train_valid     (lap_train_valid),
      .lap_train_pc        (lap_train_pc),
      .lap_train_addr      (lap_train_addr),
      .lap_train_lq_index  (6'd0),
      .hit_train_valid     (hit_train_valid),
      .hit_train_pc        (hit_train_pc),
      .hit_train_hit       (hit_train_hit),
      .train_speculated    (train_speculated),
      .train_predicted     (train_predicted),
      .addr_train_valid    (addr_train_valid),
      .addr_train_pc       (addr_train_pc),
      .addr_train_correct  (addr_train_correct),
      .order_train_valid   (order_train_valid),
      .order_train_load_pc (order_train_load_pc),
      .order_train_store_pc(order_train_store_pc),
      .store_exec_valid    (store_exec_valid),
      .store_exec_sq_index (store_exec_sq_index),
      .kill_sq_mask        (kill_sq_mask),
      .issue_count         ('0),
      .reissue_count       ('0),
      .throttle_level      (throttle_level),
      .iq0_reserve_cap     (iq0_reserve_cap),
      .iq1_reserve_cap     (iq1_reserve_cap),
      .mq_reserve_cap      (mq_reserve_cap)
  );

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // TAG POOL MODEL
  // ---------------------------------------------------------------------------
  // The k-th requesting slot gets tag TAG_BASE + k while k is below free_tags.
  localparam int TAG_BASE = 3;
  int free_tags;

  always_comb begin
    int given;
    given = 0;
    tag_grant = '0;
    tag_grant_tag = '0;
    for (int s = 0; s < W; s++) begin
      if (tag_request[s] && given < free_tags) begin
        tag_grant[s] = 1'b1;
        tag_grant_tag[s*TAG_W+:TAG_W] = TAG_W'(TAG_BASE + given);
        given++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OPS
  // ---------------------------------------------------------------------------
  localparam logic [63:0] PC_LOAD_A = 64'h8000_1000;  // LAP and SSIT bank 0
  localparam logic [63:0] PC_LOAD_B = 64'h8000_1004;  // bank 1
  localparam logic [63:0] PC_STORE = 64'h8000_1008;  // bank 2
  localparam logic [63:0] PC_ALU = 64'h8000_100c;  // bank 3
  localparam logic [ADDR_W-1:0] BASE_ADDR = 40'h00_2000_0100;
  localparam int STRIDE = 24;

  typedef enum int {
    OP_ALU,
    OP_LOAD,
    OP_STORE,
    OP_LR
  } kind_e;

  function automatic logic [`OOE_DOP_W-1:0] make_op(kind_e kind, logic [63:0] pc, int rs1, int rd);
    logic [`OOE_DOP_W-1:0] op;
    op = '0;
    case (kind)
      OP_ALU:   op[`OOE_DOP_OPC_MSB:`OOE_DOP_OPC_LSB] = `OOE_OPC_ALU;
      OP_LOAD:  op[`OOE_DOP_OPC_MSB:`OOE_DOP_OPC_LSB] = `OOE_OPC_LOAD;
      OP_STORE: op[`OOE_DOP_OPC_MSB:`OOE_DOP_OPC_LSB] = `OOE_OPC_STORE;
      default: begin
        op[`OOE_DOP_OPC_MSB:`OOE_DOP_OPC_LSB]   = `OOE_OPC_AMO;
        op[`OOE_DOP_FUNC_MSB:`OOE_DOP_FUNC_LSB] = `OOE_AMO_LR;
      end
    endcase
    op[`OOE_DOP_RS1_MSB:`OOE_DOP_RS1_LSB] = 5'(rs1);
    op[`OOE_DOP_RS1_VALID] = 1'b1;
    op[`OOE_DOP_RS2_MSB:`OOE_DOP_RS2_LSB] = 5'd1;
    op[`OOE_DOP_RS2_VALID] = (kind == OP_STORE);
    op[`OOE_DOP_SRC2_SEL] = (kind != OP_STORE);
    op[`OOE_DOP_RD_MSB:`OOE_DOP_RD_LSB] = 5'(rd);
    op[`OOE_DOP_RD_VALID] = (kind != OP_STORE);
    op[`OOE_DOP_PC_MSB:`OOE_DOP_PC_LSB] = pc;
    op[`OOE_DOP_NPC_MSB:`OOE_DOP_NPC_LSB] = pc + 64'd4;
    return op;
  endfunction

  // expected result of one load-queue field
  typedef struct {
    bit                predicted;
    bit                lap_valid;
    logic [ADDR_W-1:0] lap_addr;
    int                slot;        // slot whose destination and tag the field carries
    bit                wait_valid;
    int                wait_sq;
  } lq_expect_t;

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  int errors;
  int passed;
  int failed;
  int cycle;

  task automatic error(input string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  task automatic quiet();
    flush_valid = 1'b0;
    s_dispatch_valid = '0;
    s_dispatch_op = '0;
    lap_train_valid = 1'b0;
    lap_train_pc = '0;
    lap_train_addr = '0;
    hit_train_valid = 1'b0;
    hit_train_pc = '0;
    hit_train_hit = 1'b0;
    train_speculated = 1'b0;
    train_predicted = 1'b0;
    addr_train_valid = 1'b0;
    addr_train_pc = '0;
    addr_train_correct = 1'b0;
    order_train_valid = 1'b0;
    order_train_load_pc = '0;
    order_train_store_pc = '0;
    store_exec_valid = 1'b0;
    store_exec_sq_index = '0;
    kill_sq_mask = '0;
  endtask

  task automatic tick();
    @(negedge clk);
    cycle++;
  endtask

  // Reset, then every input idle, resources free and every register ready.
  task automatic reset_all();
    @(negedge clk);
    rst_n = 1'b0;
    quiet();
    fill_expected = '0;
    spec_ctl = 8'h20;  // RESERVE of 2, its reset value
    preg_ready = '1;
    free_tags = NUM_TAGS;
    lq_tail = 6'd5;
    sq_tail = 5'd30;
    lq_free_count = 7'(`OOE_LQ_DEPTH);
    repeat (2) tick();
    rst_n = 1'b1;
    tick();
  endtask

  // Four trainings on one stride leave the stride confidence at 2, so the next instance of the
  // load is predicted at BASE_ADDR + 4 * STRIDE.
  task automatic train_stride(input logic [63:0] pc);
    for (int i = 0; i < 4; i++) begin
      lap_train_valid = 1'b1;
      lap_train_pc = pc;
      lap_train_addr = BASE_ADDR + ADDR_W'(i * STRIDE);
      tick();
    end
    lap_train_valid = 1'b0;
    repeat (4) tick();
  endtask

  function automatic logic [ADDR_W-1:0] instance_addr(input int n);
    return BASE_ADDR + ADDR_W'((3 + n) * STRIDE);
  endfunction

  // Presents a group for one cycle. The decode buffer is empty, so all of it is accepted.
  task automatic present(input logic [`OOE_DOP_W-1:0] ops[W], input int count);
    for (int s = 0; s < W; s++) begin
      s_dispatch_valid[s] = (s < count);
      s_dispatch_op[s*`OOE_DOP_W+:`OOE_DOP_W] = ops[s];
    end
    #1;
    if (s_dispatch_ready != '1) error("decode buffer not empty before a group");
    tick();
    s_dispatch_valid = '0;
  endtask

  // fields whose predicted access may start a fill, set by the tests that train the confidence
  bit [W-1:0] fill_expected;

  // Checks the rename cycle of the group now in the decode buffer.
  task automatic check_rename(input string name, input int count, input bit [W-1:0] want_request,
                              input int loads, input lq_expect_t fields[W]);
    #1;
    if (rob_alloc_count != 3'(count))
      error($sformatf("%s: %0d slots renamed, expected %0d", name, rob_alloc_count, count));
    if (tag_request != want_request)
      error($sformatf("%s: tag request %b, expected %b", name, tag_request, want_request));
    if (lq_alloc_count != 3'(loads))
      error($sformatf("%s: %0d loads allocated, expected %0d", name, lq_alloc_count, loads));
    for (int k = 0; k < loads; k++) begin
      int s;
      s = fields[k].slot;
      if (lq_alloc_predicted[k] != fields[k].predicted)
        error($sformatf("%s: field %0d predicted %b", name, k, lq_alloc_predicted[k]));
      if (lq_alloc_lap_valid[k] != fields[k].lap_valid)
        error($sformatf("%s: field %0d LAP valid %b", name, k, lq_alloc_lap_valid[k]));
      if (lq_alloc_fill_allow[k] != (fields[k].predicted && fill_expected[k]))
        error($sformatf("%s: field %0d fill allowed %b", name, k, lq_alloc_fill_allow[k]));
      if (lq_alloc_lap_entry[k*`OOE_LAP_ENTRY_W+:`OOE_LAP_ENTRY_W] !=
          ops[s][`OOE_DOP_PC_LSB+2+:`OOE_LAP_ENTRY_W])
        error($sformatf("%s: field %0d LAP entry %h", name, k,
                        lq_alloc_lap_entry[k*`OOE_LAP_ENTRY_W+:`OOE_LAP_ENTRY_W]));
      if (fields[k].lap_valid && lq_alloc_lap_addr[k*ADDR_W+:ADDR_W] != fields[k].lap_addr)
        error($sformatf(
              "%s: field %0d LAP address %h, expected %h",
              name,
              k,
              lq_alloc_lap_addr[k*ADDR_W+:ADDR_W],
              fields[k].lap_addr
              ));
      if (lq_alloc_dst_preg[k*`OOE_PREG_W+:`OOE_PREG_W] != sb_alloc_preg[s*`OOE_PREG_W+:`OOE_PREG_W])
        error($sformatf(
              "%s: field %0d destination %0d, slot %0d allocated %0d",
              name,
              k,
              lq_alloc_dst_preg[k*`OOE_PREG_W+:`OOE_PREG_W],
              s,
              sb_alloc_preg[s*`OOE_PREG_W+:`OOE_PREG_W]
              ));
      if (fields[k].predicted && lq_alloc_own_tag[k*TAG_W+:TAG_W] != tag_grant_tag[s*TAG_W+:TAG_W])
        error($sformatf(
              "%s: field %0d tag %0d, slot %0d was granted %0d",
              name,
              k,
              lq_alloc_own_tag[k*TAG_W+:TAG_W],
              s,
              tag_grant_tag[s*TAG_W+:TAG_W]
              ));
      if (lq_alloc_wait_valid[k] != fields[k].wait_valid)
        error($sformatf("%s: field %0d wait %b", name, k, lq_alloc_wait_valid[k]));
      if (fields[k].wait_valid && int'(lq_alloc_wait_sq[k*SQ_W+:SQ_W]) != fields[k].wait_sq)
        error($sformatf(
              "%s: field %0d waits on entry %0d, expected %0d",
              name,
              k,
              lq_alloc_wait_sq[k*SQ_W+:SQ_W],
              fields[k].wait_sq
              ));
    end
  endtask

  // Checks the dispatch cycle: predicted bit and own tag of each slot's micro-op.
  task automatic check_dispatch(input string name, input bit [W-1:0] want_predicted,
                                input bit [W-1:0] want_owned);
    tick();
    #1;
    for (int s = 0; s < W; s++) begin
      if (rob_write_valid[s] && insert_mop[s*`OOE_MOP_W+`OOE_MOP_PREDICTED] != want_predicted[s])
        error($sformatf(
              "%s: slot %0d micro-op predicted bit %b",
              name,
              s,
              insert_mop[s*`OOE_MOP_W+`OOE_MOP_PREDICTED]
              ));
      if (mq_insert_valid[s] && insert_own_valid[s] != want_owned[s])
        error($sformatf("%s: slot %0d own tag valid %b", name, s, insert_own_valid[s]));
    end
    tick();
  endtask

  task automatic finish_test(input string name, input int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  function automatic lq_expect_t field(input int slot, input bit predicted, input bit lap_valid,
                                       input logic [ADDR_W-1:0] lap_addr, input bit wait_valid,
                                       input int wait_sq);
    lq_expect_t f;
    f.slot = slot;
    f.predicted = predicted;
    f.lap_valid = lap_valid;
    f.lap_addr = lap_addr;
    f.wait_valid = wait_valid;
    f.wait_sq = wait_sq;
    return f;
  endfunction

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  logic [`OOE_DOP_W-1:0] ops[W];
  lq_expect_t fields[W];

  // Counters at reset let every load be hit-speculated and nothing is predicted untrained.
  task automatic test_hit_default();
    int e = errors;
    reset_all();
    ops[0] = make_op(OP_LOAD, PC_LOAD_A, 5, 10);
    ops[1] = make_op(OP_ALU, PC_ALU, 2, 11);
    ops[2] = make_op(OP_LOAD, PC_LOAD_B, 6, 12);
    ops[3] = make_op(OP_STORE, PC_STORE, 7, 0);
    preg_ready[5] = 1'b0;
    present(ops, 4);
    fields[0] = field(0, 0, 0, '0, 0, 0);
    fields[1] = field(2, 0, 0, '0, 0, 0);
    check_rename("hit_default", 4, 4'b0101, 2, fields);
    check_dispatch("hit_default", 4'b0000, 4'b0101);
    finish_test("hit_default", e);
  endtask

  // NO_HIT_SPEC and NO_ADDR_PRED act through the governor outputs, and RESERVE sets the caps.
  task automatic test_mspecctl();
    int e = errors;
    reset_all();
    #1;
    if (iq0_reserve_cap != 6'd22 || iq1_reserve_cap != 6'd22 || mq_reserve_cap != 6'd18)
      error($sformatf("reset caps %0d %0d %0d", iq0_reserve_cap, iq1_reserve_cap, mq_reserve_cap));
    if (throttle_level != 2'd0) error("throttle level not 0 after reset");
    spec_ctl = 8'h52;  // RESERVE 5, NO_HIT_SPEC
    tick();
    #1;
    if (iq0_reserve_cap != 6'd19 || iq1_reserve_cap != 6'd19 || mq_reserve_cap != 6'd15)
      error($sformatf(
            "caps %0d %0d %0d for RESERVE 5", iq0_reserve_cap, iq1_reserve_cap, mq_reserve_cap));
    train_stride(PC_LOAD_A);
    ops[0] = make_op(OP_LOAD, PC_LOAD_A, 5, 10);
    ops[1] = make_op(OP_LOAD, PC_LOAD_B, 6, 12);
    preg_ready[5] = 1'b0;
    present(ops, 2);
    // predicted: the base is pending and only hit speculation is off
    fields[0] = field(0, 1, 1, instance_addr(1), 0, 0);
    fields[1] = field(1, 0, 0, '0, 0, 0);
    check_rename("mspecctl_no_hit_spec", 2, 4'b0001, 2, fields);
    check_dispatch("mspecctl_no_hit_spec", 4'b0001, 4'b0001);

    spec_ctl = 8'h53;  // NO_HIT_SPEC and NO_ADDR_PRED
    tick();
    present(ops, 2);
    fields[0] = field(0, 0, 1, instance_addr(2), 0, 0);
    check_rename("mspecctl_both", 2, 4'b0000, 2, fields);
    check_dispatch("mspecctl_both", 4'b0000, 4'b0000);

    spec_ctl = 8'h21;  // NO_ADDR_PRED only
    tick();
    present(ops, 2);
    fields[0] = field(0, 0, 1, instance_addr(3), 0, 0);
    check_rename("mspecctl_no_addr_pred", 2, 4'b0011, 2, fields);
    check_dispatch("mspecctl_no_addr_pred", 4'b0000, 4'b0011);
    finish_test("mspecctl", e);
  endtask

  // A trained load with a pending base is predicted; with a ready base it is hit-speculated
  // and still carries the LAP address for the confidence training.
  task automatic test_base_ready();
    int e = errors;
    reset_all();
    train_stride(PC_LOAD_A);
    ops[0] = make_op(OP_LOAD, PC_LOAD_A, 5, 10);
    preg_ready[5] = 1'b0;
    present(ops, 1);
    fields[0] = field(0, 1, 1, instance_addr(1), 0, 0);
    check_rename("base_pending", 1, 4'b0001, 1, fields);
    check_dispatch("base_pending", 4'b0001, 4'b0001);

    preg_ready[5] = 1'b1;
    preg_ready[4] = 1'b0;  // another register, to catch a wrong index
    present(ops, 1);
    fields[0] = field(0, 0, 1, instance_addr(2), 0, 0);
    check_rename("base_ready", 1, 4'b0001, 1, fields);
    check_dispatch("base_ready", 4'b0000, 4'b0001);
    finish_test("base_ready", e);
  endtask

  // A predicted access may start a fill only when the address confidence of its pc is full.
  task automatic test_fill_confidence();
    int e = errors;
    reset_all();
    train_stride(PC_LOAD_A);
    ops[0] = make_op(OP_LOAD, PC_LOAD_A, 5, 10);
    ops[1] = make_op(OP_LOAD, PC_LOAD_B, 6, 12);
    preg_ready[5] = 1'b0;
    present(ops, 2);
    fields[0] = field(0, 1, 1, instance_addr(1), 0, 0);
    fields[1] = field(1, 0, 0, '0, 0, 0);
    check_rename("fill_reset_confidence", 2, 4'b0011, 2, fields);
    check_dispatch("fill_reset_confidence", 4'b0001, 4'b0011);

    // the predicted load that was right gives full confidence
    addr_train_valid = 1'b1;
    addr_train_pc = PC_LOAD_A;
    addr_train_correct = 1'b1;
    train_speculated = 1'b1;
    train_predicted = 1'b1;
    tick();
    addr_train_valid = 1'b0;
    train_speculated = 1'b0;
    train_predicted = 1'b0;
    tick();
    fill_expected = 4'b0001;
    present(ops, 2);
    fields[0] = field(0, 1, 1, instance_addr(2), 0, 0);
    check_rename("fill_full_confidence", 2, 4'b0011, 2, fields);
    check_dispatch("fill_full_confidence", 4'b0001, 4'b0011);

    // a wrong prediction clears the confidence, and with it the prediction and the fill
    addr_train_valid = 1'b1;
    addr_train_correct = 1'b0;
    tick();
    addr_train_valid = 1'b0;
    tick();
    fill_expected = 4'b0000;
    present(ops, 2);
    fields[0] = field(0, 0, 1, instance_addr(3), 0, 0);
    check_rename("fill_after_wrong", 2, 4'b0011, 2, fields);
    check_dispatch("fill_after_wrong", 4'b0000, 4'b0011);
    finish_test("fill_confidence", e);
  endtask

  // A base written by an earlier slot of the group is pending even with its column ready.
  task automatic test_in_group_producer();
    int e = errors;
    reset_all();
    train_stride(PC_LOAD_A);
    ops[0] = make_op(OP_ALU, PC_ALU, 2, 5);
    ops[1] = make_op(OP_LOAD, PC_LOAD_A, 5, 10);
    present(ops, 2);
    fields[0] = field(1, 1, 1, instance_addr(1), 0, 0);
    check_rename("in_group_producer", 2, 4'b0010, 1, fields);
    check_dispatch("in_group_producer", 4'b0010, 4'b0010);

    // the same load after a producer of another register is not predicted
    ops[0] = make_op(OP_ALU, PC_ALU, 2, 6);
    present(ops, 2);
    fields[0] = field(1, 0, 1, instance_addr(2), 0, 0);
    check_rename("other_producer", 2, 4'b0010, 1, fields);
    check_dispatch("other_producer", 4'b0000, 4'b0010);
    finish_test("in_group_producer", e);
  endtask

  // With one free tag only the first requesting load is tagged, and the group is not held.
  task automatic test_tag_exhaustion();
    int e = errors;
    reset_all();
    train_stride(PC_LOAD_B);
    free_tags = 1;
    ops[0] = make_op(OP_LOAD, PC_LOAD_A, 5, 10);
    ops[1] = make_op(OP_LOAD, PC_LOAD_B, 6, 11);
    ops[2] = make_op(OP_LOAD, PC_STORE, 7, 12);
    ops[3] = make_op(OP_ALU, PC_ALU, 2, 13);
    preg_ready[6] = 1'b0;
    present(ops, 4);
    // slot 1 would be predicted, but slot 0 takes the only tag
    fields[0] = field(0, 0, 0, '0, 0, 0);
    fields[1] = field(1, 0, 1, instance_addr(1), 0, 0);
    fields[2] = field(2, 0, 0, '0, 0, 0);
    check_rename("tag_exhaustion", 4, 4'b0111, 3, fields);
    if (tag_grant != 4'b0001) error("tag pool model granted more than one tag");
    check_dispatch("tag_exhaustion", 4'b0000, 4'b0001);

    free_tags = 0;
    present(ops, 4);
    fields[1] = field(1, 0, 1, instance_addr(2), 0, 0);
    check_rename("no_free_tag", 4, 4'b0111, 3, fields);
    check_dispatch("no_free_tag", 4'b0000, 4'b0000);
    finish_test("tag_exhaustion", e);
  endtask

  // Fields follow load order, so an LR and loads after a store land in consecutive fields.
  task automatic test_packing();
    int e = errors;
    reset_all();
    train_stride(PC_LOAD_B);
    preg_ready[6] = 1'b0;
    ops[0] = make_op(OP_STORE, PC_STORE, 7, 0);
    ops[1] = make_op(OP_LR, PC_ALU, 8, 9);
    ops[2] = make_op(OP_ALU, PC_ALU + 64'h10, 2, 13);
    ops[3] = make_op(OP_LOAD, PC_LOAD_B, 6, 11);
    present(ops, 4);
    fields[0] = field(1, 0, 0, '0, 0, 0);
    fields[1] = field(3, 1, 1, instance_addr(1), 0, 0);
    check_rename("packing", 4, 4'b1000, 2, fields);
    check_dispatch("packing", 4'b1000, 4'b1000);
    finish_test("packing", e);
  endtask

  // Only renamed loads count as instances: a load held by a full load queue keeps its address.
  task automatic test_accept_on_rename();
    int e = errors;
    reset_all();
    train_stride(PC_LOAD_A);
    preg_ready[5] = 1'b0;
    lq_free_count = '0;
    ops[0] = make_op(OP_LOAD, PC_LOAD_A, 5, 10);
    present(ops, 1);
    repeat (3) begin
      #1;
      if (rob_alloc_count != 0) error("load renamed with the load queue full");
      tick();
    end
    lq_free_count = 7'(`OOE_LQ_DEPTH);
    fields[0] = field(0, 1, 1, instance_addr(1), 0, 0);
    check_rename("accept_on_rename", 1, 4'b0001, 1, fields);
    check_dispatch("accept_on_rename", 4'b0001, 4'b0001);
    present(ops, 1);
    fields[0] = field(0, 1, 1, instance_addr(2), 0, 0);
    check_rename("accept_second", 1, 4'b0001, 1, fields);
    check_dispatch("accept_second", 4'b0001, 4'b0001);
    finish_test("accept_on_rename", e);
  endtask

  // A missed load trains its hit counter to 0, so it is no longer hit-speculated.
  task automatic test_hit_training();
    int e = errors;
    reset_all();
    hit_train_valid = 1'b1;
    hit_train_pc = PC_LOAD_B;
    hit_train_hit = 1'b0;
    tick();
    hit_train_valid = 1'b0;
    tick();
    ops[0] = make_op(OP_LOAD, PC_LOAD_A, 5, 10);
    ops[1] = make_op(OP_LOAD, PC_LOAD_B, 6, 11);
    present(ops, 2);
    fields[0] = field(0, 0, 0, '0, 0, 0);
    fields[1] = field(1, 0, 0, '0, 0, 0);
    check_rename("hit_training", 2, 4'b0001, 2, fields);
    check_dispatch("hit_training", 4'b0000, 4'b0001);
    finish_test("hit_training", e);
  endtask

  // After a violation between PC_LOAD_A and PC_STORE the load waits for the store, within the
  // group, through the LFST, and no longer once the store address is known.
  task automatic test_store_set();
    int e = errors;
    int store_entry;
    reset_all();
    order_train_valid = 1'b1;
    order_train_load_pc = PC_LOAD_A;
    order_train_store_pc = PC_STORE;
    tick();
    order_train_valid = 1'b0;
    repeat (5) tick();

    // in-group store: the store is the first of the group, at sq_tail
    store_entry = 30;
    ops[0] = make_op(OP_ALU, PC_ALU, 2, 13);
    ops[1] = make_op(OP_STORE, PC_STORE, 7, 0);
    ops[2] = make_op(OP_LOAD, PC_LOAD_A, 5, 10);
    ops[3] = make_op(OP_LOAD, PC_LOAD_B, 6, 11);
    present(ops, 4);
    fields[0] = field(2, 0, 0, '0, 1, store_entry);
    fields[1] = field(3, 0, 0, '0, 0, 0);
    check_rename("store_set_in_group", 4, 4'b1100, 2, fields);
    check_dispatch("store_set_in_group", 4'b0000, 4'b1100);

    // a store outside the set comes first, so the set's store is at sq_tail + 1, wrapping
    sq_tail = 5'd31;
    ops[0]  = make_op(OP_STORE, 64'h8000_2004, 7, 0);
    ops[1]  = make_op(OP_STORE, PC_STORE, 7, 0);
    ops[2]  = make_op(OP_LOAD, PC_LOAD_A, 5, 10);
    ops[3]  = make_op(OP_ALU, PC_ALU, 2, 13);
    present(ops, 4);
    fields[0] = field(2, 0, 0, '0, 1, 0);
    check_rename("store_set_wrap", 4, 4'b0100, 1, fields);
    check_dispatch("store_set_wrap", 4'b0000, 4'b0100);

    // through the LFST, which now holds entry 0
    sq_tail = 5'd2;
    ops[0]  = make_op(OP_LOAD, PC_LOAD_A, 5, 10);
    present(ops, 1);
    fields[0] = field(0, 0, 0, '0, 1, 0);
    check_rename("store_set_lfst", 1, 4'b0001, 1, fields);
    check_dispatch("store_set_lfst", 4'b0000, 4'b0001);

    // the store's address becomes known in the rename cycle
    present(ops, 1);
    store_exec_valid = 1'b1;
    store_exec_sq_index = 5'd0;
    fields[0] = field(0, 0, 0, '0, 0, 0);
    check_rename("store_set_executed", 1, 4'b0001, 1, fields);
    @(posedge clk);
    #1;
    store_exec_valid = 1'b0;
    check_dispatch("store_set_executed", 4'b0000, 4'b0001);
    present(ops, 1);
    check_rename("store_set_cleared", 1, 4'b0001, 1, fields);
    check_dispatch("store_set_cleared", 4'b0000, 4'b0001);

    // a killed store no longer holds the load
    ops[0] = make_op(OP_STORE, PC_STORE, 7, 0);
    present(ops, 1);
    check_dispatch("store_set_store", 4'b0000, 4'b0000);
    ops[0] = make_op(OP_LOAD, PC_LOAD_A, 5, 10);
    present(ops, 1);
    kill_sq_mask = 32'h1 << 2;
    fields[0] = field(0, 0, 0, '0, 0, 0);
    check_rename("store_set_killed", 1, 4'b0001, 1, fields);
    @(posedge clk);
    #1;
    kill_sq_mask = '0;
    check_dispatch("store_set_killed", 4'b0000, 4'b0001);
    present(ops, 1);
    check_rename("store_set_kill_kept", 1, 4'b0001, 1, fields);
    check_dispatch("store_set_kill_kept", 4'b0000, 4'b0001);
    finish_test("store_set", e);
  endtask

  // A flush clears the LAP's in-flight records, so the next instance is predicted from the
  // entry again. A reset in the rename cycle of a group clears the predictors, and a group
  // offered in the first cycle after it is taken and looked up.
  task automatic test_flush_and_reset();
    int e = errors;
    reset_all();
    train_stride(PC_LOAD_A);
    preg_ready[5] = 1'b0;
    ops[0] = make_op(OP_LOAD, PC_LOAD_A, 5, 10);
    for (int n = 1; n <= 2; n++) begin
      present(ops, 1);
      fields[0] = field(0, 1, 1, instance_addr(n), 0, 0);
      check_rename("before_flush", 1, 4'b0001, 1, fields);
      check_dispatch("before_flush", 4'b0001, 4'b0001);
    end
    flush_valid = 1'b1;
    tick();
    flush_valid = 1'b0;
    present(ops, 1);
    fields[0] = field(0, 1, 1, instance_addr(1), 0, 0);
    check_rename("after_flush", 1, 4'b0001, 1, fields);
    check_dispatch("after_flush", 4'b0001, 4'b0001);

    spec_ctl = 8'h50;
    present(ops, 1);
    rst_n = 1'b0;
    repeat (2) tick();
    rst_n = 1'b1;
    #1;
    if (iq0_reserve_cap != 6'd22 || iq1_reserve_cap != 6'd22 || mq_reserve_cap != 6'd18)
      error("caps not at their reset values in the first cycle after reset");
    present(ops, 1);
    fields[0] = field(0, 0, 0, '0, 0, 0);
    check_rename("after_reset", 1, 4'b0001, 1, fields);
    if (iq0_reserve_cap != 6'd19 || mq_reserve_cap != 6'd15)
      error("caps do not follow RESERVE after reset");
    check_dispatch("after_reset", 4'b0000, 4'b0001);
    finish_test("flush_and_reset", e);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    errors = 0;
    cycle  = 0;
    quiet();
    spec_ctl = 8'h20;
    preg_ready = '1;
    free_tags = NUM_TAGS;
    lq_tail = '0;
    sq_tail = '0;
    lq_free_count = 7'(`OOE_LQ_DEPTH);
    test_hit_default();
    test_mspecctl();
    test_base_ready();
    test_fill_confidence();
    test_in_group_producer();
    test_tag_exhaustion();
    test_packing();
    test_accept_on_rename();
    test_hit_training();
    test_store_set();
    test_flush_and_reset();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "front predictor test failed");
    $finish;
  end

endmodule
