package ooe_lap_model_pkg;

  localparam int SLOTS = 4;
  localparam int ENTRIES = 1024;
  localparam int CONTEXT_SLOTS = 1024;
  localparam int RECORDS = 8;
  localparam int CHECKPOINTS = 12;
  localparam int COUNT_W = 7;
  localparam int ADDR_W = 40;
  localparam int STRIDE_W = 16;
  localparam int LQ_ENTRIES = 48;
  localparam int NONE = -1;

  typedef bit [ADDR_W-1:0] addr_t;
  typedef bit [STRIDE_W-1:0] stride_t;

  typedef struct {
    bit       valid;
    bit [7:0] tag;
    addr_t    last;
    stride_t  stride;
    bit [1:0] stride_conf;
    bit [9:0] history;
    bit       ctx_valid;
    addr_t    ctx_addr;
    bit [1:0] ctx_conf;
    bit [1:0] chooser;
  } lap_entry_t;

  typedef bit [COUNT_W-1:0] count_t;

  typedef struct {
    bit        valid;
    bit [17:0] key;
    count_t    accepted;
    count_t    pending;         // accepted after the trained instance
    stride_t   stride;
    bit        stride_known;
    count_t    trained;         // number of the instance in the entry's last
    bit        hold;            // no stride address until an instance after the kill trains
    count_t    resume;          // number of the first instance after the kill
  } lap_record_t;

  // the record and number of the instance in one load-queue entry
  typedef struct {
    bit     counted;
    int     record;
    count_t number;
  } lap_instance_t;

  // one slot of the lookup register, read in the lookup cycle
  typedef struct {
    bit         valid;
    bit [63:0]  pc;
    bit         granted;
    bit         hit;
    int         same_before;  // earlier slots of the group with the same key
    lap_entry_t entry;
  } lap_lookup_t;

  typedef struct {
    bit        valid;
    bit [63:0] pc;
    addr_t     addr;
    int        lq;  // load-queue entry of the instance
    // filled in by the model: the instance as read in T0, and the T1 order check
    bit        counted;
    int        record;
    count_t    number;
    bit        ordered;
  } lap_train_t;

  // what the model predicts for one slot, with the reason for the statistics
  typedef struct {
    bit    valid;
    addr_t addr;
    bit    from_context;
    bit    from_record;
    bit    granted_hit;
    bit    allocated;  // accepted and took a record
    bit    lead;  // stride address at full stride confidence
    stride_t stride;
  } lap_prediction_t;

  function automatic addr_t sext(stride_t stride);
    return addr_t'({{(ADDR_W - STRIDE_W) {stride[STRIDE_W-1]}}, stride});
  endfunction

  function automatic bit [9:0] fold(addr_t addr);
    return addr[11:2] ^ addr[21:12] ^ addr[31:22] ^ {2'b00, addr[39:32]};
  endfunction

  function automatic bit [9:0] context_slot(bit [9:0] history, bit [63:0] pc);
    return history ^ pc[11:2];
  endfunction

  // stride times a signed multiple, modulo 2^40
  function automatic addr_t stride_times(stride_t stride, int multiple);
    return sext(stride) * addr_t'(multiple);
  endfunction

  function automatic bit [1:0] up(bit [1:0] count);
    return (count == 2'd3) ? count : count + 2'd1;
  endfunction

  function automatic bit [1:0] down(bit [1:0] count);
    return (count == 2'd0) ? count : count - 2'd1;
  endfunction

  class ooe_lap_model;

    lap_entry_t entry_table[ENTRIES];
    bit context_valid[CONTEXT_SLOTS];
    addr_t context_addr[CONTEXT_SLOTS];
    lap_record_t record[RECORDS];
    lap_instance_t instance_table[LQ_ENTRIES];
    count_t checkpoint_accepted[CHECKPOINTS][RECORDS];
    bit checkpoint_stale[CHECKPOINTS][RECORDS];
    lap_lookup_t lookup_reg[SLOTS];
    lap_train_t train_t1;
    lap_train_t train_t2;

    // counters for the report
    int trainings_applied;
    int records_allocated;
    int records_reused;  // allocated over an idle record
    int allocations_refused;  // no free record
    int unordered;  // trainings not right after the last trained instance
    int holds;  // records held by a kill
    int kills;
    int stale_drops;  // records dropped by a kill
    int nested_kills;  // kills of a checkpoint with a younger live one

    function new();
      reset();
      foreach (entry_table[index]) begin
        entry_table[index].tag = '0;
        entry_table[index].last = '0;
        entry_table[index].stride = '0;
        entry_table[index].stride_conf = '0;
        entry_table[index].history = '0;
        entry_table[index].ctx_valid = 1'b0;
        entry_table[index].ctx_addr = '0;
        entry_table[index].ctx_conf = '0;
        entry_table[index].chooser = '0;
      end
      foreach (context_addr[index]) context_addr[index] = '0;
    endfunction

    function void reset();
      foreach (entry_table[index]) entry_table[index].valid = 1'b0;
      foreach (context_valid[index]) context_valid[index] = 1'b0;
      foreach (record[index]) begin
        record[index].valid = 1'b0;
        record[index].accepted = '0;
        record[index].pending = '0;
        record[index].stride_known = 1'b0;
        record[index].hold = 1'b0;
        record[index].resume = '0;
      end
      foreach (instance_table[index]) instance_table[index].counted = 1'b0;
      foreach (checkpoint_stale[id, index]) checkpoint_stale[id][index] = 1'b1;
      foreach (lookup_reg[index]) lookup_reg[index].valid = 1'b0;
      train_t1.valid = 1'b0;
      train_t2.valid = 1'b0;
    endfunction

    function int record_match(bit [63:0] pc);
      for (int index = 0; index < RECORDS; index++) begin
        if (record[index].valid && record[index].key == pc[19:2]) return index;
      end
      return NONE;
    endfunction

    // Applies one training at once and returns whether it followed the stride.
    // A training that is not the instance right after the last trained one
    // moves last and keeps the confidences and the chooser.
    function bit apply_training(lap_train_t train);
      int index = int'(train.pc[11:2]);
      lap_entry_t old_entry = entry_table[index];
      lap_entry_t new_entry = old_entry;
      bit hit = old_entry.valid && old_entry.tag == train.pc[19:12];
      bit stride_right;
      bit context_right;
      addr_t difference;
      bit [9:0] slot;
      trainings_applied++;

      if (!hit) begin
        new_entry.tag = train.pc[19:12];
        new_entry.last = train.addr;
        new_entry.stride = '0;
        new_entry.stride_conf = '0;
        new_entry.history = fold(train.addr);
        slot = context_slot(new_entry.history, train.pc);
        new_entry.ctx_valid = context_valid[slot];
        new_entry.ctx_addr = context_valid[slot] ? context_addr[slot] : '0;
        new_entry.ctx_conf = '0;
        new_entry.chooser = 2'd1;
        new_entry.valid = 1'b1;
        entry_table[index] = new_entry;
        return 1'b0;
      end

      stride_right = (train.addr == old_entry.last + sext(old_entry.stride));
      context_right = old_entry.ctx_valid && old_entry.ctx_addr == train.addr;
      if (!train.ordered) unordered++;

      // the old history slot is written before the new one is read
      slot = context_slot(old_entry.history, train.pc);
      context_valid[slot] = 1'b1;
      context_addr[slot] = train.addr;

      new_entry.last = train.addr;
      difference = train.addr - old_entry.last;
      if (!train.ordered) new_entry.stride = old_entry.stride;
      else if (stride_right) new_entry.stride = old_entry.stride;
      else if (difference[ADDR_W-1:STRIDE_W-1] == '0 || difference[ADDR_W-1:STRIDE_W-1] == '1)
        new_entry.stride = difference[STRIDE_W-1:0];
      else new_entry.stride = '0;
      if (!train.ordered) new_entry.stride_conf = old_entry.stride_conf;
      else new_entry.stride_conf = stride_right ? up(old_entry.stride_conf) : 2'd0;
      new_entry.history = {old_entry.history[7:0], 2'b00} ^ fold(train.addr);
      slot = context_slot(new_entry.history, train.pc);
      new_entry.ctx_valid = context_valid[slot];
      new_entry.ctx_addr = context_valid[slot] ? context_addr[slot] : '0;
      if (!context_valid[slot]) new_entry.ctx_conf = 2'd0;
      else if (!train.ordered) new_entry.ctx_conf = old_entry.ctx_conf;
      else if (context_right) new_entry.ctx_conf = up(old_entry.ctx_conf);
      else new_entry.ctx_conf = 2'd0;
      if (!train.ordered) new_entry.chooser = old_entry.chooser;
      else if (context_right && !stride_right) new_entry.chooser = up(old_entry.chooser);
      else if (stride_right && !context_right) new_entry.chooser = down(old_entry.chooser);
      new_entry.valid = 1'b1;
      entry_table[index] = new_entry;
      return stride_right;
    endfunction

    // One clock. Predictions are those of the predict cycle, from the lookup
    // register and the records as they stand at the start of the cycle.
    function void step(input bit lookup_valid[SLOTS], input bit [63:0] lookup_pc[SLOTS],
                       input bit lookup_accept[SLOTS], input int accept_lq[SLOTS],
                       input lap_train_t train,
                       input bit checkpoint_valid, input int checkpoint_id, input bit kill_valid,
                       input int kill_checkpoint, input bit flush_valid,
                       output lap_prediction_t prediction[SLOTS]);
      int matched[SLOTS];
      addr_t stride_addr[SLOTS];
      bit accept[SLOTS];
      bit counted[SLOTS];
      int owner[SLOTS];
      count_t number[SLOTS];
      count_t previous;
      lap_record_t next_record[RECORDS];
      bit allocated[RECORDS];
      int added[RECORDS];
      bit looked_up[RECORDS];
      bit [3:0] bank_taken;
      bit [7:0] bank_index[4];
      bit kill_restore = kill_valid && !flush_valid;

      // TRAINED INSTANCE, read in T0 and checked against the record in T1
      if (train.valid) begin
        lap_instance_t read = instance_table[train.lq];
        train.counted = read.counted && record[read.record].valid &&
            record[read.record].key == train.pc[19:2];
        train.record = read.record;
        train.number = read.number;
      end else begin
        train.counted = 1'b0;
      end
      if (train_t1.valid) begin
        if (train_t2.valid && train_t2.counted && train_t2.record == train_t1.record)
          previous = train_t2.number;
        else previous = record[train_t1.record].trained;
        train_t1.ordered = !train_t1.counted || train_t1.number == count_t'(previous + 1);
      end

      // PREDICT CYCLE
      for (int slot = 0; slot < SLOTS; slot++) begin
        lap_lookup_t lookup = lookup_reg[slot];
        bit stride_ready;
        bit context_ready;
        bit usable;
        prediction[slot] = '{default: '0};
        matched[slot] = lookup.valid ? record_match(lookup.pc) : NONE;
        if (matched[slot] != NONE) begin
          lap_record_t match = record[matched[slot]];
          // the multiple wraps as a 7-bit value
          int multiple = int'(count_t'(match.pending + 1 + lookup.same_before));
          stride_addr[slot] = lookup.entry.last + stride_times(match.stride, multiple);
          usable = match.stride_known && !match.hold;
          prediction[slot].stride = match.stride;
        end else begin
          prediction[slot].stride = lookup.entry.stride;
          stride_addr[slot] = lookup.entry.last +
              stride_times(lookup.entry.stride, 1 + lookup.same_before);
          usable = 1'b1;
        end
        accept[slot] = lookup_accept[slot] && lookup.valid && !flush_valid && !kill_valid;
        counted[slot] = 1'b0;
        owner[slot] = 0;
        number[slot] = count_t'(lookup.same_before);
        if (!lookup.valid) continue;
        prediction[slot].from_record = (matched[slot] != NONE);
        if (!lookup.granted || !lookup.hit) continue;
        stride_ready = lookup.entry.stride_conf >= 2 && usable;
        context_ready = lookup.entry.ctx_valid && lookup.entry.ctx_conf >= 2 &&
            matched[slot] == NONE && lookup.same_before == 0;
        if (context_ready && (lookup.entry.chooser >= 2 || !stride_ready)) begin
          prediction[slot].addr = lookup.entry.ctx_addr;
          prediction[slot].from_context = 1'b1;
        end else begin
          prediction[slot].addr = stride_addr[slot];
          prediction[slot].lead = stride_ready && lookup.entry.stride_conf == 2'd3;
        end
        prediction[slot].valid = stride_ready || context_ready;
        prediction[slot].granted_hit = 1'b1;
      end

      // TRAINING WRITE (T2)
      if (train_t2.valid) void'(apply_training(train_t2));

      // IN-FLIGHT RECORDS
      next_record = record;
      foreach (allocated[index]) begin
        allocated[index] = 1'b0;
        added[index] = 0;
        looked_up[index] = 1'b0;
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (lookup_reg[slot].valid && matched[slot] != NONE) looked_up[matched[slot]] = 1'b1;
      end

      // accepts and the stride seen by a lookup of a matched record
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (matched[slot] == NONE) continue;
        if (lookup_reg[slot].granted && lookup_reg[slot].hit) begin
          next_record[matched[slot]].stride = lookup_reg[slot].entry.stride;
          next_record[matched[slot]].stride_known = 1'b1;
        end
        if (accept[slot]) begin
          next_record[matched[slot]].accepted++;
          added[matched[slot]]++;
          counted[slot] = 1'b1;
          owner[slot] = matched[slot];
          number[slot] = count_t'(record[matched[slot]].accepted + lookup_reg[slot].same_before);
        end
      end

      // the first accepted slot of a key without a record allocates one
      for (int slot = 0; slot < SLOTS; slot++) begin
        int target = NONE;
        if (!accept[slot] || lookup_reg[slot].same_before != 0 || matched[slot] != NONE) continue;
        for (int index = 0; index < RECORDS; index++) begin
          bit idle = !record[index].valid || record[index].pending == 0;
          if (target == NONE && !looked_up[index] && !allocated[index] && idle) target = index;
        end
        if (target == NONE) begin
          allocations_refused++;
          continue;
        end
        if (record[target].valid) records_reused++;
        records_allocated++;
        prediction[slot].allocated = 1'b1;
        allocated[target] = 1'b1;
        next_record[target].valid = 1'b1;
        next_record[target].key = lookup_reg[slot].pc[19:2];
        next_record[target].accepted = '0;
        next_record[target].stride_known = lookup_reg[slot].granted && lookup_reg[slot].hit;
        next_record[target].stride = lookup_reg[slot].entry.stride;
        for (int later = slot; later < SLOTS; later++) begin
          if (!accept[later] || lookup_reg[later].pc[19:2] != lookup_reg[slot].pc[19:2]) continue;
          next_record[target].accepted++;
          added[target]++;
          counted[later] = 1'b1;
          owner[later] = target;
        end
      end

      // pending counts: accepted after the trained instance, none while the
      // trained instance is younger than every accepted one. A kill that drops
      // instances holds the record until an instance after the kill trains.
      for (int index = 0; index < RECORDS; index++) begin
        count_t accepted_next;
        count_t trained_next = record[index].trained;
        count_t distance;
        count_t resume_distance;
        bit drops;
        bit hold;
        bit trains = train_t2.valid && train_t2.counted && train_t2.record == index &&
            record[index].valid && !allocated[index] && record[index].key == train_t2.pc[19:2];
        if (kill_restore) accepted_next = checkpoint_accepted[kill_checkpoint][index];
        else if (allocated[index]) accepted_next = count_t'(added[index]);
        else accepted_next = record[index].accepted + count_t'(added[index]);
        if (trains) trained_next = train_t2.number;
        else if (allocated[index]) trained_next = '1;
        if (!(allocated[index] || kill_restore || added[index] != 0 || trains)) continue;
        distance = accepted_next - trained_next - 1;
        resume_distance = train_t2.number - record[index].resume;
        drops = kill_restore && checkpoint_accepted[kill_checkpoint][index] != record[index].accepted;
        if (allocated[index]) hold = 1'b0;
        else if (drops) hold = 1'b1;
        else hold = record[index].hold && !(trains && !resume_distance[COUNT_W-1]);
        if (drops) next_record[index].resume = checkpoint_accepted[kill_checkpoint][index];
        if (drops && record[index].valid) holds++;
        next_record[index].trained = trained_next;
        next_record[index].hold = hold || distance[COUNT_W-1];
        next_record[index].pending = distance[COUNT_W-1] ? '0 : distance;
      end

      // the stride of the training's key
      if (train_t2.valid) begin
        for (int index = 0; index < RECORDS; index++) begin
          if (next_record[index].key == train_t2.pc[19:2]) begin
            next_record[index].stride = entry_table[int'(train_t2.pc[11:2])].stride;
            next_record[index].stride_known = 1'b1;
          end
        end
      end

      // branch kill
      if (kill_restore) begin
        kills++;
        for (int index = 0; index < RECORDS; index++) begin
          next_record[index].accepted = checkpoint_accepted[kill_checkpoint][index];
          if (checkpoint_stale[kill_checkpoint][index]) begin
            if (record[index].valid) stale_drops++;
            next_record[index].valid = 1'b0;
          end
        end
      end

      // checkpoint copies
      for (int id = 0; id < CHECKPOINTS; id++) begin
        for (int index = 0; index < RECORDS; index++) begin
          if (flush_valid) begin
            checkpoint_stale[id][index] = 1'b1;
          end else if (checkpoint_valid && !kill_valid && id == checkpoint_id) begin
            checkpoint_accepted[id][index] = next_record[index].accepted;
            checkpoint_stale[id][index] = 1'b0;
          end else if (allocated[index]) begin
            checkpoint_stale[id][index] = 1'b1;
          end
        end
      end

      if (flush_valid) begin
        foreach (next_record[index]) next_record[index].valid = 1'b0;
      end
      record = next_record;

      // every renamed load writes its load-queue entry
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (!lookup_accept[slot]) continue;
        instance_table[accept_lq[slot]].counted = counted[slot];
        if (counted[slot]) begin
          instance_table[accept_lq[slot]].record = owner[slot];
          instance_table[accept_lq[slot]].number = number[slot];
        end
      end

      // LOOKUP CYCLE
      bank_taken = '0;
      foreach (bank_index[bank]) bank_index[bank] = '0;
      if (train.valid) begin
        bank_taken[train.pc[3:2]] = 1'b1;
        bank_index[train.pc[3:2]] = train.pc[11:4];
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        bit [1:0] bank = lookup_pc[slot][3:2];
        lookup_reg[slot].valid = lookup_valid[slot] && !flush_valid;
        lookup_reg[slot].pc = lookup_pc[slot];
        lookup_reg[slot].granted = 1'b0;
        lookup_reg[slot].hit = 1'b0;
        lookup_reg[slot].same_before = 0;
        lookup_reg[slot].entry = entry_table[lookup_pc[slot][11:2]];
        for (int earlier = 0; earlier < slot; earlier++) begin
          if (lookup_valid[earlier] && lookup_pc[earlier][19:2] == lookup_pc[slot][19:2])
            lookup_reg[slot].same_before++;
        end
        if (!lookup_reg[slot].valid) continue;
        if (!bank_taken[bank]) begin
          bank_taken[bank] = 1'b1;
          bank_index[bank] = lookup_pc[slot][11:4];
          lookup_reg[slot].granted = 1'b1;
        end else if (bank_index[bank] == lookup_pc[slot][11:4]) begin
          lookup_reg[slot].granted = 1'b1;
        end
        lookup_reg[slot].hit = lookup_reg[slot].granted && lookup_reg[slot].entry.valid &&
            lookup_reg[slot].entry.tag == lookup_pc[slot][19:12];
      end

      // TRAINING READ (T0, T1)
      train_t2 = train_t1;
      train_t1 = train;
    endfunction

  endclass

endpackage
