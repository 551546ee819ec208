// Address-stream testbench of the load-address predictor against its model.
`timescale 1ns / 1ps

module ooe_lap_tb;
  import ooe_lap_model_pkg::*;

  localparam PC_W = 64;
  localparam STREAM_TYPES = 6;
  localparam MAX_STREAMS = 24;

  // stream types
  localparam CONSTANT = 0;
  localparam MULTI_STRIDE = 1;
  localparam IRREGULAR = 2;
  localparam ALIASED = 3;
  localparam RANDOM = 4;
  localparam WRAPPING = 5;  // a small table walked again and again

  // Directed trainings of loads that were never accepted use an entry that no
  // directed accept takes.
  localparam LQ_UNTRACKED = LQ_ENTRIES - 1;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                    clk = 1'b0;
  logic                    rst_n;
  logic [       SLOTS-1:0] lookup_valid;
  logic [  SLOTS*PC_W-1:0] lookup_pc;
  wire  [       SLOTS-1:0] predict_valid;
  wire  [SLOTS*ADDR_W-1:0] predict_addr;
  wire  [       SLOTS-1:0] predict_lead;
  wire  [     SLOTS*16-1:0] predict_stride;
  logic [       SLOTS-1:0] lookup_accept;
  logic [     SLOTS*6-1:0] accept_lq_index;
  logic                    train_valid;
  logic [        PC_W-1:0] train_pc;
  logic [      ADDR_W-1:0] train_addr;
  logic [             5:0] train_lq_index;
  logic                    checkpoint_valid;
  logic [             3:0] checkpoint_id;
  logic                    kill_valid;
  logic [             3:0] kill_checkpoint;
  logic                    flush_valid;

  always #5 clk = ~clk;

  ooe_lap dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .lookup_valid    (lookup_valid),
      .lookup_pc       (lookup_pc),
      .predict_valid   (predict_valid),
      .predict_addr    (predict_addr),
      .predict_lead    (predict_lead),
      .predict_stride  (predict_stride),
      .lookup_accept   (lookup_accept),
      .accept_lq_index (accept_lq_index),
      .train_valid     (train_valid),
      .train_pc        (train_pc),
      .train_addr      (train_addr),
      .train_lq_index  (train_lq_index),
      .checkpoint_valid(checkpoint_valid),
      .checkpoint_id   (checkpoint_id),
      .kill_valid      (kill_valid),
      .kill_checkpoint (kill_checkpoint),
      .flush_valid     (flush_valid)
  );

  // ---------------------------------------------------------------------------
  // MODEL AND STREAMS
  // ---------------------------------------------------------------------------
  ooe_lap_model model;

  // One load: its pc and the address of its n-th instance.
  typedef struct {
    int        kind;
    bit [63:0] pc;
    addr_t     base;
    addr_t     stride;
    addr_t     jump;
    int        run;
    addr_t     pattern[16];
    int        length;
    int        next_instance;
  } stream_t;

  typedef struct {
    int stream;
    int number;
    int ready;
    int lq;
  } pending_t;

  // an instance that trained on a wrong base and trains again after its reissue
  typedef struct {
    int    stream;
    addr_t addr;
    int    ready;
    int    lq;
  } retrain_t;

  // stream state after the group that took a checkpoint
  typedef struct {
    int id;
    int loop_position;
    int next_instance[MAX_STREAMS];
  } checkpoint_t;

  stream_t stream[MAX_STREAMS];
  int stream_count;
  int loop_order[$];  // streams in program order of the loop body
  int loop_position;
  pending_t pending[MAX_STREAMS][$];
  retrain_t retrain[$];
  bit [9:0] used_index[$];
  checkpoint_t live_checkpoint[$];  // oldest first
  int lq_free[$];  // free load-queue entries, in allocation order
  int directed_lq;  // next entry of a directed accept
  int accepted_lq[$];  // entries of the last directed group

  // lookup group driven last cycle, waiting for its accept
  bit group_valid[SLOTS];
  int group_stream[SLOTS];
  bit group_accept[SLOTS];

  // predictions seen by the last cycle
  bit actual_valid[SLOTS];
  addr_t actual_addr[SLOTS];

  // driven this cycle
  bit lookup_in[SLOTS];
  bit [63:0] lookup_pc_in[SLOTS];
  bit accept_in[SLOTS];
  int accept_lq_in[SLOTS];
  lap_train_t train_in;
  bit checkpoint_in;
  int checkpoint_id_in;
  bit kill_in;
  int kill_checkpoint_in;
  bit flush_in;

  // phase controls
  int train_every_cycle;  // always train when anything is pending
  int same_bank_groups;  // groups drawn from one or two banks
  int latency_max;
  int stall_percent;
  int pending_limit;  // loads in flight before the front end stalls
  bit full_groups;
  int checkpoint_percent;  // chance that an accepted group takes a checkpoint
  int kill_permille;
  int wrong_base_percent;  // chance that a training is on a wrong base and repeats later
  int out_of_order_percent;  // chance that a younger instance trains first
  bit count_stats;

  int cycle;
  int trace_from;
  int trace_to;
  int test_errors;
  int checks;
  int passed;
  int failed;

  // statistics per traffic level (light, saturated, tight loop) and stream type
  int traffic;
  int stat_instances[3][STREAM_TYPES];
  int stat_predicted[3][STREAM_TYPES];
  int stat_correct[3][STREAM_TYPES];
  int stat_context[3][STREAM_TYPES];
  int stat_context_correct[3][STREAM_TYPES];
  int stat_repeated[3];  // instances behind an earlier one of their load in the group
  int trainings;
  int repeated_trainings;
  int out_of_order_trainings;
  int train_bank_conflicts;
  int lookup_bank_conflicts;
  int flushes;
  int flush_accepts;
  int checkpoints_taken;
  int kills;
  int nested_kills;
  int resets;

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function automatic int rand_below(int limit);
    return (limit <= 0) ? 0 : int'($urandom % limit);
  endfunction

  function automatic bit chance(int percent);
    return rand_below(100) < percent;
  endfunction

  function automatic addr_t random_addr();
    return addr_t'({$urandom, $urandom}) & 40'h00_ffff_fff8 | 40'h00_8000_0000;
  endfunction

  function automatic real percent(int part, int whole);
    return (whole == 0) ? 0.0 : 100.0 * part / whole;
  endfunction

  task automatic report_error(string what);
    test_errors++;
    if (test_errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  task automatic close_test(string name);
    if (test_errors == 0) begin
      passed++;
      $display("PASS lap %s", name);
    end else begin
      failed++;
      $display("FAIL lap %s (%0d errors)", name, test_errors);
    end
    test_errors = 0;
  endtask

  function automatic addr_t instance_addr(int index, int number);
    stream_t load = stream[index];
    case (load.kind)
      CONSTANT, ALIASED: return load.base + addr_t'(number) * load.stride;
      MULTI_STRIDE:
      return load.base + addr_t'(number / load.run) * load.jump +
          addr_t'(number % load.run) * load.stride;
      IRREGULAR: return load.pattern[number%load.length];
      WRAPPING: return load.base + addr_t'(number % load.run) * load.stride;
      default: return load.base ^ (addr_t'(32'(number + 1) * 32'h9e37_79b9) << 3);
    endcase
  endfunction

  // A pc whose bank and index no other load uses, unless an alias is wanted.
  function automatic bit [63:0] make_pc(int bank, int alias_of);
    bit [63:0] pc;
    bit [9:0] index;
    bit taken;
    if (alias_of >= 0) begin
      pc = stream[alias_of].pc;
      pc[19:12] = pc[19:12] + 8'(1 + rand_below(255));
      return pc;
    end
    do begin
      pc = 64'h0000_0000_8000_0000 | (64'(rand_below(256)) << 12) | (64'(rand_below(256)) << 4);
      pc[3:2] = (bank >= 0) ? 2'(bank) : 2'(rand_below(4));
      index = pc[11:2];
      taken = 1'b0;
      foreach (used_index[position]) if (used_index[position] == index) taken = 1'b1;
    end while (taken);
    used_index.push_back(index);
    return pc;
  endfunction

  function automatic int add_stream(int kind, int bank, int alias_of);
    int index = stream_count++;
    int stride_choice = rand_below(6);
    stream[index].kind = kind;
    stream[index].pc = make_pc(bank, alias_of);
    stream[index].base = random_addr();
    stream[index].next_instance = 0;
    stream[index].run = 1;
    stream[index].jump = '0;
    stream[index].length = 1;
    case (stride_choice)
      0: stream[index].stride = 40'd8;
      1: stream[index].stride = 40'd4;
      2: stream[index].stride = 40'd64;
      3: stream[index].stride = -40'd16;
      4: stream[index].stride = 40'd4104;
      default: stream[index].stride = addr_t'(8 * (1 + rand_below(32)));
    endcase
    if (kind == MULTI_STRIDE) begin
      stream[index].run = 4 + rand_below(29);
      stream[index].jump = chance(50) ? addr_t'(4096 + 8 * rand_below(512)) :
          addr_t'(1 << (16 + rand_below(4)));
    end
    if (kind == WRAPPING) stream[index].run = 3 + rand_below(10);
    if (kind == IRREGULAR) begin
      stream[index].length = 3 + rand_below(12);
      for (int position = 0; position < 16; position++) begin
        stream[index].pattern[position] = random_addr();
      end
    end
    return index;
  endfunction

  task automatic clear_streams();
    stream_count = 0;
    used_index.delete();
    loop_order.delete();
    loop_position = 0;
    for (int index = 0; index < MAX_STREAMS; index++) pending[index].delete();
    retrain.delete();
    foreach (group_valid[slot]) group_valid[slot] = 1'b0;
    live_checkpoint.delete();
    free_all_lq();
  endtask

  task automatic free_all_lq();
    lq_free.delete();
    for (int entry = 0; entry < LQ_ENTRIES; entry++) lq_free.push_back(entry);
    directed_lq = 0;
  endtask

  function automatic int pending_total();
    int total = 0;
    for (int index = 0; index < stream_count; index++) total += pending[index].size();
    return total;
  endfunction

  // Killed instances are executed again, so each load restarts at its oldest.
  task automatic drop_pending();
    for (int index = 0; index < stream_count; index++) begin
      if (pending[index].size() != 0) begin
        stream[index].next_instance = pending[index][0].number;
        pending[index].delete();
      end
    end
    retrain.delete();
    foreach (group_valid[slot]) group_valid[slot] = 1'b0;
    live_checkpoint.delete();
    free_all_lq();
  endtask

  // A kill returns every load to its state after the checkpoint's group. Its
  // younger instances leave, also those that have trained already.
  task automatic kill_to(int position);
    checkpoint_t killed = live_checkpoint[position];
    for (int index = 0; index < stream_count; index++) begin
      stream[index].next_instance = killed.next_instance[index];
      for (int entry = pending[index].size() - 1; entry >= 0; entry--) begin
        if (pending[index][entry].number >= killed.next_instance[index]) begin
          lq_free.push_back(pending[index][entry].lq);
          pending[index].delete(entry);
        end
      end
    end
    loop_position = killed.loop_position;
    foreach (retrain[position]) lq_free.push_back(retrain[position].lq);
    retrain.delete();
    if (position != live_checkpoint.size() - 1) nested_kills++;
    while (live_checkpoint.size() > position) void'(live_checkpoint.pop_back());
    foreach (group_valid[slot]) group_valid[slot] = 1'b0;
    kills++;
  endtask

  function automatic int free_checkpoint_id();
    bit used[12];
    foreach (live_checkpoint[position]) used[live_checkpoint[position].id] = 1'b1;
    for (int id = 0; id < 12; id++) if (!used[id]) return id;
    return NONE;
  endfunction

  task automatic take_checkpoint(int id, int position);
    checkpoint_t taken;
    taken.id = id;
    taken.loop_position = position;
    for (int index = 0; index < MAX_STREAMS; index++)
      taken.next_instance[index] = stream[index].next_instance;
    live_checkpoint.push_back(taken);
    checkpoints_taken++;
  endtask

  task automatic drive_pins();
    for (int slot = 0; slot < SLOTS; slot++) begin
      lookup_valid[slot] = lookup_in[slot];
      lookup_pc[slot*PC_W+:PC_W] = lookup_pc_in[slot];
      lookup_accept[slot] = accept_in[slot];
      accept_lq_index[slot*6+:6] = 6'(accept_lq_in[slot]);
    end
    train_valid = train_in.valid;
    train_pc = train_in.pc;
    train_addr = train_in.addr;
    train_lq_index = 6'(train_in.lq);
    checkpoint_valid = checkpoint_in;
    checkpoint_id = 4'(checkpoint_id_in);
    kill_valid = kill_in;
    kill_checkpoint = 4'(kill_checkpoint_in);
    flush_valid = flush_in;
  endtask

  task automatic idle_inputs();
    foreach (lookup_in[slot]) begin
      lookup_in[slot] = 1'b0;
      lookup_pc_in[slot] = '0;
      accept_in[slot] = 1'b0;
      accept_lq_in[slot] = 0;
    end
    train_in.valid = 1'b0;
    train_in.pc = '0;
    train_in.addr = '0;
    train_in.lq = LQ_UNTRACKED;
    checkpoint_in = 1'b0;
    checkpoint_id_in = 0;
    kill_in = 1'b0;
    kill_checkpoint_in = 0;
    flush_in = 1'b0;
  endtask

  task automatic trace_cycle();
    string line = $sformatf("TRACE %0d", cycle);
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (lookup_in[slot]) line = {line, $sformatf(" L%0d=%h", slot, lookup_pc_in[slot][19:0])};
      if (accept_in[slot]) line = {line, $sformatf(" A%0d", slot)};
      if (predict_valid[slot])
        line = {line, $sformatf(" P%0d=%h", slot, predict_addr[slot*ADDR_W+:ADDR_W])};
    end
    if (train_in.valid)
      line = {
        line,
        $sformatf(" T=%h:%h@%0d", train_in.pc[19:0], train_in.addr, train_in.lq)
      };
    if (checkpoint_in) line = {line, $sformatf(" C%0d", checkpoint_id_in)};
    if (kill_in) line = {line, $sformatf(" K%0d", kill_checkpoint_in)};
    if (flush_in) line = {line, " FLUSH"};
    for (int index = 0; index < RECORDS; index++) begin
      if (model.record[index].valid)
        line = {
          line,
          $sformatf(
              " R%0d=%h:%0d/%0d/%0d%s",
              index,
              model.record[index].key,
              model.record[index].accepted,
              model.record[index].pending,
              model.record[index].trained,
              model.record[index].hold ? "H" : ""
          )
        };
    end
    $display("%s", line);
  endtask

  // Drives one cycle and compares the predictions with the model.
  task automatic run_cycle(output lap_prediction_t expected[SLOTS]);
    drive_pins();
    #1;
    if (cycle >= trace_from && cycle <= trace_to) trace_cycle();
    model.step(lookup_in, lookup_pc_in, accept_in, accept_lq_in, train_in, checkpoint_in,
               checkpoint_id_in, kill_in, kill_checkpoint_in, flush_in, expected);
    for (int slot = 0; slot < SLOTS; slot++) begin
      actual_valid[slot] = predict_valid[slot];
      actual_addr[slot]  = predict_addr[slot*ADDR_W+:ADDR_W];
      checks++;
      if (actual_valid[slot] !== expected[slot].valid) begin
        report_error($sformatf(
                     "slot %0d predict_valid %b, model %b (addr model %h)",
                     slot,
                     actual_valid[slot],
                     expected[slot].valid,
                     expected[slot].addr
                     ));
      end else if (expected[slot].valid && actual_addr[slot] !== expected[slot].addr) begin
        report_error($sformatf(
                     "slot %0d predict_addr %h, model %h (context %0b record %0b)",
                     slot,
                     actual_addr[slot],
                     expected[slot].addr,
                     expected[slot].from_context,
                     expected[slot].from_record
                     ));
      end else if (predict_lead[slot] !== expected[slot].lead) begin
        report_error($sformatf(
                     "slot %0d predict_lead %b, model %b", slot, predict_lead[slot],
                     expected[slot].lead));
      end else if (expected[slot].lead && predict_stride[slot*16+:16] !== expected[slot].stride) begin
        report_error($sformatf(
                     "slot %0d predict_stride %h, model %h", slot, predict_stride[slot*16+:16],
                     expected[slot].stride));
      end
    end
    @(posedge clk);
    #1;
    cycle++;
    idle_inputs();
    drive_pins();
  endtask

  task automatic apply_reset(int cycles);
    idle_inputs();
    drive_pins();
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cycle += cycles;
    model.reset();
    drop_pending();
    resets++;
  endtask

  // ---------------------------------------------------------------------------
  // STREAM DRIVER
  // ---------------------------------------------------------------------------

  // Records the instances that rename took from last cycle's group.
  task automatic accept_group(int group_index[SLOTS], bit group_taken[SLOTS],
                              lap_prediction_t expected[SLOTS]);
    for (int slot = 0; slot < SLOTS; slot++) begin
      int index;
      int number;
      int kind;
      addr_t actual;
      if (!group_taken[slot]) continue;
      index  = group_index[slot];
      kind   = stream[index].kind;
      number = stream[index].next_instance++;
      actual = instance_addr(index, number);
      pending[index].push_back('{index, number, cycle + 1 + rand_below(latency_max),
                                 lq_free.pop_front()});
      if (!count_stats) continue;
      stat_instances[traffic][kind]++;
      for (int earlier = 0; earlier < slot; earlier++) begin
        if (group_taken[earlier] && group_index[earlier] == index) begin
          stat_repeated[traffic]++;
          break;
        end
      end
      if (!actual_valid[slot]) continue;
      stat_predicted[traffic][kind]++;
      if (actual_addr[slot] == actual) stat_correct[traffic][kind]++;
      if (expected[slot].from_context) begin
        stat_context[traffic][kind]++;
        if (actual_addr[slot] == actual) stat_context_correct[traffic][kind]++;
      end
    end
  endtask

  // Presents the next loads of the loop in slot order. Rename takes a prefix
  // of them, and the rest are looked up again.
  task automatic next_group();
    int position = loop_position;
    int taken = 0;
    int wanted;
    bit stop = 1'b0;
    bit [3:0] banks_seen = '0;
    int slot_order[$];
    foreach (group_valid[slot]) group_valid[slot] = 1'b0;
    if (loop_order.size() == 0 || chance(stall_percent)) return;
    // the group accepted this cycle takes its entries before this one is accepted
    if (pending_total() >= pending_limit || lq_free.size() < 2 * SLOTS) return;

    // loads in random slots, in program order
    wanted = full_groups ? SLOTS : 1 + rand_below(SLOTS);
    for (int slot = 0; slot < SLOTS; slot++) slot_order.push_back(slot);
    while (slot_order.size() > wanted) slot_order.delete(rand_below(slot_order.size()));
    foreach (slot_order[order]) begin
      int slot = slot_order[order];
      int index = loop_order[position];
      group_valid[slot] = 1'b1;
      group_stream[slot] = index;
      lookup_in[slot] = 1'b1;
      lookup_pc_in[slot] = stream[index].pc;
      if (banks_seen[stream[index].pc[3:2]]) lookup_bank_conflicts++;
      banks_seen[stream[index].pc[3:2]] = 1'b1;
      if (chance(8)) stop = 1'b1;
      group_accept[slot] = !stop;
      if (!stop) taken++;
      position = (position + 1) % loop_order.size();
    end
    loop_position = (loop_position + taken) % loop_order.size();
  endtask

  // One training a cycle, in program order within each load.
  task automatic next_training();
    int ready[$];
    int choice;
    pending_t head;
    if (retrain.size() != 0 && retrain[0].ready <= cycle) begin
      retrain_t again = retrain.pop_front();
      train_in.valid = 1'b1;
      train_in.pc = stream[again.stream].pc;
      train_in.addr = again.addr;
      train_in.lq = again.lq;
      lq_free.push_back(again.lq);
      trainings++;
      repeated_trainings++;
      return;
    end
    for (int index = 0; index < stream_count; index++) begin
      if (pending[index].size() == 0) continue;
      if (train_every_cycle != 0 || pending[index][0].ready <= cycle) ready.push_back(index);
    end
    if (ready.size() == 0) return;

    // prefer a load whose bank a lookup of this cycle uses
    choice = ready[rand_below(ready.size())];
    if (same_bank_groups != 0) begin
      foreach (ready[position]) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (lookup_in[slot] && lookup_pc_in[slot][3:2] == stream[ready[position]].pc[3:2])
            choice = ready[position];
        end
      end
    end
    // Out of order now and then, as a load on a predicted base trains before
    // older instances of its pc whose bases still wait.
    if (out_of_order_percent != 0 && pending[choice].size() > 1) begin
      if (chance(out_of_order_percent)) begin
        int position = 1 + rand_below(pending[choice].size() - 1);
        head = pending[choice][position];
        pending[choice].delete(position);
        out_of_order_trainings++;
      end else begin
        head = pending[choice].pop_front();
      end
    end else begin
      head = pending[choice].pop_front();
    end
    train_in.valid = 1'b1;
    train_in.pc = stream[choice].pc;
    train_in.addr = instance_addr(choice, head.number);
    train_in.lq = head.lq;
    trainings++;
    // The simulator evaluates both operands of && when one calls $urandom, so the
    // draw is nested to leave the other phases' random sequence unchanged.
    if (wrong_base_percent != 0) begin
      if (chance(wrong_base_percent)) begin
        retrain.push_back('{choice, train_in.addr, cycle + 2 + rand_below(latency_max), head.lq});
        train_in.addr = train_in.addr ^ (addr_t'(1 + rand_below(255)) << 20);
      end else begin
        lq_free.push_back(head.lq);
      end
    end else begin
      lq_free.push_back(head.lq);
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (lookup_in[slot] && lookup_pc_in[slot][3:2] == train_in.pc[3:2]) begin
        train_bank_conflicts++;
        break;
      end
    end
  endtask

  task automatic run_streams(int cycles, int flush_permille);
    lap_prediction_t expected[SLOTS];
    for (int step = 0; step < cycles; step++) begin
      int previous_stream[SLOTS];
      bit previous_taken [SLOTS];
      int position;
      int kill_position;
      bit flushed;
      bit killed;
      bit checkpointed;
      int taken_id;
      bit any_taken;
      idle_inputs();
      flush_in = rand_below(1000) < flush_permille;
      kill_in = !flush_in && live_checkpoint.size() != 0 && rand_below(1000) < kill_permille;
      kill_position = kill_in ? rand_below(live_checkpoint.size()) : 0;
      if (kill_in) kill_checkpoint_in = live_checkpoint[kill_position].id;

      // last cycle's group is accepted now, and ignored in a flush or kill cycle
      any_taken = 1'b0;
      for (int slot = 0, field = 0; slot < SLOTS; slot++) begin
        accept_in[slot] = group_valid[slot] && group_accept[slot];
        if (accept_in[slot]) accept_lq_in[slot] = lq_free[field++];
        previous_stream[slot] = group_stream[slot];
        previous_taken[slot] = accept_in[slot] && !flush_in && !kill_in;
        any_taken = any_taken || previous_taken[slot];
      end
      if (flush_in) begin
        flushes++;
        foreach (accept_in[slot]) if (accept_in[slot]) flush_accepts++;
      end

      // the group ends at a branch, which takes a free checkpoint
      if (any_taken && chance(checkpoint_percent) && free_checkpoint_id() != NONE) begin
        checkpoint_in = 1'b1;
        checkpoint_id_in = free_checkpoint_id();
      end

      // a resolved branch frees the oldest checkpoint
      if (!kill_in && live_checkpoint.size() != 0 && chance(20)) void'(live_checkpoint.pop_front());

      // a group looked up in a flush cycle is never accepted, and the decode
      // buffer is empty in a kill cycle
      position = loop_position;
      if (!kill_in) next_group();
      if (flush_in) begin
        foreach (group_valid[slot]) group_valid[slot] = 1'b0;
        loop_position = position;
      end
      // run_cycle returns with the inputs idle, so the recovery is kept here
      flushed = flush_in;
      killed = kill_in;
      checkpointed = checkpoint_in;
      taken_id = checkpoint_id_in;
      next_training();
      run_cycle(expected);
      accept_group(previous_stream, previous_taken, expected);
      if (flushed) drop_pending();
      if (killed) kill_to(kill_position);
      if (checkpointed) take_checkpoint(taken_id, position);
    end
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED TESTS
  // ---------------------------------------------------------------------------
  task automatic train_once(bit [63:0] pc, addr_t addr, int lq = LQ_UNTRACKED);
    lap_prediction_t expected[SLOTS];
    idle_inputs();
    train_in.valid = 1'b1;
    train_in.pc = pc;
    train_in.addr = addr;
    train_in.lq = lq;
    run_cycle(expected);
  endtask

  // Load-queue entry of the next directed accept.
  function automatic int next_directed_lq();
    int entry = directed_lq;
    directed_lq = (directed_lq + 1) % LQ_UNTRACKED;
    return entry;
  endfunction

  task automatic idle_cycles(int cycles);
    lap_prediction_t expected[SLOTS];
    repeat (cycles) begin
      idle_inputs();
      run_cycle(expected);
    end
  endtask

  // Looks up one pc in slot 0 without accepting it and checks the prediction.
  task automatic expect_prediction(bit [63:0] pc, bit valid, addr_t addr, string what);
    lap_prediction_t expected[SLOTS];
    idle_inputs();
    lookup_in[0] = 1'b1;
    lookup_pc_in[0] = pc;
    run_cycle(expected);
    checks++;
    if (predict_valid[0] !== valid || (valid && predict_addr[ADDR_W-1:0] !== addr)) begin
      report_error($sformatf(
                   "%s: predict %b %h, expected %b %h",
                   what,
                   predict_valid[0],
                   predict_addr[ADDR_W-1:0],
                   valid,
                   addr
                   ));
    end
    idle_inputs();
    run_cycle(expected);
  endtask

  // A stride is learned after four trainings and predicts last plus stride.
  task automatic test_stride_learn();
    bit [63:0] pc = 64'h8000_1234 & ~64'h3;
    addr_t base = 40'h00_8000_1000;
    lap_prediction_t expected[SLOTS];
    apply_reset(2);

    // lookup and training in the first cycle after reset
    idle_inputs();
    lookup_in[0] = 1'b1;
    lookup_pc_in[0] = pc + 64'h4;
    train_in.valid = 1'b1;
    train_in.pc = pc;
    train_in.addr = base;
    run_cycle(expected);
    checks++;
    if (predict_valid[0] !== 1'b0) report_error("prediction for the first lookup after reset");
    for (int number = 1; number < 4; number++) begin
      train_once(pc, base + addr_t'(24 * number));
      if (number == 2) begin
        idle_cycles(2);
        expect_prediction(pc, 1'b0, '0, "stride confidence 1");
      end
    end
    idle_cycles(2);
    expect_prediction(pc, 1'b1, base + addr_t'(24 * 4), "stride confidence 2");
    close_test("stride_learn");
  endtask

  // An irregular repeating pattern is learned by the context component.
  task automatic test_context_learn();
    bit [63:0] pc = 64'h8000_5678 & ~64'h3;
    addr_t pattern[7];
    foreach (pattern[position]) pattern[position] = random_addr();
    apply_reset(2);
    for (int number = 0; number < 7 * 6; number++) begin
      train_once(pc, pattern[number%7]);
    end
    idle_cycles(2);
    expect_prediction(pc, 1'b1, pattern[0], "context after six rounds");
    train_once(pc, pattern[0]);
    idle_cycles(2);
    expect_prediction(pc, 1'b1, pattern[1], "context after one more");
    close_test("context_learn");
  endtask

  // Instances in flight get their own addresses from a record. The last one
  // never trains, so the record counts it until a flush.
  task automatic test_in_flight();
    lap_prediction_t expected[SLOTS];
    bit [63:0] pc = 64'h8000_4444;
    addr_t base = 40'h00_b000_0000;
    int entry[4];
    apply_reset(2);
    for (int number = 0; number < 4; number++) train_once(pc, base + addr_t'(8 * number));
    idle_cycles(2);

    for (int number = 0; number < 5; number++) begin
      idle_inputs();
      lookup_in[0] = (number < 4);
      lookup_pc_in[0] = pc;
      accept_in[0] = (number > 0);
      if (number > 0) begin
        entry[number-1] = next_directed_lq();
        accept_lq_in[0] = entry[number-1];
      end
      run_cycle(expected);
      if (number > 0) begin
        checks++;
        if (!actual_valid[0] || actual_addr[0] !== base + addr_t'(8 * (3 + number)))
          report_error(
              $sformatf(
              "instance %0d in flight: predict %b %h", number, actual_valid[0], actual_addr[0]));
      end
    end

    for (int number = 4; number < 7; number++)
      train_once(pc, base + addr_t'(8 * number), entry[number-4]);
    idle_cycles(2);
    expect_prediction(pc, 1'b1, base + addr_t'(8 * 8), "record counts an untrained instance");

    idle_inputs();
    flush_in = 1'b1;
    run_cycle(expected);
    expect_prediction(pc, 1'b1, base + addr_t'(8 * 7), "entry after the flush");
    train_once(pc, base + addr_t'(8 * 7), entry[3]);
    idle_cycles(2);
    expect_prediction(pc, 1'b1, base + addr_t'(8 * 8), "entry after the instance trains");
    close_test("in_flight");
  endtask

  // A table walked repeatedly: both components agree inside a run, and the
  // chooser picks the context address at the wrap.
  task automatic test_chooser();
    bit [63:0] pc = 64'h8000_9ab8;
    addr_t base = 40'h00_a000_0100;
    int run = 6;
    apply_reset(2);
    for (int number = 0; number < run * 8; number++) begin
      train_once(pc, base + addr_t'(8 * (number % run)));
    end
    idle_cycles(2);
    expect_prediction(pc, 1'b1, base, "wrap predicted by the context component");
    for (int number = 0; number < 3; number++) train_once(pc, base + addr_t'(8 * number));
    idle_cycles(2);
    expect_prediction(pc, 1'b1, base + addr_t'(24), "inside the run");
    close_test("chooser");
  endtask

  // Trainings every cycle to the bank that lookups also use every cycle. The
  // lookup of the trained load shares the training's read.
  task automatic test_train_bank_every_cycle();
    lap_prediction_t expected[SLOTS];
    bit [63:0] trained_pc = 64'h8000_2340;
    bit [63:0] other_pc = 64'h8003_5670;
    addr_t base = 40'h00_9000_0000;
    int count = 60;
    apply_reset(2);
    for (int number = 0; number < count; number++) begin
      idle_inputs();
      train_in.valid = 1'b1;
      train_in.pc = trained_pc;
      train_in.addr = base + addr_t'(16 * number);
      lookup_in[0] = 1'b1;
      lookup_pc_in[0] = other_pc;
      lookup_in[1] = 1'b1;
      lookup_pc_in[1] = trained_pc;
      run_cycle(expected);
      if (predict_valid[0])
        report_error("lookup granted another index of a bank that a training reads");
    end
    idle_cycles(2);
    expect_prediction(trained_pc, 1'b1, base + addr_t'(16 * count), "every training kept");
    close_test("train_bank_every_cycle");
  endtask

  // Looks up count instances of one load in one group, accepts them in the next
  // cycle with an optional checkpoint and checks their addresses.
  task automatic accept_instances(bit [63:0] pc, int count, int checkpoint, bit check, addr_t first,
                                  addr_t stride, string what);
    lap_prediction_t expected[SLOTS];
    accepted_lq.delete();
    idle_inputs();
    for (int slot = 0; slot < count; slot++) begin
      lookup_in[slot] = 1'b1;
      lookup_pc_in[slot] = pc;
    end
    run_cycle(expected);
    idle_inputs();
    for (int slot = 0; slot < count; slot++) begin
      accept_in[slot] = 1'b1;
      accept_lq_in[slot] = next_directed_lq();
      accepted_lq.push_back(accept_lq_in[slot]);
    end
    checkpoint_in = (checkpoint >= 0);
    checkpoint_id_in = (checkpoint >= 0) ? checkpoint : 0;
    run_cycle(expected);
    for (int slot = 0; check && slot < count; slot++) begin
      checks++;
      if (!actual_valid[slot] || actual_addr[slot] !== first + addr_t'(slot) * stride)
        report_error($sformatf(
                     "%s, slot %0d: predict %b %h, expected %h",
                     what,
                     slot,
                     actual_valid[slot],
                     actual_addr[slot],
                     first + addr_t'(slot) * stride
                     ));
    end
  endtask

  task automatic flush_cycle();
    lap_prediction_t expected[SLOTS];
    idle_inputs();
    flush_in = 1'b1;
    run_cycle(expected);
  endtask

  task automatic kill_checkpoint_now(int checkpoint);
    lap_prediction_t expected[SLOTS];
    idle_inputs();
    kill_in = 1'b1;
    kill_checkpoint_in = checkpoint;
    run_cycle(expected);
  endtask

  // Six instances in flight. The first trains on a wrong base and again after
  // its reissue, which moves last back onto its stride. The wrong training
  // breaks the stride, which three in-order trainings learn again, and the
  // two youngest stay counted, so the next lookup is three strides past the
  // last trained address.
  task automatic test_repeat_training();
    bit [63:0] pc = 64'h8000_3338;
    addr_t base = 40'h00_a800_0000;
    addr_t stride = 40'd8;
    int entry[6];
    apply_reset(2);
    for (int number = 0; number < 4; number++) train_once(pc, base + addr_t'(number) * stride);
    idle_cycles(2);
    accept_instances(pc, 4, -1, 1'b1, base + 4 * stride, stride, "first group in flight");
    foreach (accepted_lq[position]) entry[position] = accepted_lq[position];
    accept_instances(pc, 2, -1, 1'b1, base + 8 * stride, stride, "second group in flight");
    foreach (accepted_lq[position]) entry[4+position] = accepted_lq[position];

    train_once(pc, base + 40'h00_0123_0000, entry[0]);
    train_once(pc, base + 4 * stride, entry[0]);
    for (int number = 5; number < 8; number++)
      train_once(pc, base + addr_t'(number) * stride, entry[number-4]);
    idle_cycles(2);
    expect_prediction(pc, 1'b1, base + 10 * stride, "two instances still in flight");

    for (int number = 8; number < 10; number++)
      train_once(pc, base + addr_t'(number) * stride, entry[number-4]);
    idle_cycles(2);
    expect_prediction(pc, 1'b1, base + 10 * stride, "every instance trained");
    close_test("repeat_training");
  endtask

  // Five instances in flight train youngest first. Each out-of-order training
  // moves last to its own instance and keeps the stride confidence, so every
  // lookup in between is right.
  task automatic test_out_of_order();
    bit [63:0] pc = 64'h8000_5550;
    addr_t base = 40'h00_a900_0000;
    addr_t stride = 40'd24;
    int entry[5];
    int order[5] = '{4, 2, 3, 0, 1};
    apply_reset(2);
    for (int number = 0; number < 4; number++) train_once(pc, base + addr_t'(number) * stride);
    idle_cycles(2);
    accept_instances(pc, 4, -1, 1'b1, base + 4 * stride, stride, "group in flight");
    foreach (accepted_lq[position]) entry[position] = accepted_lq[position];
    accept_instances(pc, 1, -1, 1'b1, base + 8 * stride, stride, "one more in flight");
    entry[4] = accepted_lq[0];
    foreach (order[position]) begin
      train_once(pc, base + addr_t'(4 + order[position]) * stride, entry[order[position]]);
      idle_cycles(2);
      expect_prediction(pc, 1'b1, base + 9 * stride,
                        $sformatf("after instance %0d trained", order[position]));
    end
    accept_instances(pc, 2, -1, 1'b1, base + 9 * stride, stride, "next group");
    close_test("out_of_order");
  endtask

  // A kill drops instances, two of which have trained. The record gives no
  // stride address until an instance accepted after the kill trains, also
  // when an older surviving instance trains first.
  task automatic test_kill_trained();
    bit [63:0] pc = 64'h8000_6d60;
    addr_t base = 40'h00_aa00_0000;
    addr_t stride = 40'd16;
    int entry[4];
    apply_reset(2);
    for (int number = 0; number < 4; number++) train_once(pc, base + addr_t'(number) * stride);
    idle_cycles(2);
    accept_instances(pc, 2, 4, 1'b1, base + 4 * stride, stride, "group before checkpoint 4");
    foreach (accepted_lq[position]) entry[position] = accepted_lq[position];
    accept_instances(pc, 2, -1, 1'b1, base + 6 * stride, stride, "group after checkpoint 4");
    foreach (accepted_lq[position]) entry[2+position] = accepted_lq[position];
    train_once(pc, base + 6 * stride, entry[2]);
    train_once(pc, base + 7 * stride, entry[3]);
    idle_cycles(2);
    kill_checkpoint_now(4);
    expect_prediction(pc, 1'b0, '0, "trained instances killed");
    train_once(pc, base + 4 * stride, entry[0]);
    idle_cycles(2);
    expect_prediction(pc, 1'b0, '0, "older instance trained");
    accept_instances(pc, 1, -1, 1'b0, '0, '0, "");
    expect_no_prediction(0, "instance after the kill");
    train_once(pc, base + 6 * stride, accepted_lq[0]);
    idle_cycles(2);
    expect_prediction(pc, 1'b1, base + 7 * stride, "instance after the kill trained");
    close_test("kill_trained");
  endtask

  task automatic expect_no_prediction(int slot, string what);
    checks++;
    if (actual_valid[slot]) report_error($sformatf("%s: predict %h", what, actual_addr[slot]));
  endtask

  // Two nested checkpoints. Killing the younger and then the older returns the
  // load's count to each copy, and each kill holds the record until an
  // instance accepted after it trains. A load first seen after the older
  // checkpoint loses its record, which it took over from an idle load. A
  // training between the kills is kept. Two idle loads are made first, so
  // that the late load reuses one.
  task automatic test_nested_kill();
    bit [63:0] pc = 64'h8000_6660;
    bit [63:0] late_pc = 64'h8001_7774;
    bit [63:0] idle_pc[2] = '{64'h8002_8888, 64'h8003_999c};
    addr_t base = 40'h00_c000_0000;
    addr_t late_base = 40'h00_d000_0000;
    addr_t stride = 40'd16;
    int first_entry;
    int entry[4];
    apply_reset(2);
    for (int number = 0; number < 4; number++) begin
      train_once(pc, base + addr_t'(number) * stride);
      train_once(late_pc, late_base + addr_t'(8 * number));
    end
    foreach (idle_pc[load]) begin
      accept_instances(idle_pc[load], 3, -1, 1'b0, '0, '0, "");
      for (int number = 0; number < 3; number++)
        train_once(idle_pc[load], 40'h00_e000_0000, accepted_lq[number]);
    end
    idle_cycles(2);

    accept_instances(pc, 2, 3, 1'b1, base + 4 * stride, stride, "group before checkpoint 3");
    first_entry = accepted_lq[0];
    accept_instances(pc, 3, 7, 1'b1, base + 6 * stride, stride, "group before checkpoint 7");
    accept_instances(late_pc, 4, -1, 1'b1, late_base + 32, 40'd8, "other load after checkpoint 7");
    accept_instances(pc, 2, -1, 1'b1, base + 9 * stride, stride, "group after checkpoint 7");
    kill_checkpoint_now(7);
    accept_instances(pc, 1, -1, 1'b0, '0, '0, "");
    expect_no_prediction(0, "after the kill of checkpoint 7");
    kill_checkpoint_now(3);
    accept_instances(late_pc, 1, -1, 1'b1, late_base + 32, 40'd8, "other load after the kills");
    accept_instances(pc, 2, 5, 1'b0, '0, '0, "");
    foreach (accepted_lq[position]) entry[position] = accepted_lq[position];
    expect_no_prediction(0, "after the kill of checkpoint 3");
    train_once(pc, base + 4 * stride, first_entry);
    idle_cycles(2);
    expect_prediction(pc, 1'b0, '0, "older instance trained");
    train_once(pc, base + 6 * stride, entry[0]);
    idle_cycles(2);
    accept_instances(pc, 1, -1, 1'b1, base + 8 * stride, stride, "after an instance past the kill");
    kill_checkpoint_now(5);
    train_once(pc, base + 7 * stride, entry[1]);
    accept_instances(pc, 4, -1, 1'b0, '0, '0, "");
    foreach (accepted_lq[position]) entry[position] = accepted_lq[position];
    expect_no_prediction(3, "after the kill of checkpoint 5");
    train_once(pc, base + 8 * stride, entry[0]);
    idle_cycles(2);
    expect_prediction(pc, 1'b1, base + 12 * stride, "three instances in flight after the kills");
    close_test("nested_kill");
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM PHASES
  // ---------------------------------------------------------------------------
  task automatic build_mix(int loads);
    int first_kind = rand_below(STREAM_TYPES);
    clear_streams();
    for (int load = 0; load < loads; load++) begin
      int kind = (first_kind + load) % STREAM_TYPES;
      int index = add_stream(kind, NONE, NONE);
      loop_order.push_back(index);
      if (kind == ALIASED) loop_order.push_back(add_stream(ALIASED, NONE, index));
    end
    loop_order.shuffle();
  endtask

  task automatic build_conflicts();
    int bank = rand_below(4);
    clear_streams();
    for (int load = 0; load < 8; load++) begin
      int kind = (load < 4) ? CONSTANT : (load < 6) ? IRREGULAR : MULTI_STRIDE;
      loop_order.push_back(add_stream(kind, (load % 3 == 2) ? (bank + 1) % 4 : bank, NONE));
    end
    loop_order.shuffle();
  endtask

  // A loop of one or two strided loads, so groups repeat a load.
  task automatic build_tight();
    clear_streams();
    loop_order.push_back(add_stream(CONSTANT, NONE, NONE));
    if (chance(50)) loop_order.push_back(add_stream(CONSTANT, NONE, NONE));
  endtask

  // Light phases present about one load in three cycles, as a program would
  // with one load port. Saturated phases train in nearly every cycle.
  task automatic test_random(int cycles);
    int phase_cycles = cycles / 10;
    apply_reset(2);
    for (int phase = 0; phase < 10; phase++) begin
      train_every_cycle = 0;
      same_bank_groups = 0;
      full_groups = 0;
      latency_max = 12;
      stall_percent = 80;
      pending_limit = 12;
      traffic = 0;
      checkpoint_percent = 30;
      kill_permille = (phase == 3 || phase == 9) ? 5 : 1;
      wrong_base_percent = 0;
      out_of_order_percent = 0;
      count_stats = 1'b1;
      case (phase)
        0, 4: build_mix(8);
        1, 5: begin
          build_conflicts();
          same_bank_groups = 1;
          full_groups = 1;
          stall_percent = 10;
          pending_limit = 16;
          traffic = 1;
        end
        2, 6: begin
          build_mix(6);
          train_every_cycle = 1;
          same_bank_groups = 1;
          stall_percent = 30;
          pending_limit = 48;
          traffic = 1;
        end
        8, 9: begin
          build_tight();
          train_every_cycle = 1;
          full_groups = 1;
          stall_percent = 5;
          pending_limit = 48;
          traffic = 2;
        end
        default: begin
          build_mix(14);
          latency_max = 40;
          stall_percent = 10;
          pending_limit = 32;
          traffic = 1;
        end
      endcase
      // The last phase's loads leave without training, so a flush clears
      // their in-flight records as a real machine's trainings would.
      if (phase == 5) apply_reset(1);
      else flush_cycle();
      run_streams(phase_cycles, (phase == 3 || phase == 4) ? 20 : 2);
    end
    close_test($sformatf("random_%0d", cycles));
  endtask

  // Trainings on a wrong base followed by the instance's repeated training,
  // and younger instances that train first, with saturated and tight-loop
  // traffic. Left out of the accuracy figures.
  task automatic test_random_repeat(int cycles);
    int phase_cycles = cycles / 4;
    apply_reset(2);
    for (int phase = 0; phase < 4; phase++) begin
      same_bank_groups = 0;
      full_groups = 1;
      latency_max = 12;
      stall_percent = 10;
      pending_limit = 48;
      traffic = 1;
      checkpoint_percent = 30;
      kill_permille = 2;
      wrong_base_percent = 10;
      out_of_order_percent = 10;
      count_stats = 1'b0;
      train_every_cycle = 1;
      if (phase % 2 == 0) begin
        build_tight();
      end else begin
        build_mix(6);
        same_bank_groups = 1;
        stall_percent = 30;
      end
      flush_cycle();
      run_streams(phase_cycles, 2);
    end
    wrong_base_percent = 0;
    out_of_order_percent = 0;
    count_stats = 1'b1;
    close_test($sformatf("random_repeat_%0d", cycles));
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    int cycles;
    string level_name[3] = '{"light", "saturated", "tight"};
    string names[STREAM_TYPES] = '{
        "constant",
        "multi-stride",
        "irregular",
        "aliased",
        "random",
        "wrapping"
    };
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = -2;
    void'($urandom(seed));
    model = new();
    rst_n = 1'b0;
    clear_streams();
    idle_inputs();
    drive_pins();

    test_stride_learn();
    test_context_learn();
    test_chooser();
    test_in_flight();
    test_train_bank_every_cycle();
    test_nested_kill();
    test_repeat_training();
    test_out_of_order();
    test_kill_trained();
    test_random(cycles);
    test_random_repeat(cycles / 4);

    $display(
        "lap seed %0d: %0d cycles, %0d checks, %0d trainings (%0d on a looked-up bank), %0d lookups on a bank already in the group, %0d flushes (%0d accepts in them), %0d resets",
        seed, cycle, checks, trainings, train_bank_conflicts, lookup_bank_conflicts, flushes,
        flush_accepts, resets);
    $display(
        "  records: %0d allocated (%0d over an idle record), %0d refused, %0d held by a kill; %0d checkpoints, %0d kills (%0d nested, %0d records dropped); %0d repeated and %0d out-of-order trainings, %0d trainings off the stride order",
        model.records_allocated, model.records_reused, model.allocations_refused, model.holds,
        checkpoints_taken, model.kills, nested_kills, model.stale_drops, repeated_trainings,
        out_of_order_trainings, model.unordered);
    for (int level = 0; level < 3; level++) begin
      $display("  %-9s instances behind an earlier one of their load in the group %0d",
               level_name[level], stat_repeated[level]);
      for (int kind = 0; kind < STREAM_TYPES; kind++) begin
        $display(
            "  %-9s %-12s instances %6d  coverage %5.1f%%  accuracy %5.1f%%  by context %5.1f%%",
            level_name[level], names[kind], stat_instances[level][kind], percent(
            stat_predicted[level][kind], stat_instances[level][kind]), percent(
            stat_correct[level][kind], stat_predicted[level][kind]), percent(
            stat_context[level][kind], stat_predicted[level][kind]));
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
