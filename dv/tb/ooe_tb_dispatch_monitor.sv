`include "ooe_defs.vh"

// QUEUE ROW SHADOW
// An insert always writes its row, so it wins over a kill of the same row in
// one cycle. The outputs are the row state at the start of the cycle.
module ooe_tb_queue_rows #(
    parameter int DEPTH = 24
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        3:0] insert_accept,
    input logic [4*DEPTH-1:0] insert_row_select,
    input logic [  DEPTH-1:0] select_rows,
    input logic [  DEPTH-1:0] remove_rows,
    input logic [  DEPTH-1:0] reissue_rows,
    input logic [  DEPTH-1:0] row_kill,
    input logic [        5:0] free_count,
    input logic [        5:0] reserve_cap,
    input logic [  DEPTH-1:0] row_pending_tags
);

  logic   [DEPTH-1:0] valid_reg;
  logic   [DEPTH-1:0] issued_reg;
  logic               full;
  logic               all_issued;
  logic               blocked;  // full with every row issued
  int                 cap;  // reserve cap as the queue takes it
  int                 fewest_reserved;
  int                 most_reserved;
  int                 capped_count;  // issued rows with pending tags, which the cap bounds
  int                 most_capped;
  longint             cap_overruns;  // cycles with capped_count past the cap
  longint             blocked_cycles;
  longint             free_count_mismatches;  // shadow count against free_count
  int                 most_valid;
  int                 most_issued;
  longint             full_cycles;
  int                 full_run;
  int                 longest_full;  // consecutive full cycles
  int                 most_issued_full;  // most issued rows in a full cycle
  bit                 trace;  // +queue_trace: row counts of every nearly full cycle
  longint             cycle;

  assign full       = &valid_reg;
  assign all_issued = (valid_reg & ~issued_reg) == '0;
  assign blocked    = full && all_issued;
  assign cap        = int'(reserve_cap);
  assign capped_count = $countones(valid_reg & issued_reg & row_pending_tags);

  initial begin
    blocked_cycles = 0;
    free_count_mismatches = 0;
    most_valid = 0;
    most_issued = 0;
    full_cycles = 0;
    full_run = 0;
    longest_full = 0;
    most_issued_full = 0;
    trace = $test$plusargs("queue_trace");
    cycle = 0;
    fewest_reserved = DEPTH;
    most_reserved = 0;
    most_capped = 0;
    cap_overruns = 0;
  end

  always @(posedge clk) begin
    logic [DEPTH-1:0] valid_next;
    logic [DEPTH-1:0] issued_next;
    cycle++;
    if (trace && rst_n && $countones(valid_reg) >= DEPTH - 2)
      $display("tb: %m cycle %0d: %0d valid, %0d issued, free %0d, insert %b, select %h, remove %h, reissue %h",
               cycle, $countones(valid_reg), $countones(issued_reg), free_count, insert_accept,
               select_rows, remove_rows, reissue_rows);
    if (!rst_n) begin
      valid_reg  <= '0;
      issued_reg <= '0;
    end else begin
      if (blocked) blocked_cycles++;
      if (DEPTH - cap < fewest_reserved) fewest_reserved = DEPTH - cap;
      if (DEPTH - cap > most_reserved) most_reserved = DEPTH - cap;
      if (capped_count > most_capped) most_capped = capped_count;
      if (capped_count > cap) begin
        if (cap_overruns == 0)
          $display("ERROR reserve cap %m: cycle %0d %0d issued rows with pending tags, cap %0d, rows %h",
                   cycle, capped_count, cap, valid_reg & issued_reg & row_pending_tags);
        cap_overruns++;
      end
      if (int'(free_count) != DEPTH - $countones(valid_reg)) free_count_mismatches++;
      if ($countones(valid_reg) > most_valid) most_valid = $countones(valid_reg);
      if ($countones(issued_reg) > most_issued) most_issued = $countones(issued_reg);
      if (full) begin
        full_cycles++;
        full_run++;
        if (full_run > longest_full) longest_full = full_run;
        if ($countones(issued_reg) > most_issued_full) most_issued_full = $countones(issued_reg);
      end else full_run = 0;

      valid_next  = valid_reg & ~remove_rows & ~row_kill;
      issued_next = (issued_reg | select_rows) & ~reissue_rows & valid_next;
      for (int s = 0; s < 4; s++) begin
        if (insert_accept[s]) begin
          valid_next |= insert_row_select[s*DEPTH+:DEPTH];
          issued_next &= ~insert_row_select[s*DEPTH+:DEPTH];
        end
      end
      valid_reg  <= valid_next;
      issued_reg <= issued_next;
    end
  end

  // The top prints the blocked figures, and these show how near a full queue came.
  final
    $display("tb: %m full: %0d cycles, longest run %0d, most %0d issued while full",
             full_cycles, longest_full, most_issued_full);

endmodule

// HELD ROWS
// Shadow of one VIQ slice from its ports. A row is held while it is issued
// and waits on a tag, its own tag included. The reserve cap bounds only the
// held rows with a pending vector, so a load that waits on its own tag alone
// is counted apart. pending_rows is checked against the shadow, so a count
// that drifts from the slice is reported.
module ooe_tb_held_rows #(
    parameter int DEPTH    = 24,
    parameter int NUM_TAGS = 16
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [                     3:0] insert_valid,
    input logic [             4*DEPTH-1:0] insert_rows,
    input logic [          4*NUM_TAGS-1:0] insert_vector,
    input logic [                     3:0] insert_own_valid,
    input logic [4*$clog2(NUM_TAGS)-1:0] insert_own_tag,
    input logic [               DEPTH-1:0] select_rows,
    input logic [               DEPTH-1:0] row_kill,
    input logic [            NUM_TAGS-1:0] tag_clear,
    input logic [               DEPTH-1:0] remove_rows,
    input logic [               DEPTH-1:0] reissue_rows,
    input logic [               DEPTH-1:0] pending_rows
);

  localparam int TAG_W = $clog2(NUM_TAGS);

  logic   [   DEPTH-1:0] valid_reg;
  logic   [   DEPTH-1:0] issued_reg;
  logic   [NUM_TAGS-1:0] vector_reg         [DEPTH];
  logic   [   DEPTH-1:0] own_valid_reg;
  logic   [   TAG_W-1:0] own_tag_reg        [DEPTH];
  logic   [   DEPTH-1:0] pending;
  logic   [   DEPTH-1:0] held;
  int                    held_count;
  int                    most_held;
  int                    tagged_count;  // issued with a pending vector
  int                    most_tagged;
  int                    own_only_count;  // issued, empty vector, own tag unresolved
  int                    most_own_only;
  longint                pending_mismatches;  // cycles with pending_rows off the shadow
  longint                cycle;

  always_comb begin
    for (int r = 0; r < DEPTH; r++) pending[r] = valid_reg[r] && vector_reg[r] != '0;
    held = valid_reg & issued_reg & (pending | own_valid_reg);
    held_count = $countones(held);
    tagged_count = $countones(valid_reg & issued_reg & pending);
    own_only_count = held_count - tagged_count;
  end

  initial begin
    most_held = 0;
    most_tagged = 0;
    most_own_only = 0;
    pending_mismatches = 0;
    cycle = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      valid_reg <= '0;
      issued_reg <= '0;
      own_valid_reg <= '0;
    end else begin
      if (held_count > most_held) most_held = held_count;
      if (tagged_count > most_tagged) most_tagged = tagged_count;
      if (own_only_count > most_own_only) most_own_only = own_only_count;
      if (pending_rows != pending) begin
        if (pending_mismatches == 0)
          $display("ERROR held rows %m: cycle %0d pending_rows %h, shadow %h", cycle, pending_rows,
                   pending);
        pending_mismatches++;
      end

      // rows
      for (int r = 0; r < DEPTH; r++) begin
        if (row_kill[r] || remove_rows[r]) begin
          valid_reg[r] <= 1'b0;
          issued_reg[r] <= 1'b0;
          own_valid_reg[r] <= 1'b0;
        end else if (valid_reg[r]) begin
          if (reissue_rows[r]) issued_reg[r] <= 1'b0;
          else if (select_rows[r]) issued_reg[r] <= 1'b1;
          vector_reg[r] <= vector_reg[r] & ~tag_clear;
          if (own_valid_reg[r] && tag_clear[own_tag_reg[r]]) own_valid_reg[r] <= 1'b0;
        end
      end

      // inserts
      for (int s = 0; s < 4; s++) begin
        if (insert_valid[s]) begin
          for (int r = 0; r < DEPTH; r++) begin
            if (insert_rows[s*DEPTH+r]) begin
              valid_reg[r] <= 1'b1;
              issued_reg[r] <= 1'b0;
              vector_reg[r] <= insert_vector[s*NUM_TAGS+:NUM_TAGS] & ~tag_clear;
              own_valid_reg[r] <= insert_own_valid[s] && !tag_clear[insert_own_tag[s*TAG_W+:TAG_W]];
              own_tag_reg[r] <= insert_own_tag[s*TAG_W+:TAG_W];
            end
          end
        end
      end
    end
  end

endmodule

// RESERVE CAPS
// A RESERVE of 0 keeps one row, as a RESERVE of 1 does.
module ooe_tb_reserve_caps #(
    parameter int INT_IQ_DEPTH = 24,
    parameter int MEM_IQ_DEPTH = 20
) (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] spec_ctl,
    input logic [5:0] iq0_reserve_cap,
    input logic [5:0] iq1_reserve_cap,
    input logic [5:0] mq_reserve_cap
);

  logic [3:0] reserve_reg;  // RESERVE of the cycle before
  int         reserved;

  assign reserved = (reserve_reg == 4'd0) ? 1 : int'(reserve_reg);

  always @(posedge clk) begin
    if (!rst_n) reserve_reg <= 4'd2;
    else reserve_reg <= spec_ctl[7:4];
  end

  iq0_cap_follows_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) int'(iq0_reserve_cap) == INT_IQ_DEPTH - reserved)
  else $error("iq0_reserve_cap %0d with RESERVE %0d", iq0_reserve_cap, reserve_reg);
  iq1_cap_follows_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) int'(iq1_reserve_cap) == INT_IQ_DEPTH - reserved)
  else $error("iq1_reserve_cap %0d with RESERVE %0d", iq1_reserve_cap, reserve_reg);
  mq_cap_follows_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) int'(mq_reserve_cap) == MEM_IQ_DEPTH - reserved)
  else $error("mq_reserve_cap %0d with RESERVE %0d", mq_reserve_cap, reserve_reg);

endmodule

`ifndef OOE_NETLIST
bind ooe_viq ooe_tb_held_rows #(
    .DEPTH   (DEPTH),
    .NUM_TAGS(NUM_TAGS)
) u_held_rows (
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
    .reissue_rows    (reissue_rows),
    .pending_rows    (pending_rows)
);

