// Directed testbench of load wakeup through the memory queue and the scoreboard.
`timescale 1ns / 1ps
`include "ooe_defs.vh"

module ooe_load_wakeup_tb;

  localparam DEPTH = 20;
  localparam NUM_PORTS = 2;
  localparam NUM_TAGS = 16;
  localparam TAG_W = 4;
  localparam SLOTS = `OOE_WIDTH;
  localparam MOP_W = `OOE_MOP_W;
  localparam MASK_W = `OOE_BRMASK_W;
  localparam PREGS = `OOE_NUM_PREGS;
  localparam PREG_W = `OOE_PREG_W;
  localparam PORT_W = `OOE_IQ_PORT_W;
  localparam PORTS = `OOE_NUM_PORTS;
  localparam HIT_LATENCY = 3;  // select to consumer select of a hit-speculated load
  localparam TIMEOUT = 40;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // MEMORY QUEUE
  // ---------------------------------------------------------------------------
  logic [           SLOTS-1:0] insert_valid;
  logic [     SLOTS*MOP_W-1:0] insert_mop;
  logic [    SLOTS*PORT_W-1:0] insert_port;
  logic [           SLOTS-1:0] insert_own_valid;
  logic [     SLOTS*TAG_W-1:0] insert_own_tag;
  wire  [           PREGS-1:0] preg_ready;
  wire  [       NUM_PORTS-1:0] select_valid;
  wire  [NUM_PORTS*PREG_W-1:0] select_dst_preg;
  wire  [       NUM_PORTS-1:0] select_own_valid;
  wire  [           DEPTH-1:0] select_rows;
  logic [           DEPTH-1:0] remove_rows;
  logic [           DEPTH-1:0] reissue_rows;  // the VIQ's reissue of a kept row
  wire  [     SLOTS*DEPTH-1:0] insert_rows;

  ooe_issue_queue #(
      .DEPTH    (DEPTH),
      .NUM_PORTS(NUM_PORTS),
      .NUM_TAGS (NUM_TAGS)
  ) u_mq (
      .clk                (clk),
      .rst_n              (rst_n),
      .insert_valid       (insert_valid),
      .insert_mop         (insert_mop),
      .insert_br_mask     ('0),
      .insert_port        (insert_port),
      .insert_own_valid   (insert_own_valid),
      .insert_own_tag     (insert_own_tag),
      .free_count         (),
      .held_count         (),
      .insert_accept      (),
      .insert_row_select  (insert_rows),
      .preg_ready         (preg_ready),
      .rob_head           ('0),
      .head_exec_enable   (1'b1),
      .select_inhibit     ('0),
      .reserve_cap        (6'(DEPTH)),
      .row_pending_tags   ('0),
      .select_inhibit_rows('0),
      .row_vector         ('0),
      .select_valid       (select_valid),
      .select_dst_preg    (select_dst_preg),
      .select_own_valid   (select_own_valid),
      .select_rows        (select_rows),
      .issue_valid        (),
      .issue_mop          (),
      .issue_br_mask      (),
      .issue_own_valid    (),
      .issue_own_tag      (),
      .issue_vector       (),
      .remove_rows        (remove_rows),
      .reissue_rows       (reissue_rows),
      .row_kill           (),
      .tag_clear          ('0),
      .tag_misspeculate   ('0),
      .retire_rob         ('0),
      .retire_busy        (),
      .flush_valid        (1'b0),
      .kill_valid         (1'b0),
      .kill_mask          ('0),
      .resolve_mask       ('0)
  );

  // ---------------------------------------------------------------------------
  // SCOREBOARD, wired to the memory queue's ports as in the engine
  // ---------------------------------------------------------------------------
  logic [           SLOTS-1:0] alloc_valid;
  logic [    SLOTS*PREG_W-1:0] alloc_preg;
  logic                        announce_valid;  // predicted accesses driven by the test
  logic [          PREG_W-1:0] announce_preg;
  logic [           PREGS-1:0] unavailable_pregs;
  logic                        same_cycle_armed;
  logic [          PREG_W-1:0] same_cycle_preg;
  wire                         same_cycle_hit;
  logic [           DEPTH-1:0] predicted_rows;
  wire  [           PORTS-1:0] sb_select_valid;
  wire  [    PORTS*PREG_W-1:0] sb_select_preg;
  wire  [           PORTS-1:0] sb_select_own_valid;
  wire  [           PORTS-1:0] sb_select_predicted;

  assign sb_select_valid = {select_valid, 5'd0};
  assign sb_select_preg = {select_dst_preg, {5 * PREG_W{1'b0}}};
  assign sb_select_own_valid = {select_own_valid, 5'd0};
  assign sb_select_predicted = {1'b0, (select_rows & predicted_rows) != '0, 5'd0};

  // An access that announces in its load's select cycle is driven from the select itself.
  assign same_cycle_hit = same_cycle_armed && select_valid[0] &&
      select_dst_preg[0+:PREG_W] == same_cycle_preg;

  ooe_scoreboard u_scoreboard (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush_valid        (1'b0),
      .alloc_valid        (alloc_valid),
      .alloc_preg         (alloc_preg),
      .select_valid       (sb_select_valid),
      .select_preg        (sb_select_preg),
      .select_own_valid   (sb_select_own_valid),
      .select_predicted   (sb_select_predicted),
      .load_announce_valid(announce_valid || same_cycle_hit),
      .load_announce_preg (same_cycle_hit ? same_cycle_preg : announce_preg),
      .div_announce_valid (1'b0),
      .div_announce_preg  ('0),
      .unavailable_pregs  (unavailable_pregs),
      .preg_ready         (preg_ready)
  );

  // ---------------------------------------------------------------------------
  // SELECT MONITOR
  // ---------------------------------------------------------------------------
  int cycle;
  int errors;
  int select_at[PREGS];  // select cycle of the op writing each register
  int counter_seen[PREGS];  // cycles with a running counter on the register
  int keep_preg;  // the row writing this register stays after its select
  logic [DEPTH-1:0] kept_rows;
  logic [DEPTH-1:0] keep_now;

  always @(*) begin
    keep_now = '0;
    if (select_valid[0] && keep_preg >= 0 && select_dst_preg[0+:PREG_W] == PREG_W'(keep_preg))
      keep_now = select_rows;
  end

  // predicted rows, kept as the engine keeps them
  function automatic logic [DEPTH-1:0] predicted_next();
    logic [DEPTH-1:0] rows = predicted_rows;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (insert_valid[slot] && insert_mop[slot*MOP_W+`OOE_MOP_PREDICTED])
        rows = rows | insert_rows[slot*DEPTH+:DEPTH];
      else if (insert_valid[slot]) rows = rows & ~insert_rows[slot*DEPTH+:DEPTH];
    end
    return rows;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      for (int port = 0; port < NUM_PORTS; port++)
        if (select_valid[port]) select_at[select_dst_preg[port*PREG_W+:PREG_W]] = cycle;
      for (int preg = 0; preg < PREGS; preg++)
        if (u_scoreboard.count_reg[preg*2+:2] != 2'd0) counter_seen[preg]++;
      remove_rows <= select_rows & ~keep_now;
      kept_rows <= (kept_rows & ~reissue_rows) | keep_now;
      predicted_rows <= predicted_next();
    end else begin
      cycle <= 0;
      remove_rows <= '0;
      kept_rows <= '0;
      predicted_rows <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  function automatic logic [MOP_W-1:0] load_mop(input int src, input int dst, input bit predicted);
    logic [MOP_W-1:0] mop = '0;
    mop[`OOE_MOP_OPC_MSB:`OOE_MOP_OPC_LSB] = `OOE_OPC_LOAD;
    mop[`OOE_MOP_SRC1_LSB+:PREG_W] = PREG_W'(src);
    mop[`OOE_MOP_SRC1_VALID] = 1'b1;
    mop[`OOE_MOP_DST_LSB+:PREG_W] = PREG_W'(dst);
    mop[`OOE_MOP_DST_VALID] = 1'b1;
    mop[`OOE_MOP_PREDICTED] = predicted;
    return mop;
  endfunction

  // A tag-owning load in slot 0 and its consumer in slot 1, both on the load port.
  task automatic insert_pair(input int src, input int dst, input int consumer_dst,
                             input bit predicted, input int tag);
    @(negedge clk);
    insert_valid = 4'b0011;
    insert_mop = '0;
    insert_mop[0+:MOP_W] = load_mop(src, dst, predicted);
    insert_mop[MOP_W+:MOP_W] = load_mop(dst, consumer_dst, 1'b0);
    insert_port = '0;
    insert_own_valid = 4'b0001;
    insert_own_tag = '0;
    insert_own_tag[0+:TAG_W] = TAG_W'(tag);
    alloc_valid = 4'b0011;
    alloc_preg = '0;
    alloc_preg[0+:PREG_W] = PREG_W'(dst);
    alloc_preg[PREG_W+:PREG_W] = PREG_W'(consumer_dst);
    select_at[dst] = -1;
    select_at[consumer_dst] = -1;
    counter_seen[dst] = 0;
    @(negedge clk);
    insert_valid = '0;
    insert_own_valid = '0;
    alloc_valid = '0;
  endtask

  task automatic wait_select(input int preg);
    int waited = 0;
    while (select_at[preg] < 0 && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    #1;
  endtask

  task automatic expect_gap(input string name, input int producer, input int consumer,
                            input int gap);
    wait_select(consumer);
    if (select_at[producer] < 0 || select_at[consumer] < 0) begin
      $display("FAIL %s: consumer not selected within %0d cycles", name, TIMEOUT);
      errors++;
    end else if (select_at[consumer] - select_at[producer] != gap) begin
      $display("FAIL %s: consumer selected %0d cycles after its load, expected %0d", name,
               select_at[consumer] - select_at[producer], gap);
      errors++;
    end else begin
      $display("PASS %s: consumer selected %0d cycles after its load", name, gap);
    end
  endtask

  // a consumer of preg alone
  task automatic insert_consumer(input int src, input int dst);
    @(negedge clk);
    insert_valid = 4'b0001;
    insert_mop = '0;
    insert_mop[0+:MOP_W] = load_mop(src, dst, 1'b0);
    insert_port = '0;
    alloc_valid = 4'b0001;
    alloc_preg = '0;
    alloc_preg[0+:PREG_W] = PREG_W'(dst);
    select_at[dst] = -1;
    @(negedge clk);
    insert_valid = '0;
    alloc_valid = '0;
  endtask

  task automatic announce(input int preg);
    @(negedge clk);
    announce_valid = 1'b1;
    announce_preg  = PREG_W'(preg);
    @(negedge clk);
    announce_valid = 1'b0;
  endtask

  // hold a source unready, so that a predicted access can announce before the select
  task automatic allocate(input int preg);
    @(negedge clk);
    alloc_valid = 4'b0001;
    alloc_preg = '0;
    alloc_preg[0+:PREG_W] = PREG_W'(preg);
    @(negedge clk);
    alloc_valid = '0;
  endtask

  initial begin
    errors = 0;
    insert_valid = '0;
    insert_mop = '0;
    insert_port = '0;
    insert_own_valid = '0;
    insert_own_tag = '0;
    same_cycle_armed = 1'b0;
    same_cycle_preg = '0;
    unavailable_pregs = '0;
    reissue_rows = '0;
    keep_preg = -1;
    alloc_valid = '0;
    alloc_preg = '0;
    announce_valid = 1'b0;
    announce_preg = '0;
    for (int preg = 0; preg < PREGS; preg++) begin
      select_at[preg] = -1;
      counter_seen[preg] = 0;
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // hit-speculated load: the reference wakeup time
    insert_pair(1, 40, 41, 1'b0, 1);
    expect_gap("hit_speculated", 40, 41, HIT_LATENCY);

    // predicted load whose access its select cancelled: no announcement comes,
    // and the consumer must follow at the hit-speculated time
    insert_pair(2, 42, 43, 1'b1, 2);
    expect_gap("predicted_cancelled", 42, 43, HIT_LATENCY);

    // predicted access delivered before the select: the consumer goes first,
    // and the load's select starts no counter
    allocate(60);
    insert_pair(60, 44, 45, 1'b1, 3);
    announce(44);
    announce(60);
    wait_select(44);
    repeat (4) @(posedge clk);
    if (select_at[45] < 0 || select_at[45] >= select_at[44]) begin
      $display("FAIL predicted_delivered: consumer at %0d, load at %0d", select_at[45],
               select_at[44]);
      errors++;
    end else if (counter_seen[44] != 0) begin
      $display("FAIL predicted_delivered: counter started on a delivered load");
      errors++;
    end else begin
      $display("PASS predicted_delivered: consumer selected before its load, no counter");
    end

    // access announcing in the load's select cycle: the announcement wakes the
    // consumer in the next cycle and no counter runs
    allocate(61);
    insert_pair(61, 46, 47, 1'b1, 4);
    same_cycle_armed = 1'b1;
    same_cycle_preg = PREG_W'(46);
    announce(61);
    expect_gap("predicted_same_cycle", 46, 47, 1);
    if (counter_seen[46] != 0) begin
      $display("FAIL predicted_same_cycle: counter started beside the announcement");
      errors++;
    end

    same_cycle_armed = 1'b0;

    // delivered access, then the load's row is reissued by a base tag: the
    // column goes unavailable and the reselect starts the counter
    allocate(62);
    insert_pair(62, 48, 49, 1'b1, 5);
    keep_preg = 48;
    announce(48);
    announce(62);
    wait_select(48);
    @(negedge clk);
    keep_preg = -1;
    unavailable_pregs[48] = 1'b1;
    reissue_rows = kept_rows;
    select_at[48] = -1;
    counter_seen[48] = 0;
    @(negedge clk);
    unavailable_pregs = '0;
    reissue_rows = '0;
    insert_consumer(48, 50);
    expect_gap("predicted_reissued", 48, 50, HIT_LATENCY);
    if (counter_seen[48] == 0) begin
      $display("FAIL predicted_reissued: the reselect started no counter");
      errors++;
    end

    repeat (4) @(posedge clk);
    if (errors == 0) $display("PASS");
    else $display("FAIL, %0d errors", errors);
    $finish;
  end

endmodule
