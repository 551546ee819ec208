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
    input logic [        5:0] free_count
);

  logic   [DEPTH-1:0] valid_reg;
  logic   [DEPTH-1:0] issued_reg;
  logic               full;
  logic               all_issued;
  logic               blocked;  // full with every row issued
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
    input logic                  iq0_blocked,
    input logic                  iq1_blocked,
    input logic                  mq_blocked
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
    for (int n = 0; n < NUM_NEEDS; n++) begin
      episodes[n] = 0;
      worst[n] = 0;
      worst_cycle[n] = 0;
      worst_entry[n] = 0;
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
    return errors;
  endfunction

endmodule