bind ooe_governor ooe_tb_reserve_caps #(
    .INT_IQ_DEPTH(INT_IQ_DEPTH),
    .MEM_IQ_DEPTH(MEM_IQ_DEPTH)
) u_reserve_caps (
    .clk            (clk),
    .rst_n          (rst_n),
    .spec_ctl       (spec_ctl),
    .iq0_reserve_cap(iq0_reserve_cap),
    .iq1_reserve_cap(iq1_reserve_cap),
    .mq_reserve_cap (mq_reserve_cap)
);
`endif

// OLDEST OP OUTSIDE THE QUEUES
// Follows every op from its acceptance at the dispatch port to its queue
// insert, or to its reorder-buffer write when it needs no queue. The head is
// the oldest op that has not entered a queue, whether it waits in the decode
// buffer, in rename or in the reorder buffer. A kill, flush or redirect drops
// every op that has not entered, because all of them are younger than its
// cause, and the ops accepted in its cycle are discarded by the engine.
module ooe_tb_dispatch_wait #(
    parameter int SIZE = 32
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [                 `OOE_WIDTH-1:0] accept_valid,
    input  logic [      `OOE_WIDTH*`OOE_DOP_W-1:0] accept_op,
    input  logic                                   redirect_valid,
    input  logic                                   kill_valid,
    input  logic                                   flush_valid,
    input  logic [                 `OOE_WIDTH-1:0] rob_write_valid,
    input  logic [  `OOE_WIDTH*`OOE_ROB_IDX_W-1:0] rob_write_idx,
    input  logic [     `OOE_WIDTH*`OOE_ROBE_W-1:0] rob_write_entry,
    input  logic [                 `OOE_WIDTH-1:0] iq0_insert,
    input  logic [                 `OOE_WIDTH-1:0] iq1_insert,
    input  logic [                 `OOE_WIDTH-1:0] mq_insert,
    input  logic [      `OOE_WIDTH*`OOE_MOP_W-1:0] insert_mop,
    output logic                                   present,     // an op waits outside the queues
    output logic                                   wait_valid,  // and it does not enter this cycle
    output logic [                 `OOE_DOP_W-1:0] wait_op
);

  localparam int POS_W = $clog2(SIZE);

  logic   [     `OOE_DOP_W-1:0] op_reg      [SIZE];
  logic   [`OOE_ROB_IDX_W-1:0] rob_reg     [SIZE];
  logic   [           SIZE-1:0] written_reg;
  logic   [           SIZE-1:0] entered_reg;
  logic   [          POS_W-1:0] head_reg;
  int                           count_reg;
  int                           written_count_reg;  // entries from the head with a ROB index

  logic   [           SIZE-1:0] writing;
  logic   [`OOE_ROB_IDX_W-1:0] writing_rob [SIZE];
  logic   [           SIZE-1:0] entering;
  int                           write_count;
  logic                         clear;

  int                           errors;
  longint                       rob_writes;
  longint                       late_inserts;  // inserts after the op's ROB write cycle
  int                           most_pending;
  longint                       cycle;

  assign clear = !rst_n || kill_valid || flush_valid || redirect_valid;

  function automatic logic [POS_W-1:0] position(int offset);
    return POS_W'((int'(head_reg) + offset) % SIZE);
  endfunction

  function automatic logic [`OOE_ROB_IDX_W-1:0] mop_rob(int slot);
    return insert_mop[slot*`OOE_MOP_W+`OOE_MOP_ROB_LSB+:`OOE_ROB_IDX_W];
  endfunction

  // ROB writes take the oldest entries without an index, in slot order
  always_comb begin
    writing = '0;
    entering = '0;
    write_count = 0;
    for (int p = 0; p < SIZE; p++) writing_rob[p] = '0;
    for (int s = 0; s < `OOE_WIDTH; s++) begin
      if (rob_write_valid[s] && written_count_reg + write_count < count_reg) begin
        writing[position(written_count_reg + write_count)] = 1'b1;
        writing_rob[position(written_count_reg + write_count)] = rob_write_idx[s*`OOE_ROB_IDX_W+:`OOE_ROB_IDX_W];
        if (rob_write_entry[s*`OOE_ROBE_W+`OOE_ROBE_DONE])
          entering[position(written_count_reg + write_count)] = 1'b1;
      end
      if (rob_write_valid[s]) write_count++;
    end
    for (int s = 0; s < `OOE_WIDTH; s++) begin
      if (iq0_insert[s] || iq1_insert[s] || mq_insert[s]) begin
        for (int i = 0; i < count_reg; i++) begin
          if ((written_reg[position(i)] && rob_reg[position(i)] == mop_rob(s)) ||
              (writing[position(i)] && writing_rob[position(i)] == mop_rob(s)))
            entering[position(i)] = 1'b1;
        end
      end
    end
    present = count_reg != 0;
    wait_valid = present && !entering[head_reg] && !entered_reg[head_reg];
    wait_op = op_reg[head_reg];
  end

  initial begin
    errors = 0;
    rob_writes = 0;
    late_inserts = 0;
    most_pending = 0;
    cycle = 0;
  end

  always @(posedge clk) begin
    int count_next;
    int written_next;
    int head_next;
    cycle++;
    if (clear) begin
      head_reg <= '0;
      count_reg <= 0;
      written_count_reg <= 0;
      written_reg <= '0;
      entered_reg <= '0;
    end else begin

      // order checks
      written_next = written_count_reg;
      for (int s = 0; s < `OOE_WIDTH; s++) begin
        if (rob_write_valid[s]) begin
          rob_writes++;
          if (written_next >= count_reg) begin
            if (errors < 10)
              $display("ERROR dispatch wait: cycle %0d ROB write in slot %0d with no accepted op left", cycle, s);
            errors++;
          end else if (rob_write_entry[s*`OOE_ROBE_W+`OOE_ROBE_PC_LSB+:`OOE_XLEN] !=
                       op_reg[position(written_next)][`OOE_DOP_PC_MSB:`OOE_DOP_PC_LSB]) begin
            if (errors < 10)
              $display("ERROR dispatch wait: cycle %0d ROB write of pc %h where pc %h was accepted next", cycle,
                       rob_write_entry[s*`OOE_ROBE_W+`OOE_ROBE_PC_LSB+:`OOE_XLEN],
                       op_reg[position(written_next)][`OOE_DOP_PC_MSB:`OOE_DOP_PC_LSB]);
            errors++;
          end
          written_next++;
        end
      end
      for (int i = 0; i < count_reg; i++)
        if (entering[position(i)] && written_reg[position(i)]) late_inserts++;

      // pop every entry that has entered, oldest first
      if (written_next > count_reg) written_next = count_reg;
      count_next = count_reg;
      head_next = int'(head_reg);
      for (int p = 0; p < SIZE; p++) begin
        if (writing[p]) begin
          written_reg[p] <= 1'b1;
          rob_reg[p] <= writing_rob[p];
        end
        if (entering[p]) entered_reg[p] <= 1'b1;
      end
      for (int i = 0; i < SIZE; i++) begin
        logic [POS_W-1:0] p;
        p = position(i);
        if (i >= count_reg || !(entered_reg[p] || entering[p])) break;
        written_reg[p] <= 1'b0;
        entered_reg[p] <= 1'b0;
        count_next--;
        written_next--;
        head_next = (head_next + 1) % SIZE;
      end
      if (written_next < 0) written_next = 0;

      // accepted ops join at the tail
      for (int s = 0; s < `OOE_WIDTH; s++) begin
        if (accept_valid[s]) begin
          if (count_next == SIZE) begin
            if (errors < 10) $display("ERROR dispatch wait: cycle %0d more than %0d ops outside the queues", cycle, SIZE);
            errors++;
          end else begin
            op_reg[(head_next+count_next)%SIZE] <= accept_op[s*`OOE_DOP_W+:`OOE_DOP_W];
            written_reg[(head_next+count_next)%SIZE] <= 1'b0;
            entered_reg[(head_next+count_next)%SIZE] <= 1'b0;
            count_next++;
          end
        end
      end
      if (count_next > most_pending) most_pending = count_next;
      head_reg <= POS_W'(head_next);
      count_reg <= count_next;
      written_count_reg <= written_next;
    end
  end

  function automatic int report();
    $display("tb: dispatch wait: %0d ROB writes followed, %0d queue inserts after the ROB write cycle, at most %0d ops outside the queues",
             rob_writes, late_inserts, most_pending);
    if (errors != 0) $display("ERROR dispatch wait: %0d ROB writes out of the accepted order", errors);
    return errors;
  endfunction

endmodule

// DISPATCH BOUND
// An ALU op waits on both integer queues, because it can be steered to either.
// Sleep cycles are skipped without ending an episode, because the queues'
// clock is stopped then.
module ooe_tb_dispatch_bound_monitor #(
    parameter int LIMIT = 16
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  sleep,
    input logic                  wait_valid,
    input logic [`OOE_DOP_W-1:0] wait_op,
    input logic                  kill_valid,
    input logic                  flush_valid,
    input logic                  present,  // an op waits outside the queues
    input logic                  iq0_blocked,
    input logic                  iq1_blocked,
    input logic                  mq_blocked,
    input logic                  iq0_capped,
    input logic                  iq1_capped,
    input logic                  mq_capped,
    input logic                  iq0_at_cap,  // issued rows with pending tags reach the cap
    input logic                  iq1_at_cap,
    input logic                  mq_at_cap
);

  // NEEDS
  localparam int NEED_NONE = 0;
  localparam int NEED_IQ0 = 1;
  localparam int NEED_IQ1 = 2;
  localparam int NEED_MQ = 3;
  localparam int NEED_INT = 4;  // ALU, either integer queue
  localparam int NUM_NEEDS = 5;

  int     need;
  logic   need_blocked;
  int     length;
  int     episode_need;
  longint cycle;
  longint episodes     [NUM_NEEDS];
  int     worst        [NUM_NEEDS];
  longint worst_cycle  [NUM_NEEDS];
  int     errors;
  int     entry_wait;  // cycles since the waiting op first met a blocked queue
  int     entry_need;
  int     worst_entry  [NUM_NEEDS];
  longint iq0_blocked_cycles;
  longint iq1_blocked_cycles;
  longint mq_blocked_cycles;
  longint both_blocked_cycles;  // IQ0 and IQ1 blocked in one cycle
  bit     required     [NUM_NEEDS];  // +bound_expect_<need>: an episode must be seen

  // capped episodes
  logic   need_capped;
  logic   need_at_cap;
  bit     capped_full;  // the episode saw its queues at the cap itself
  bit     capped_open;
  int     capped_need;
  int     capped_wait;
  int     capped_held;  // cycles not taken, for any reason
  longint capped_episodes     [NUM_NEEDS];
  longint capped_waits        [NUM_NEEDS];  // episodes in which the op waited
  int     capped_worst        [NUM_NEEDS];
  longint capped_worst_cycle  [NUM_NEEDS];
  int     capped_worst_held   [NUM_NEEDS];
  longint at_cap_episodes     [NUM_NEEDS];
  longint iq0_at_cap_cycles;
  longint iq1_at_cap_cycles;
  longint mq_at_cap_cycles;
  longint iq0_capped_cycles;
  longint iq1_capped_cycles;
  longint mq_capped_cycles;
  longint both_capped_cycles;
  bit     capped_required     [NUM_NEEDS];  // +bound_expect_capped_<need>
  bit     capped_wait_required[NUM_NEEDS];  // +bound_expect_capped_wait_<need>
  bit     at_cap_required     [NUM_NEEDS];  // +bound_expect_at_cap_<queue>: capped rows reach the cap

  initial begin
    length = 0;
    episode_need = NEED_NONE;
    cycle = 0;
    errors = 0;
    entry_wait = 0;
    entry_need = NEED_NONE;
    iq0_blocked_cycles = 0;
    iq1_blocked_cycles = 0;
    mq_blocked_cycles = 0;
    both_blocked_cycles = 0;
    required[NEED_NONE] = 0;
    required[NEED_IQ0] = $test$plusargs("bound_expect_iq0");
    required[NEED_IQ1] = $test$plusargs("bound_expect_iq1");
    required[NEED_MQ] = $test$plusargs("bound_expect_mq");
    required[NEED_INT] = $test$plusargs("bound_expect_alu");
    capped_required[NEED_NONE] = 0;
    capped_required[NEED_IQ0] = $test$plusargs("bound_expect_capped_iq0");
    capped_required[NEED_IQ1] = $test$plusargs("bound_expect_capped_iq1");
    capped_required[NEED_MQ] = $test$plusargs("bound_expect_capped_mq");
    capped_required[NEED_INT] = $test$plusargs("bound_expect_capped_alu");
    capped_wait_required[NEED_NONE] = 0;
    capped_wait_required[NEED_IQ0] = $test$plusargs("bound_expect_capped_wait_iq0");
    capped_wait_required[NEED_IQ1] = $test$plusargs("bound_expect_capped_wait_iq1");
    capped_wait_required[NEED_MQ] = $test$plusargs("bound_expect_capped_wait_mq");
    capped_wait_required[NEED_INT] = $test$plusargs("bound_expect_capped_wait_alu");
    at_cap_required[NEED_NONE] = 0;
    at_cap_required[NEED_IQ0] = $test$plusargs("bound_expect_at_cap_iq0");
    at_cap_required[NEED_IQ1] = $test$plusargs("bound_expect_at_cap_iq1");
    at_cap_required[NEED_MQ] = $test$plusargs("bound_expect_at_cap_mq");
    at_cap_required[NEED_INT] = 0;
    capped_open = 0;
    capped_need = NEED_NONE;
    capped_wait = 0;
    capped_held = 0;
    capped_full = 0;
    iq0_at_cap_cycles = 0;
    iq1_at_cap_cycles = 0;
    mq_at_cap_cycles = 0;
    iq0_capped_cycles = 0;
    iq1_capped_cycles = 0;
    mq_capped_cycles = 0;
    both_capped_cycles = 0;
    for (int n = 0; n < NUM_NEEDS; n++) begin
      episodes[n] = 0;
      worst[n] = 0;
      worst_cycle[n] = 0;
      worst_entry[n] = 0;
      capped_episodes[n] = 0;
      capped_waits[n] = 0;
      capped_worst[n] = 0;
      capped_worst_cycle[n] = 0;
      capped_worst_held[n] = 0;
      at_cap_episodes[n] = 0;
    end
  end

  always_comb begin
    need = NEED_NONE;
    if (!wait_op[`OOE_DOP_FETCH_FAULT]) begin
      case (wait_op[`OOE_DOP_OPC_MSB:`OOE_DOP_OPC_LSB])
        `OOE_OPC_ALU: need = NEED_INT;
        `OOE_OPC_BRANCH, `OOE_OPC_JAL, `OOE_OPC_JALR, `OOE_OPC_CSR, `OOE_OPC_MUL: need = NEED_IQ0;
        `OOE_OPC_DIV: need = NEED_IQ1;
        `OOE_OPC_LOAD, `OOE_OPC_STORE, `OOE_OPC_AMO: need = NEED_MQ;
        default: need = NEED_NONE;
      endcase
    end
    case (need)
      NEED_IQ0: need_blocked = iq0_blocked;
      NEED_IQ1: need_blocked = iq1_blocked;
      NEED_MQ:  need_blocked = mq_blocked;
      NEED_INT: need_blocked = iq0_blocked && iq1_blocked;
      default:  need_blocked = 1'b0;
    endcase
    case (need)
      NEED_IQ0: need_capped = iq0_capped;
      NEED_IQ1: need_capped = iq1_capped;
      NEED_MQ:  need_capped = mq_capped;
      NEED_INT: need_capped = iq0_capped && iq1_capped;
      default:  need_capped = 1'b0;
    endcase
    case (need)
      NEED_IQ0: need_at_cap = iq0_at_cap;
      NEED_IQ1: need_at_cap = iq1_at_cap;
      NEED_MQ:  need_at_cap = mq_at_cap;
      NEED_INT: need_at_cap = iq0_at_cap && iq1_at_cap;
      default:  need_at_cap = 1'b0;
    endcase
  end

  function automatic void close_episode();
    if (length != 0) begin
      episodes[episode_need]++;
      if (length > worst[episode_need]) begin
        worst[episode_need] = length;
        worst_cycle[episode_need] = cycle;
      end
    end
    length = 0;
    episode_need = NEED_NONE;
  endfunction

  function automatic void close_capped();
    if (capped_open) begin
      capped_episodes[capped_need]++;
      if (capped_wait != 0) capped_waits[capped_need]++;
      if (capped_wait > capped_worst[capped_need]) begin
        capped_worst[capped_need] = capped_wait;
        capped_worst_cycle[capped_need] = cycle;
      end
      if (capped_held > capped_worst_held[capped_need]) capped_worst_held[capped_need] = capped_held;
      if (capped_full) at_cap_episodes[capped_need]++;
    end
    capped_open = 0;
    capped_need = NEED_NONE;
    capped_wait = 0;
    capped_held = 0;
    capped_full = 0;
  endfunction

  // An op that met a blocked queue is followed until it is taken, also
  // through cycles in which a reissue left an older row unissued, because
  // episodes alone would split such a wait in two.
  function automatic void close_entry_wait(bit taken);
    if (taken && entry_wait > worst_entry[entry_need]) worst_entry[entry_need] = entry_wait;
    entry_wait = 0;
    entry_need = NEED_NONE;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || kill_valid || flush_valid) close_entry_wait(0);
    else if (!sleep) begin
      if (wait_valid && (entry_wait != 0 || need_blocked)) begin
        entry_wait++;
        if (need_blocked) entry_need = need;
      end else close_entry_wait(1);
    end
  end

  // A capped episode opens when the oldest op outside the queues finds its
  // queue capped and lasts until the op enters it. It waits only in cycles in which the queue is
  // also blocked. With a free row the op is held by the ROB, the free list or
  // the load and store queues, and an unissued row is an older op that may
  // itself wait on a miss.
  always @(posedge clk) begin
    if (rst_n && !sleep) begin
      if (iq0_capped) iq0_capped_cycles++;
      if (iq1_capped) iq1_capped_cycles++;
      if (mq_capped) mq_capped_cycles++;
      if (iq0_capped && iq1_capped) both_capped_cycles++;
      if (iq0_at_cap) iq0_at_cap_cycles++;
      if (iq1_at_cap) iq1_at_cap_cycles++;
      if (mq_at_cap) mq_at_cap_cycles++;
    end
    if (!rst_n || kill_valid || flush_valid) close_capped();
    else if (!sleep) begin
      if (present && need_capped) begin
        if (!capped_open) begin
          capped_open = 1;
          capped_need = need;
        end
        if (need_at_cap) capped_full = 1;
        if (wait_valid) capped_held++;
        if (wait_valid && need_blocked) begin
          capped_wait++;
          if (capped_wait == LIMIT + 1) begin
            errors++;
            $display(
                "ERROR dispatch bound monitor: cycle %0d op at pc %h waited over %0d cycles for a capped queue",
                cycle, wait_op[`OOE_DOP_PC_MSB:`OOE_DOP_PC_LSB], LIMIT);
          end
        end
        if (!wait_valid) close_capped();
      end else close_capped();
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (rst_n && !sleep) begin
      if (iq0_blocked) iq0_blocked_cycles++;
      if (iq1_blocked) iq1_blocked_cycles++;
      if (mq_blocked) mq_blocked_cycles++;
      if (iq0_blocked && iq1_blocked) both_blocked_cycles++;
    end
    if (!rst_n || kill_valid || flush_valid) close_episode();
    else if (!sleep) begin
      if (wait_valid && need_blocked) begin
        length++;
        episode_need = need;
        if (length == LIMIT + 1) begin
          errors++;
          $display(
              "ERROR dispatch bound monitor: cycle %0d op at pc %h waited over %0d cycles for a full queue of issued rows",
              cycle, wait_op[`OOE_DOP_PC_MSB:`OOE_DOP_PC_LSB], LIMIT);
        end
      end else close_episode();
    end
  end

  function automatic int report();
    close_episode();
    $display("tb: dispatch bound iq0: %0d episodes, worst %0d cycles (cycle %0d)",
             episodes[NEED_IQ0], worst[NEED_IQ0], worst_cycle[NEED_IQ0]);
    $display("tb: dispatch bound iq1: %0d episodes, worst %0d cycles (cycle %0d)",
             episodes[NEED_IQ1], worst[NEED_IQ1], worst_cycle[NEED_IQ1]);
    $display("tb: dispatch bound mq: %0d episodes, worst %0d cycles (cycle %0d)",
             episodes[NEED_MQ], worst[NEED_MQ], worst_cycle[NEED_MQ]);
    $display("tb: dispatch bound alu on iq0 and iq1: %0d episodes, worst %0d cycles (cycle %0d)",
             episodes[NEED_INT], worst[NEED_INT], worst_cycle[NEED_INT]);
    $display("tb: dispatch bound entry after a blocked queue: worst %0d cycles iq0, %0d iq1, %0d mq, %0d alu",
             worst_entry[NEED_IQ0], worst_entry[NEED_IQ1], worst_entry[NEED_MQ], worst_entry[NEED_INT]);
    $display("tb: dispatch bound counts: iq0 %0d blocked %0d episodes %0d worst, iq1 %0d blocked %0d episodes %0d worst, mq %0d blocked %0d episodes %0d worst, both integer queues %0d blocked, alu %0d episodes %0d worst, %0d over limit",
             iq0_blocked_cycles, episodes[NEED_IQ0], worst[NEED_IQ0],
             iq1_blocked_cycles, episodes[NEED_IQ1], worst[NEED_IQ1],
             mq_blocked_cycles, episodes[NEED_MQ], worst[NEED_MQ],
             both_blocked_cycles, episodes[NEED_INT], worst[NEED_INT], errors);
    close_capped();
    $display("tb: dispatch bound capped: iq0 %0d episodes %0d waits %0d worst (cycle %0d), iq1 %0d episodes %0d waits %0d worst (cycle %0d), mq %0d episodes %0d waits %0d worst (cycle %0d), alu %0d episodes %0d waits %0d worst (cycle %0d)",
             capped_episodes[NEED_IQ0], capped_waits[NEED_IQ0], capped_worst[NEED_IQ0],
             capped_worst_cycle[NEED_IQ0], capped_episodes[NEED_IQ1], capped_waits[NEED_IQ1],
             capped_worst[NEED_IQ1], capped_worst_cycle[NEED_IQ1], capped_episodes[NEED_MQ],
             capped_waits[NEED_MQ], capped_worst[NEED_MQ], capped_worst_cycle[NEED_MQ],
             capped_episodes[NEED_INT], capped_waits[NEED_INT], capped_worst[NEED_INT],
             capped_worst_cycle[NEED_INT]);
    $display("tb: dispatch bound capped cycles: iq0 %0d, iq1 %0d, mq %0d, both integer queues %0d",
             iq0_capped_cycles, iq1_capped_cycles, mq_capped_cycles, both_capped_cycles);
    $display("tb: dispatch bound capped, longest hold at dispatch for any reason: iq0 %0d, iq1 %0d, mq %0d, alu %0d",
             capped_worst_held[NEED_IQ0], capped_worst_held[NEED_IQ1], capped_worst_held[NEED_MQ],
             capped_worst_held[NEED_INT]);
    $display("tb: dispatch bound at the cap itself: iq0 %0d cycles %0d episodes, iq1 %0d cycles %0d episodes, mq %0d cycles %0d episodes, alu %0d episodes",
             iq0_at_cap_cycles, at_cap_episodes[NEED_IQ0], iq1_at_cap_cycles, at_cap_episodes[NEED_IQ1],
             mq_at_cap_cycles, at_cap_episodes[NEED_MQ], at_cap_episodes[NEED_INT]);
    if (errors != 0)
      $display("ERROR dispatch bound monitor: %0d episodes over %0d cycles", errors, LIMIT);

    // A program written to block a queue fails when it no longer does.
    for (int n = NEED_IQ0; n < NUM_NEEDS; n++) begin
      if (required[n] && episodes[n] == 0) begin
        errors++;
        $display("ERROR dispatch bound monitor: no %s episode, which the test expects",
                 n == NEED_IQ0 ? "iq0" : n == NEED_IQ1 ? "iq1" : n == NEED_MQ ? "mq" : "alu");
      end
    end
    for (int n = NEED_IQ0; n < NUM_NEEDS; n++) begin
      if (capped_required[n] && capped_episodes[n] == 0) begin
        errors++;
        $display("ERROR dispatch bound monitor: no capped %s episode, which the test expects",
                 n == NEED_IQ0 ? "iq0" : n == NEED_IQ1 ? "iq1" : n == NEED_MQ ? "mq" : "alu");
      end
    end
    for (int n = NEED_IQ0; n < NUM_NEEDS; n++) begin
      if (capped_wait_required[n] && capped_waits[n] == 0) begin
        errors++;
        $display("ERROR dispatch bound monitor: no capped %s episode that waited, which the test expects",
                 n == NEED_IQ0 ? "iq0" : n == NEED_IQ1 ? "iq1" : n == NEED_MQ ? "mq" : "alu");
      end
    end
    for (int n = NEED_IQ0; n <= NEED_MQ; n++) begin
      if (at_cap_required[n] && (n == NEED_IQ0 ? iq0_at_cap_cycles :
                                 n == NEED_IQ1 ? iq1_at_cap_cycles : mq_at_cap_cycles) == 0) begin
        errors++;
        $display("ERROR dispatch bound monitor: no %s-at-cap episode, which the test expects",
                 n == NEED_IQ0 ? "iq0" : n == NEED_IQ1 ? "iq1" : "mq");
      end
    end
    return errors;
  endfunction

