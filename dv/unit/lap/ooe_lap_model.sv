package ooe_lap_model_pkg;

  localparam int SLOTS = 4;
  localparam int ENTRIES = 1024;
  localparam int CONTEXT_SLOTS = 1024;
  localparam int RECORDS = 16;
  localparam int COUNT_MAX = 63;
  localparam int ADDR_W = 40;
  localparam int STRIDE_W = 16;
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

  typedef struct {
    bit        valid;
    bit [17:0] key;
    int        count;  // accepted instances not yet at the training write
  } lap_record_t;

  // one slot of the lookup register, read in the lookup cycle
  typedef struct {
    bit         valid;
    bit [63:0]  pc;
    bit         granted;
    bit         hit;
    lap_entry_t entry;
  } lap_lookup_t;

  typedef struct {
    bit        valid;
    bit [63:0] pc;
    addr_t     addr;
  } lap_train_t;

  // what the model predicts for one slot, with the reason for the statistics
  typedef struct {
    bit    valid;
    addr_t addr;
    bit    from_context;
    bit    from_record;
    bit    granted_hit;
    bit    uncounted;  // accepted with no record and none free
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
    lap_lookup_t lookup_reg[SLOTS];
    lap_train_t train_t1;
    lap_train_t train_t2;

    // counters for the report
    int trainings_applied;
    int records_allocated;
    int records_freed;
    int accepts_without_record;  // no record matched and none was free
    int accepts_with_training;  // an accept and a training met on one record
    int trainings_without_record;
    int saturated_accepts;
    int most_records;  // largest number of records in use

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
      foreach (record[index]) record[index].valid = 1'b0;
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

    // Whether an accepted slot of this cycle matched the record.
    function bit accepted_record(input bit lookup_accept[SLOTS], input int matched[SLOTS],
                                 input int index);
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (lookup_accept[slot] && lookup_reg[slot].valid && matched[slot] == index) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Applies one training at once and returns whether it followed the stride.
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

      // the old history slot is written before the new one is read
      slot = context_slot(old_entry.history, train.pc);
      context_valid[slot] = 1'b1;
      context_addr[slot] = train.addr;

      new_entry.last = train.addr;
      difference = train.addr - old_entry.last;
      if (stride_right) new_entry.stride = old_entry.stride;
      else if (difference[ADDR_W-1:STRIDE_W-1] == '0 || difference[ADDR_W-1:STRIDE_W-1] == '1)
        new_entry.stride = difference[STRIDE_W-1:0];
      else new_entry.stride = '0;
      new_entry.stride_conf = stride_right ? up(old_entry.stride_conf) : 2'd0;
      new_entry.history = {old_entry.history[7:0], 2'b00} ^ fold(train.addr);
      slot = context_slot(new_entry.history, train.pc);
      new_entry.ctx_valid = context_valid[slot];
      new_entry.ctx_addr = context_valid[slot] ? context_addr[slot] : '0;
      if (!context_valid[slot]) new_entry.ctx_conf = 2'd0;
      else if (context_right) new_entry.ctx_conf = up(old_entry.ctx_conf);
      else new_entry.ctx_conf = 2'd0;
      if (context_right && !stride_right) new_entry.chooser = up(old_entry.chooser);
      else if (stride_right && !context_right) new_entry.chooser = down(old_entry.chooser);
      new_entry.valid = 1'b1;
      entry_table[index] = new_entry;
      return stride_right;
    endfunction

    // One clock. Predictions are those of the predict cycle, from the lookup
    // register and the records as they stand at the start of the cycle.
    function void step(input bit lookup_valid[SLOTS], input bit [63:0] lookup_pc[SLOTS],
                       input bit lookup_accept[SLOTS], input lap_train_t train,
                       input bit flush_valid, output lap_prediction_t prediction[SLOTS]);
      int matched[SLOTS];
      int trained;
      int in_use;
      lap_record_t next_record[RECORDS];
      bit free_record[RECORDS];
      bit [3:0] bank_taken;

      // PREDICT CYCLE
      for (int slot = 0; slot < SLOTS; slot++) begin
        lap_lookup_t lookup = lookup_reg[slot];
        bit stride_ready;
        bit context_ready;
        addr_t stride_addr;
        int steps;
        prediction[slot] = '{default: '0};
        matched[slot] = lookup.valid ? record_match(lookup.pc) : NONE;
        steps = 1 + ((matched[slot] != NONE) ? record[matched[slot]].count : 0);
        stride_addr = lookup.entry.last + addr_t'(steps) * sext(lookup.entry.stride);
        if (!lookup.valid) continue;
        prediction[slot].from_record = (matched[slot] != NONE);
        if (!lookup.granted || !lookup.hit) continue;
        stride_ready = lookup.entry.stride_conf >= 2;
        context_ready = lookup.entry.ctx_valid && lookup.entry.ctx_conf >= 2 &&
            matched[slot] == NONE;
        if (context_ready && (lookup.entry.chooser >= 2 || !stride_ready)) begin
          prediction[slot].addr = lookup.entry.ctx_addr;
          prediction[slot].from_context = 1'b1;
        end else begin
          prediction[slot].addr = stride_addr;
        end
        prediction[slot].valid = stride_ready || context_ready;
        prediction[slot].granted_hit = 1'b1;
      end

      // TRAINING WRITE (T2)
      trained = NONE;
      if (train_t2.valid) begin
        trained = record_match(train_t2.pc);
        if (trained == NONE) trainings_without_record++;
        void'(apply_training(train_t2));
      end

      // IN-FLIGHT RECORDS, from the records at the start of the cycle
      next_record = record;
      foreach (free_record[index]) free_record[index] = !record[index].valid;
      if (flush_valid) begin
        foreach (next_record[index]) next_record[index].valid = 1'b0;
      end else begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          bit decrement;
          if (!lookup_accept[slot] || !lookup_reg[slot].valid) continue;
          if (matched[slot] != NONE) begin
            decrement = (trained == matched[slot]);
            if (decrement) begin
              accepts_with_training++;
            end else if (record[matched[slot]].count == COUNT_MAX) begin
              saturated_accepts++;
            end else begin
              next_record[matched[slot]].count++;
            end
            continue;
          end
          prediction[slot].uncounted = 1'b1;
          for (int index = 0; index < RECORDS; index++) begin
            if (!free_record[index]) continue;
            free_record[index] = 1'b0;
            next_record[index].valid = 1'b1;
            next_record[index].key = lookup_reg[slot].pc[19:2];
            next_record[index].count = 1;
            prediction[slot].uncounted = 1'b0;
            records_allocated++;
            break;
          end
          if (prediction[slot].uncounted) accepts_without_record++;
        end
        if (trained != NONE && !accepted_record(lookup_accept, matched, trained)) begin
          next_record[trained].count--;
          if (next_record[trained].count == 0) begin
            next_record[trained].valid = 1'b0;
            records_freed++;
          end
        end
      end
      record = next_record;
      in_use = 0;
      foreach (record[index]) if (record[index].valid) in_use++;
      if (in_use > most_records) most_records = in_use;

      // LOOKUP CYCLE
      bank_taken = '0;
      if (train.valid) bank_taken[train.pc[3:2]] = 1'b1;
      for (int slot = 0; slot < SLOTS; slot++) begin
        lookup_reg[slot].valid = lookup_valid[slot] && !flush_valid;
        lookup_reg[slot].pc = lookup_pc[slot];
        lookup_reg[slot].granted = 1'b0;
        lookup_reg[slot].hit = 1'b0;
        lookup_reg[slot].entry = entry_table[lookup_pc[slot][11:2]];
        if (!lookup_reg[slot].valid || bank_taken[lookup_pc[slot][3:2]]) continue;
        lookup_reg[slot].granted = 1'b1;
        bank_taken[lookup_pc[slot][3:2]] = 1'b1;
        lookup_reg[slot].hit = lookup_reg[slot].entry.valid &&
            lookup_reg[slot].entry.tag == lookup_pc[slot][19:12];
      end

      // TRAINING READ (T0, T1)
      train_t2 = train_t1;
      train_t1 = train;
    endfunction

  endclass

endpackage
