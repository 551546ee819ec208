package ooe_lap_model_pkg;

  localparam int SLOTS = 4;
  localparam int ENTRIES = 1024;
  localparam int CONTEXT_SLOTS = 1024;
  localparam int RECORDS = 8;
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
    addr_t     speculative_last;
    stride_t   stride;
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
    int ring_pointer;
    lap_lookup_t lookup_reg[SLOTS];
    lap_train_t train_t1;
    lap_train_t train_t2;

    // counters for the report
    int trainings_applied;
    int records_allocated;
    int records_freed;
    int allocations_over_update;  // an allocation replaced a record updated in its cycle
    int allocations_over_free;  // an allocation replaced a record a training would free
    int broken_frees_with_update;  // a broken stride freed a record updated in its cycle
    int frees_held_by_update;  // a caught-up record kept because an accept moved it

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
      ring_pointer = 0;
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
      addr_t instance_addr[SLOTS];
      bit updated[RECORDS];
      lap_record_t next_record[RECORDS];
      bit allocated[RECORDS];
      bit follows_stride;
      bit [3:0] bank_taken;

      // PREDICT CYCLE
      for (int slot = 0; slot < SLOTS; slot++) begin
        lap_lookup_t lookup = lookup_reg[slot];
        bit stride_ready;
        bit context_ready;
        addr_t stride_addr;
        prediction[slot] = '{default: '0};
        matched[slot] = lookup.valid ? record_match(lookup.pc) : NONE;
        instance_addr[slot] = '0;
        if (matched[slot] != NONE) begin
          stride_addr = record[matched[slot]].speculative_last + sext(record[matched[slot]].stride);
        end else begin
          stride_addr = lookup.entry.last + sext(lookup.entry.stride);
        end
        if (!lookup.valid) continue;
        prediction[slot].from_record = (matched[slot] != NONE);
        if (!lookup.granted || !lookup.hit) begin
          instance_addr[slot] = stride_addr;
          continue;
        end
        stride_ready = lookup.entry.stride_conf >= 2;
        context_ready = lookup.entry.ctx_valid && lookup.entry.ctx_conf >= 2 &&
            matched[slot] == NONE;
        if (context_ready && (lookup.entry.chooser >= 2 || !stride_ready)) begin
          instance_addr[slot] = lookup.entry.ctx_addr;
          prediction[slot].from_context = 1'b1;
        end else begin
          instance_addr[slot] = stride_addr;
        end
        prediction[slot].valid = stride_ready || context_ready;
        prediction[slot].addr = instance_addr[slot];
        prediction[slot].granted_hit = 1'b1;
      end

      // TRAINING WRITE (T2)
      follows_stride = 1'b0;
      if (train_t2.valid) follows_stride = apply_training(train_t2);

      // IN-FLIGHT RECORDS
      next_record = record;
      foreach (updated[index]) begin
        updated[index]   = 1'b0;
        allocated[index] = 1'b0;
      end
      if (flush_valid) begin
        foreach (next_record[index]) next_record[index].valid = 1'b0;
        ring_pointer = 0;
      end else begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (!lookup_accept[slot] || !lookup_reg[slot].valid) continue;
          if (matched[slot] != NONE && !updated[matched[slot]]) begin
            updated[matched[slot]] = 1'b1;
            next_record[matched[slot]].speculative_last = instance_addr[slot];
          end
        end

        // an allocation replaces the record whatever else happens to it
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (!lookup_accept[slot] || !lookup_reg[slot].valid) continue;
          if (matched[slot] != NONE || !lookup_reg[slot].granted || !lookup_reg[slot].hit) continue;
          if (updated[ring_pointer]) allocations_over_update++;
          allocated[ring_pointer] = 1'b1;
          next_record[ring_pointer].valid = 1'b1;
          next_record[ring_pointer].key = lookup_reg[slot].pc[19:2];
          next_record[ring_pointer].speculative_last = instance_addr[slot];
          next_record[ring_pointer].stride = lookup_reg[slot].entry.stride;
          ring_pointer = (ring_pointer + 1) % RECORDS;
          records_allocated++;
        end
        if (train_t2.valid) begin
          int index = record_match(train_t2.pc);
          bit caught_up = index != NONE && train_t2.addr == record[index].speculative_last;
          if (index != NONE && allocated[index] && (!follows_stride || caught_up))
            allocations_over_free++;
          if (index != NONE && !allocated[index]) begin
            if (!follows_stride && updated[index]) broken_frees_with_update++;
            if (follows_stride && caught_up && updated[index]) frees_held_by_update++;
            if (!follows_stride || (caught_up && !updated[index])) begin
              next_record[index].valid = 1'b0;
              records_freed++;
            end
          end
        end
      end
      record = next_record;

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