endmodule

// TAG EXHAUSTION
// A load that finds no free tag is renamed untagged and never holds dispatch.
// The pool's grants are checked against its free count, a denied load must
// reach dispatch without the predicted bit or an own tag, and a plain load at
// the head of the decode buffer must be renamed within two cycles whenever
// the resources that rename checks are free. The second cycle covers a load
// whose predictor lookup is made again after an issue-queue stall. Physical
// registers are taken as free only when the reorder buffer has room enough
// that they cannot all be held.
module ooe_tb_tag_exhaustion #(
    parameter int ROB_DEPTH = 128
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [           `OOE_WIDTH-1:0] accept_valid,
    input logic [`OOE_WIDTH*`OOE_DOP_W-1:0] accept_op,
    input logic                             redirect_valid,
    input logic                             kill_valid,
    input logic                             flush_valid,
    input int                               free_tags,
    input logic [           `OOE_WIDTH-1:0] tag_request,
    input logic [           `OOE_WIDTH-1:0] tag_grant,
    input logic [                      2:0] rob_alloc_count,
    input logic [                      2:0] lq_alloc_count,
    input logic [           `OOE_WIDTH-1:0] lq_alloc_predicted,
    input logic [           `OOE_WIDTH-1:0] rob_write_valid,
    input logic [`OOE_WIDTH*`OOE_MOP_W-1:0] insert_mop,
    input logic [           `OOE_WIDTH-1:0] mq_insert_valid,
    input logic [           `OOE_WIDTH-1:0] insert_own_valid,
    input int                               rob_free,
    input int                               lq_free,
    input int                               mq_free
);

  localparam int PREG_MARGIN = 16;  // renamed ops outside the ROB and frees not yet pushed
  localparam int MAX_REPORTED = 10;

  logic [`OOE_DOP_W-1:0] buffer[$];  // decode buffer, oldest first
  logic [`OOE_WIDTH-1:0] denied_reg;  // renamed without a tag last cycle
  int                    room_cycles;  // cycles the head load has had room
  longint                cycle;
  int                    errors;

  longint                denied_loads;
  longint                denied_checked;  // denied loads seen at the dispatch stage
  longint                empty_pool_cycles;  // no free tag and a load at the head
  longint                empty_pool_checks;  // of those, the load had room
  longint                head_checks;
  bit                    expected;  // +tag_exhaustion_expect

  initial begin
    cycle = 0;
    errors = 0;
    denied_loads = 0;
    denied_checked = 0;
    empty_pool_cycles = 0;
    empty_pool_checks = 0;
    head_checks = 0;
    room_cycles = 0;
    expected = $test$plusargs("tag_exhaustion_expect");
  end

  function automatic void error(string message);
    if (errors < MAX_REPORTED) $display("ERROR tag exhaustion: cycle %0d %s", cycle, message);
    errors++;
  endfunction

  function automatic bit plain_load(logic [`OOE_DOP_W-1:0] op);
    return !op[`OOE_DOP_FETCH_FAULT] && op[`OOE_DOP_OPC_MSB:`OOE_DOP_OPC_LSB] == `OOE_OPC_LOAD;
  endfunction

  always @(posedge clk) begin
    int requests;
    int granted;
    int predicted;
    bit recover;
    bit room;
    logic [`OOE_DOP_W-1:0] head;
    cycle++;
    recover = redirect_valid || kill_valid || flush_valid;
    if (!rst_n) begin
      buffer.delete();
      denied_reg <= '0;
      room_cycles = 0;
    end else begin

      // grants against the free count
      requests = 0;
      granted = 0;
      for (int s = 0; s < `OOE_WIDTH; s++) begin
        if (tag_grant[s] && !tag_request[s]) error($sformatf("slot %0d granted a tag it did not ask for", s));
        if (tag_request[s]) begin
          if (tag_grant[s] != (requests < free_tags))
            error($sformatf("request %0d of the cycle %s a tag with %0d free", requests,
                            tag_grant[s] ? "granted" : "denied", free_tags));
          requests++;
          granted += int'(tag_grant[s]);
        end
      end
      denied_loads += requests - granted;

      // a predicted load owns a tag
      predicted = 0;
      for (int k = 0; k < `OOE_WIDTH; k++) if (k < int'(lq_alloc_count)) predicted += int'(lq_alloc_predicted[k]);
      if (predicted > granted) error($sformatf("%0d predicted loads renamed with %0d tags granted", predicted, granted));

      // denied loads at the dispatch stage
      if (!kill_valid && !flush_valid) begin
        for (int s = 0; s < `OOE_WIDTH; s++) begin
          if (!denied_reg[s]) continue;
          if (rob_write_valid[s]) begin
            denied_checked++;
            if (insert_mop[s*`OOE_MOP_W+`OOE_MOP_PREDICTED])
              error($sformatf("slot %0d renamed without a tag is dispatched as a predicted load", s));
          end
          if (mq_insert_valid[s] && insert_own_valid[s])
            error($sformatf("slot %0d renamed without a tag enters the memory queue owning one", s));
        end
      end
      denied_reg <= (recover || requests == granted) ? '0 : tag_request & ~tag_grant;

      // head of the decode buffer
      if (int'(rob_alloc_count) > buffer.size())
        error($sformatf("%0d ops renamed with %0d in the decode buffer", rob_alloc_count, buffer.size()));
      if (!recover && buffer.size() != 0 && plain_load(buffer[0])) begin
        head = buffer[0];
        room = rob_free > 0 && lq_free > 0 && mq_free > 0 &&
            (!head[`OOE_DOP_RD_VALID] || head[`OOE_DOP_RD_MSB:`OOE_DOP_RD_LSB] == 0 ||
             128 - (ROB_DEPTH - rob_free) >= PREG_MARGIN);
        if (free_tags == 0) empty_pool_cycles++;
        if (room) begin
          head_checks++;
          if (free_tags == 0) empty_pool_checks++;
        end
        if (rob_alloc_count != 0) room_cycles = 0;
        else if (room) begin
          room_cycles++;
          if (room_cycles == 2)
            error($sformatf("load at pc %h held at rename for two cycles with its resources free (%0d free tags)",
                            head[`OOE_DOP_PC_MSB:`OOE_DOP_PC_LSB], free_tags));
        end else room_cycles = 0;
      end else room_cycles = 0;

      // decode buffer for the next cycle
      if (recover) buffer.delete();
      else begin
        for (int s = 0; s < int'(rob_alloc_count) && buffer.size() != 0; s++) void'(buffer.pop_front());
        for (int s = 0; s < `OOE_WIDTH; s++)
          if (accept_valid[s]) buffer.push_back(accept_op[s*`OOE_DOP_W+:`OOE_DOP_W]);
      end
    end
  end

  function automatic int report();
    $display("tb: tag exhaustion: %0d loads renamed without a tag for want of one, %0d of them seen at dispatch, %0d cycles with a load at the head and no free tag, %0d of them with its resources free, %0d head loads checked",
             denied_loads, denied_checked, empty_pool_cycles, empty_pool_checks, head_checks);
    if (expected && (denied_loads == 0 || empty_pool_checks == 0)) begin
      errors++;
      $display("ERROR tag exhaustion: no load renamed for want of a tag, or none at the head with no free tag and its resources free, which the test expects");
    end
    if (errors != 0) $display("ERROR tag exhaustion: %0d errors", errors);
    return errors;
  endfunction

endmodule
