// Random testbench of the issue queue against a row-level reference model.
`timescale 1ns / 1ps
`include "ooe_defs.vh"

module ooe_issue_queue_tb;

  parameter DEPTH = 24;
  parameter NUM_PORTS = 2;

  localparam SLOTS = `OOE_WIDTH;
  localparam MOP_W = `OOE_MOP_W;
  localparam MASK_W = `OOE_BRMASK_W;
  localparam PREGS = `OOE_NUM_PREGS;
  localparam PREG_W = `OOE_PREG_W;
  localparam PORT_W = `OOE_IQ_PORT_W;
  localparam NUM_TAGS = 16;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                        clk = 1'b0;
  logic                        rst_n;
  logic [           SLOTS-1:0] insert_valid;
  logic [     SLOTS*MOP_W-1:0] insert_mop;
  logic [    SLOTS*MASK_W-1:0] insert_br_mask;
  logic [    SLOTS*PORT_W-1:0] insert_port;
  wire  [                 5:0] free_count;
  logic [           PREGS-1:0] preg_ready;
  logic [  `OOE_ROB_IDX_W-1:0] rob_head;
  logic                        head_exec_enable;
  logic [       NUM_PORTS-1:0] select_inhibit;
  logic [                 5:0] reserve_cap;
  logic [           DEPTH-1:0] row_pending_tags;
  wire  [       NUM_PORTS-1:0] select_valid;
  wire  [NUM_PORTS*PREG_W-1:0] select_dst_preg;
  wire  [           DEPTH-1:0] select_rows;
  wire  [       NUM_PORTS-1:0] issue_valid;
  wire  [ NUM_PORTS*MOP_W-1:0] issue_mop;
  wire  [NUM_PORTS*MASK_W-1:0] issue_br_mask;
  logic [           DEPTH-1:0] remove_rows;
  logic [           DEPTH-1:0] reissue_rows;
  logic                        flush_valid;
  logic                        kill_valid;
  logic [          MASK_W-1:0] kill_mask;
  logic [          MASK_W-1:0] resolve_mask;
  logic [  DEPTH*NUM_TAGS-1:0] row_vector;
  logic [        NUM_TAGS-1:0] tag_clear;
  logic [        NUM_TAGS-1:0] tag_misspeculate;
  wire  [NUM_PORTS*NUM_TAGS-1:0] issue_vector;

  always #5 clk = ~clk;

  ooe_issue_queue #(
      .DEPTH    (DEPTH),
      .NUM_PORTS(NUM_PORTS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .insert_valid    (insert_valid),
      .insert_mop      (insert_mop),
      .insert_br_mask  (insert_br_mask),
      .insert_port     (insert_port),
      .insert_own_valid('0),
      .insert_own_tag  ('0),
      .free_count      (free_count),
      .insert_accept   (),
      .insert_row_select(),
      .preg_ready      (preg_ready),
      .rob_head        (rob_head),
      .head_exec_enable(head_exec_enable),
      .select_inhibit  (select_inhibit),
      .reserve_cap     (reserve_cap),
      .row_pending_tags(row_pending_tags),
      .select_inhibit_rows('0),
      .row_vector      (row_vector),
      .select_valid    (select_valid),
      .select_dst_preg (select_dst_preg),
      .select_own_valid(),
      .select_rows     (select_rows),
      .issue_valid     (issue_valid),
      .issue_mop       (issue_mop),
      .issue_br_mask   (issue_br_mask),
      .issue_own_valid (),
      .issue_own_tag   (),
      .issue_vector    (issue_vector),
      .remove_rows     (remove_rows),
      .reissue_rows    (reissue_rows),
      .row_kill        (),
      .tag_clear       (tag_clear),
      .tag_misspeculate(tag_misspeculate),
      .retire_rob      ('0),
      .retire_busy     (),
      .flush_valid     (flush_valid),
      .kill_valid      (kill_valid),
      .kill_mask       (kill_mask),
      .resolve_mask    (resolve_mask)
  );

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL STATE
  // ---------------------------------------------------------------------------
  bit m_valid[DEPTH];
  bit m_issued[DEPTH];
  longint unsigned m_seq[DEPTH];  // insertion order
  int m_port[DEPTH];
  bit [MOP_W-1:0] m_mop[DEPTH];
  bit [MASK_W-1:0] m_mask[DEPTH];
  bit m_pending[DEPTH];
  bit m_selected[DEPTH];  // has been selected at least once
  int m_release_at[DEPTH];
  bit m_release_kind[DEPTH];  // 1 reissues instead of removing
  int m_count_lag;
  longint unsigned next_seq;
  longint unsigned next_id;

  // expected issue packet from the previous select
  bit exp_issue[NUM_PORTS];
  int exp_row[NUM_PORTS];  // row selected for the packet
  bit [MOP_W-1:0] exp_mop[NUM_PORTS];
  bit [MASK_W-1:0] exp_mask[NUM_PORTS];
  bit [NUM_TAGS-1:0] exp_vector[NUM_PORTS];  // already cleared by the select cycle
  bit [NUM_TAGS-1:0] m_vector[DEPTH];  // the VIQ slice's row vectors
  int misspeculate_drops;

  // stimulus state
  bit sb_ready[PREGS];
  int sb_count[PREGS];
  int port_latency[NUM_PORTS];
  bit [MASK_W-1:0] ckpt_live;
  int cycle;
  int errors;
  int checks;
  int mode;  // 0 normal, 1 sources held, 2 ports inhibited, 3 heavy insert, 4 long holds
  bit group_dst[PREGS];  // destinations taken by this cycle's group
  int pending_percent;
  int selects_seen;
  int kills_seen;
  int full_seen;
  int cap_blocks_seen;
  int reissues_seen;

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function automatic int rand_below(int limit);
    return (limit <= 0) ? 0 : int'($urandom % limit);
  endfunction

  function automatic bit chance(int percent);
    return rand_below(100) < percent;
  endfunction

  function automatic int valid_total();
    int total = 0;
    for (int row = 0; row < DEPTH; row++) total += m_valid[row];
    return total;
  endfunction

  function automatic bit row_killed(int row);
    return kill_valid && ((m_mask[row] & kill_mask) != '0);
  endfunction

  function automatic bit sources_ready(bit [MOP_W-1:0] mop);
    bit [PREG_W-1:0] src1 = mop[`OOE_MOP_SRC1_LSB+:PREG_W];
    bit [PREG_W-1:0] src2 = mop[`OOE_MOP_SRC2_LSB+:PREG_W];
    if (mop[`OOE_MOP_SRC1_VALID] && src1 != 0 && !preg_ready[src1]) return 1'b0;
    if (mop[`OOE_MOP_SRC2_VALID] && src2 != 0 && !preg_ready[src2]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic report_error(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  function automatic bit [PREG_W-1:0] pick_source();
    int live_rows[$];
    for (int row = 0; row < DEPTH; row++) begin
      if (m_valid[row] && m_mop[row][`OOE_MOP_DST_VALID]) live_rows.push_back(row);
    end
    if (live_rows.size() > 0 && chance(70)) begin
      return m_mop[live_rows[rand_below(live_rows.size())]][`OOE_MOP_DST_LSB+:PREG_W];
    end
    return PREG_W'(rand_below(PREGS));
  endfunction

  function automatic bit dst_in_use(bit [PREG_W-1:0] preg);
    for (int row = 0; row < DEPTH; row++) begin
      if (!m_valid[row]) continue;
      if (m_mop[row][`OOE_MOP_DST_VALID] && m_mop[row][`OOE_MOP_DST_LSB+:PREG_W] == preg)
        return 1'b1;
      // a register still read by a queued op is not yet free for renaming
      if (m_mop[row][`OOE_MOP_SRC1_LSB+:PREG_W] == preg ||
          m_mop[row][`OOE_MOP_SRC2_LSB+:PREG_W] == preg)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit [MOP_W-1:0] make_mop();
    bit [ MOP_W-1:0] mop;
    bit [PREG_W-1:0] dst;
    mop = MOP_W'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    mop[`OOE_MOP_PC_LSB+:64] = next_id;
    mop[`OOE_MOP_ROB_LSB+:`OOE_ROB_IDX_W] = `OOE_ROB_IDX_W'(next_id);
    next_id++;
    do dst = PREG_W'(1 + rand_below(PREGS - 1)); while (dst_in_use(dst) || group_dst[dst]);
    group_dst[dst] = 1'b1;
    do
    mop[`OOE_MOP_SRC1_LSB+:PREG_W] = pick_source();
    while (mop[`OOE_MOP_SRC1_LSB+:PREG_W] == dst);
    do
    mop[`OOE_MOP_SRC2_LSB+:PREG_W] = pick_source();
    while (mop[`OOE_MOP_SRC2_LSB+:PREG_W] == dst);
    mop[`OOE_MOP_SRC1_VALID] = chance(85);
    mop[`OOE_MOP_SRC2_VALID] = chance(60);
    mop[`OOE_MOP_DST_LSB+:PREG_W] = dst;
    mop[`OOE_MOP_DST_VALID] = chance(90);
    mop[`OOE_MOP_HEAD_ONLY] = chance(5);
    return mop;
  endfunction

  task automatic drive_inputs();
    int free_rows = DEPTH - valid_total();
    int wanted;
    int placed;
    bit [SLOTS-1:0] slots;
    bit [MASK_W-1:0] bit_pick;

    // recovery
    flush_valid  = chance(mode == 3 ? 0 : 1) && (rand_below(4) == 0);
    kill_valid   = 1'b0;
    kill_mask    = '0;
    resolve_mask = '0;
    if (ckpt_live != 0 && chance(3)) begin
      do bit_pick = MASK_W'(1) << rand_below(MASK_W); while ((bit_pick & ckpt_live) == 0);
      kill_valid = 1'b1;
      kill_mask  = bit_pick;
    end
    if (chance(10)) resolve_mask = MASK_W'($urandom) & ckpt_live & ~kill_mask;

    // tag broadcast, misspeculate a subset of the clear
    tag_clear = chance(30) ? NUM_TAGS'($urandom & $urandom) : '0;
    tag_misspeculate = chance(40) ? tag_clear & NUM_TAGS'($urandom) : '0;
    for (int row = 0; row < DEPTH; row++) row_vector[row*NUM_TAGS+:NUM_TAGS] = m_vector[row];

    // inserts, any slot pattern
    wanted = (mode == 3) ? SLOTS : rand_below(SLOTS + 1);
    if (wanted > free_rows) wanted = free_rows;
    slots  = '0;
    placed = 0;
    while (placed < wanted) begin
      int slot = rand_below(SLOTS);
      if (!slots[slot]) begin
        slots[slot] = 1'b1;
        placed++;
      end
    end
    insert_valid = slots;
    for (int preg = 0; preg < PREGS; preg++) group_dst[preg] = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      insert_mop[slot*MOP_W+:MOP_W] = make_mop();
      insert_br_mask[slot*MASK_W+:MASK_W] = MASK_W'($urandom) & ckpt_live;
      insert_port[slot*PORT_W+:PORT_W] = PORT_W'(rand_below(NUM_PORTS));
    end

    // readiness, with random columns held unavailable
    for (int preg = 0; preg < PREGS; preg++) begin
      preg_ready[preg] = sb_ready[preg];
      if (preg != 0 && (mode == 1 || chance(2))) preg_ready[preg] = 1'b0;
    end

    select_inhibit = (mode == 2) ? '1 : '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (chance(10)) select_inhibit[port] = 1'b1;
    end

    head_exec_enable = chance(70);
    rob_head = `OOE_ROB_IDX_W'($urandom);
    for (int row = 0; row < DEPTH; row++) begin
      if (m_valid[row] && m_mop[row][`OOE_MOP_HEAD_ONLY] && chance(40)) begin
        rob_head = m_mop[row][`OOE_MOP_ROB_LSB+:`OOE_ROB_IDX_W];
      end
    end

    for (int row = 0; row < DEPTH; row++) begin
      if (m_issued[row] && chance(mode == 4 ? 2 : 10)) m_pending[row] = 1'b0;
      row_pending_tags[row] = m_pending[row];
    end

    // release: remove or reissue issued rows when due, stray removes on the rest
    remove_rows  = '0;
    reissue_rows = '0;
    for (int row = 0; row < DEPTH; row++) begin
      if (m_valid[row] && m_issued[row] && m_release_at[row] <= cycle) begin
        if (m_release_kind[row]) reissue_rows[row] = 1'b1;
        else remove_rows[row] = 1'b1;
      end else if (chance(2)) begin
        if (chance(50)) remove_rows[row] = 1'b1;
        else reissue_rows[row] = 1'b1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  task automatic check_issue();
    for (int port = 0; port < NUM_PORTS; port++) begin
      // a packet whose vector holds a misspeculating tag is dropped
      bit misspeculated = (exp_vector[port] & tag_misspeculate) != 0;
      bit live = exp_issue[port] && !flush_valid && !(kill_valid && (exp_mask[port] & kill_mask) != 0) &&
          !misspeculated;
      if (exp_issue[port] && misspeculated) misspeculate_drops++;
      checks++;
      if (issue_valid[port] !== live) begin
        report_error($sformatf("port %0d issue_valid %b expected %b", port, issue_valid[port], live
                     ));
      end
      if (live) begin
        if (issue_vector[port*NUM_TAGS+:NUM_TAGS] !== (exp_vector[port] & ~tag_clear)) begin
          report_error($sformatf("port %0d issue_vector %h expected %h", port,
                                 issue_vector[port*NUM_TAGS+:NUM_TAGS],
                                 exp_vector[port] & ~tag_clear));
        end
        if (issue_mop[port*MOP_W+:MOP_W] !== exp_mop[port]) begin
          report_error($sformatf(
                       "port %0d issue_mop op %0d expected op %0d",
                       port,
                       issue_mop[port*MOP_W+`OOE_MOP_PC_LSB+:32],
                       exp_mop[port][`OOE_MOP_PC_LSB+:32]
                       ));
        end
        if (issue_br_mask[port*MASK_W+:MASK_W] !== (exp_mask[port] & ~resolve_mask)) begin
          report_error($sformatf(
                       "port %0d issue_br_mask %h expected %h",
                       port,
                       issue_br_mask[port*MASK_W+:MASK_W],
                       exp_mask[port] & ~resolve_mask
                       ));
        end
      end
    end
    checks++;
    if (free_count !== 6'(DEPTH - valid_total())) begin
      report_error($sformatf("free_count %0d expected %0d", free_count, DEPTH - valid_total()));
    end
  endtask

  // Expected grant per port: the oldest eligible row bound to it.
  task automatic select_and_update();
    int grant_row[NUM_PORTS];
    bit [DEPTH-1:0] expected_rows = '0;
    bit block = (m_count_lag + 2 * NUM_PORTS) > int'(reserve_cap);
    int insert_row[SLOTS];
    bit [DEPTH-1:0] taken = '0;
    int pending_now = 0;

    for (int port = 0; port < NUM_PORTS; port++) grant_row[port] = -1;
    for (int row = 0; row < DEPTH; row++) begin
      bit eligible = m_valid[row] && !m_issued[row] && !flush_valid && !row_killed(
          row
      ) && sources_ready(
          m_mop[row]
      ) && !(m_pending[row] && block) && !select_inhibit[m_port[row]] &&
          (!m_mop[row][`OOE_MOP_HEAD_ONLY] ||
           (head_exec_enable && m_mop[row][`OOE_MOP_ROB_LSB+:`OOE_ROB_IDX_W] == rob_head));
      if (m_pending[row] && block && m_valid[row] && !m_issued[row]) cap_blocks_seen++;
      if (eligible) begin
        int port = m_port[row];
        if (grant_row[port] < 0 || m_seq[row] < m_seq[grant_row[port]]) grant_row[port] = row;
      end
    end

    if ($test$plusargs("debug") && cycle % 97 == 0) begin
      int n_valid = 0, n_issued = 0, n_notready = 0, n_head = 0;
      for (int row = 0; row < DEPTH; row++) begin
        n_valid += m_valid[row];
        n_issued += m_valid[row] && m_issued[row];
        n_notready += m_valid[row] && !m_issued[row] && !sources_ready(m_mop[row]);
        n_head += m_valid[row] && !m_issued[row] && m_mop[row][`OOE_MOP_HEAD_ONLY];
      end
      $display("cycle %0d mode %0d valid %0d issued %0d notready %0d head %0d", cycle, mode,
               n_valid, n_issued, n_notready, n_head);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      int row = grant_row[port];
      bit expect_valid = (row >= 0) && m_mop[row][`OOE_MOP_DST_VALID];
      checks++;
      if (row >= 0) expected_rows[row] = 1'b1;
      if (select_valid[port] !== expect_valid) begin
        report_error($sformatf(
                     "port %0d select_valid %b expected %b (row %0d)",
                     port,
                     select_valid[port],
                     expect_valid,
                     row
                     ));
      end else if (expect_valid &&
                   select_dst_preg[port*PREG_W+:PREG_W] !== m_mop[row][`OOE_MOP_DST_LSB+:PREG_W]) begin
        report_error($sformatf(
                     "port %0d select_dst_preg %0d expected %0d",
                     port,
                     select_dst_preg[port*PREG_W+:PREG_W],
                     m_mop[row][`OOE_MOP_DST_LSB+:PREG_W]
                     ));
      end
      exp_issue[port] = (row >= 0);
      exp_row[port] = (row >= 0) ? row : 0;
      if (row >= 0) begin
        exp_mop[port]  = m_mop[row];
        exp_mask[port] = m_mask[row] & ~resolve_mask;
        exp_vector[port] = m_vector[row] & ~tag_clear;
      end
    end
    checks++;
    if (select_rows !== expected_rows) begin
      report_error($sformatf("select_rows %h expected %h", select_rows, expected_rows));
    end

    // rows the queue chose for this cycle's inserts must be free and distinct
    for (int slot = 0; slot < SLOTS; slot++) begin
      insert_row[slot] = -1;
      if (insert_valid[slot] && !flush_valid &&
          !(kill_valid && (insert_br_mask[slot*MASK_W+:MASK_W] & kill_mask) != 0)) begin
        for (int row = 0; row < DEPTH; row++) begin
          if (dut.insert_rows[slot*DEPTH+row]) begin
            if (insert_row[slot] >= 0) report_error($sformatf("slot %0d has two rows", slot));
            insert_row[slot] = row;
          end
        end
        if (insert_row[slot] < 0) report_error($sformatf("slot %0d got no row", slot));
        else if (m_valid[insert_row[slot]] || taken[insert_row[slot]])
          report_error($sformatf("slot %0d written into live row %0d", slot, insert_row[slot]));
        else taken[insert_row[slot]] = 1'b1;
      end
    end

    // state update: recovery, release, select, insert
    for (int row = 0; row < DEPTH; row++) begin
      pending_now += m_valid[row] && m_issued[row] && m_pending[row];
    end
    m_count_lag = pending_now;

    for (int row = 0; row < DEPTH; row++) begin
      bit leaving = 1'b0;
      if (!m_valid[row]) continue;
      if (flush_valid || row_killed(row)) begin
        leaving = 1'b1;
        if (flush_valid || row_killed(row)) kills_seen++;
      end else if (remove_rows[row] && m_issued[row]) begin
        leaving = 1'b1;
      end else if (reissue_rows[row] && m_issued[row]) begin
        m_issued[row] = 1'b0;
        reissues_seen++;
      end
      if (leaving) begin
        bit [PREG_W-1:0] dst = m_mop[row][`OOE_MOP_DST_LSB+:PREG_W];
        m_valid[row]  = 1'b0;
        m_issued[row] = 1'b0;
        if (m_mop[row][`OOE_MOP_DST_VALID] && !m_selected[row]) sb_ready[dst] = 1'b1;
        continue;
      end
      m_mask[row] &= ~resolve_mask;
    end

    for (int port = 0; port < NUM_PORTS; port++) begin
      int row = grant_row[port];
      if (row < 0) continue;
      selects_seen++;
      m_issued[row] = 1'b1;
      m_selected[row] = 1'b1;
      m_release_kind[row] = chance(8);
      m_release_at[row] = cycle + 1 +
          (mode == 4 ? 8 + rand_below(40) : chance(60) ? 1 : rand_below(6));
      if (m_mop[row][`OOE_MOP_DST_VALID]) begin
        sb_count[m_mop[row][`OOE_MOP_DST_LSB+:PREG_W]] = port_latency[port];
      end
    end

    for (int row = 0; row < DEPTH; row++) m_vector[row] &= ~tag_clear;

    for (int slot = 0; slot < SLOTS; slot++) begin
      int row = insert_row[slot];
      bit [MOP_W-1:0] mop;
      if (row < 0) continue;
      m_vector[row] = chance(50) ? NUM_TAGS'($urandom & $urandom) & ~tag_clear : '0;
      mop = insert_mop[slot*MOP_W+:MOP_W];
      m_valid[row] = 1'b1;
      m_issued[row] = 1'b0;
      m_selected[row] = 1'b0;
      m_seq[row] = next_seq++;
      m_port[row] = int'(insert_port[slot*PORT_W+:PORT_W]);
      m_mop[row] = mop;
      m_mask[row] = insert_br_mask[slot*MASK_W+:MASK_W] & ~resolve_mask;
      m_pending[row] = chance(pending_percent);
      if (mop[`OOE_MOP_DST_VALID]) begin
        sb_ready[mop[`OOE_MOP_DST_LSB+:PREG_W]] = 1'b0;
        sb_count[mop[`OOE_MOP_DST_LSB+:PREG_W]] = 0;
      end
    end
    if (valid_total() == DEPTH) full_seen++;

    // checkpoints and scoreboard
    if (flush_valid) begin
      ckpt_live = '0;
      for (int preg = 0; preg < PREGS; preg++) begin
        sb_ready[preg] = 1'b1;
        sb_count[preg] = 0;
      end
    end else begin
      ckpt_live &= ~(kill_mask | resolve_mask);
      if (chance(15)) ckpt_live |= MASK_W'(1) << rand_below(MASK_W);
    end
    for (int preg = 0; preg < PREGS; preg++) begin
      if (sb_count[preg] > 0) begin
        sb_count[preg]--;
        if (sb_count[preg] == 0) sb_ready[preg] = 1'b1;
      end
    end

    // the reserve cap must hold at every cycle
    pending_now = 0;
    for (int row = 0; row < DEPTH; row++) begin
      pending_now += m_valid[row] && m_issued[row] && m_pending[row];
    end
    checks++;
    if (pending_now > int'(reserve_cap)) begin
      report_error($sformatf("%0d issued rows with pending tags, cap %0d", pending_now, reserve_cap
                   ));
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
    next_seq = 0;
    next_id = 1;
    ckpt_live = '0;
    m_count_lag = 0;
    mode = 0;
    pending_percent = 0;
    for (int row = 0; row < DEPTH; row++) begin
      m_valid[row]   = 0;
      m_issued[row]  = 0;
      m_pending[row] = 0;
      m_vector[row]  = '0;
    end
    for (int preg = 0; preg < PREGS; preg++) begin
      sb_ready[preg] = 1'b1;
      sb_count[preg] = 0;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_latency[port] = (port == 0) ? 1 : 1 + rand_below(3);
      exp_issue[port] = 1'b0;
      exp_row[port] = 0;
    end
    reserve_cap = 6'(DEPTH / 2);

    rst_n = 1'b0;
    insert_valid = '0;
    insert_mop = '0;
    insert_br_mask = '0;
    insert_port = '0;
    preg_ready = '1;
    rob_head = '0;
    head_exec_enable = 1'b0;
    select_inhibit = '0;
    row_pending_tags = '0;
    remove_rows = '0;
    reissue_rows = '0;
    flush_valid = 1'b0;
    kill_valid = 1'b0;
    kill_mask = '0;
    resolve_mask = '0;
    row_vector = '0;
    tag_clear = '0;
    tag_misspeculate = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < cycles; cycle++) begin
      // phases of 200 cycles, half of them normal; stalls last 80 cycles
      if (cycle % 200 == 0) begin
        mode = chance(50) ? 0 : 1 + rand_below(4);
        if (cycle == 0) mode = 0;
        pending_percent = (mode == 4 || chance(50)) ? 40 : 0;
      end else if (cycle % 200 == 80 && (mode == 1 || mode == 2)) begin
        mode = 0;
      end
      @(negedge clk);
      drive_inputs();
      #1;
      check_issue();
      select_and_update();
    end
    @(negedge clk);

    $display(
        "issue queue DEPTH %0d NUM_PORTS %0d seed %0d: %0d cycles, %0d checks, %0d selects, %0d kills, %0d reissues, %0d full cycles, %0d cap blocks, %0d misspeculate drops",
        DEPTH, NUM_PORTS, seed, cycles, checks, selects_seen, kills_seen, reissues_seen, full_seen,
        cap_blocks_seen, misspeculate_drops);
    if (errors == 0 && full_seen > 0 && selects_seen > 0 && kills_seen > 0 && cap_blocks_seen > 0 &&
        misspeculate_drops > 0)
      $display("PASS");
    else $display("FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
