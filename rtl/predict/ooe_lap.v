// Load-address predictor with stride and context components.
`include "ooe_defs.vh"
`include "ooe_lap_defs.vh"

module ooe_lap (
    input wire clk,
    input wire rst_n,

    // LOOKUP, decode-buffer slots
    input wire [3:0] lookup_valid,
    // The predictor uses pc bits 19:2 only.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [255:0] lookup_pc,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg [3:0] predict_valid,
    output reg [159:0] predict_addr,
    output reg [3:0] predict_lead,  // stride address at full stride confidence
    output reg [63:0] predict_stride,
    input wire [3:0] lookup_accept,
    input wire [4*`OOE_LQ_IDX_W-1:0] accept_lq_index,

    // TRAINING
    input wire                     train_valid,
    // training uses the same pc bits as the lookup
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [             63:0] train_pc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [             39:0] train_addr,
    input wire [`OOE_LQ_IDX_W-1:0] train_lq_index,

    // RECOVERY
    input wire                   checkpoint_valid,
    input wire [`OOE_CKPT_W-1:0] checkpoint_id,
    input wire                   kill_valid,
    input wire [`OOE_CKPT_W-1:0] kill_checkpoint,
    input wire                   flush_valid
);

  localparam NUM_SLOTS = 4;
  localparam NUM_BANKS = `OOE_LAP_BANKS;
  localparam ADDR_W = `OOE_LAP_ADDR_W;
  localparam KEY_W = `OOE_LAP_KEY_W;
  localparam INDEX_W = `OOE_LAP_INDEX_W;
  localparam STRIDE_W = `OOE_LAP_STRIDE_W;
  localparam ENTRY_W = `OOE_LAPE_W;
  localparam NUM_RECORDS = `OOE_LAP_RECORDS;
  localparam COUNT_W = `OOE_LAP_COUNT_W;
  localparam FACTOR_W = `OOE_LAP_FACTOR_W;
  localparam PRODUCT_W = STRIDE_W + FACTOR_W;
  localparam RECORD_W = `OOE_LAP_RECORD_W;
  localparam LQ_DEPTH = `OOE_LQ_DEPTH;
  localparam LQ_IDX_W = `OOE_LQ_IDX_W;
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};

  wire [KEY_W-1:0] train_key = train_pc[19:2];
  wire [KEY_W-1:0] lookup_key[0:NUM_SLOTS-1];

  genvar g;
  generate
    for (g = 0; g < NUM_SLOTS; g = g + 1) begin : g_key
      assign lookup_key[g] = lookup_pc[g*64+2+:KEY_W];
    end
  endgenerate

  // BANK GRANTS
  // A training takes its bank's read port, and otherwise the lowest slot in
  // the bank gets it. A later slot that reads the same index shares the read.
  reg [NUM_SLOTS-1:0] lookup_grant;
  reg [INDEX_W-1:0] bank_read_index[0:NUM_BANKS-1];
  reg [NUM_BANKS-1:0] bank_read;  // read register loads

  always @* begin : grant_logic
    integer bank;
    integer slot;
    reg [NUM_BANKS-1:0] bank_taken;
    reg [1:0] slot_bank;
    bank_taken = {NUM_BANKS{1'b0}};
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      bank_read_index[bank] = {INDEX_W{1'b0}};
      if (train_valid && (train_key[1:0] == bank[1:0])) begin
        bank_taken[bank] = 1'b1;
        bank_read_index[bank] = train_key[9:2];
      end
    end
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      slot_bank = lookup_key[slot][1:0];
      lookup_grant[slot] = 1'b0;
      if (lookup_valid[slot]) begin
        if (!bank_taken[slot_bank]) begin
          lookup_grant[slot] = 1'b1;
          bank_taken[slot_bank] = 1'b1;
          bank_read_index[slot_bank] = lookup_key[slot][9:2];
        end else if (bank_read_index[slot_bank] == lookup_key[slot][9:2]) begin
          lookup_grant[slot] = 1'b1;
        end
      end
    end
    bank_read = bank_taken;
  end

  // SAME-KEY SLOTS
  reg [NUM_SLOTS-1:0] lookup_same  [0:NUM_SLOTS-1];  // earlier slots with the same key
  reg [          1:0] lookup_before[0:NUM_SLOTS-1];

  always @* begin : same_key_logic
    integer slot;
    integer earlier;
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      lookup_same[slot]   = {NUM_SLOTS{1'b0}};
      lookup_before[slot] = 2'd0;
      for (earlier = 0; earlier < slot; earlier = earlier + 1) begin
        if (lookup_valid[earlier] && (lookup_key[earlier] == lookup_key[slot])) begin
          lookup_same[slot][earlier] = 1'b1;
          lookup_before[slot] = lookup_before[slot] + 2'd1;
        end
      end
    end
  end

  // ENTRY BANKS
  wire [NUM_BANKS*ENTRY_W-1:0] bank_read_data;
  wire entry_write_valid;
  wire [1:0] entry_write_bank;
  wire [INDEX_W-1:0] entry_write_index;
  wire [ENTRY_W-1:0] entry_write_data;

  generate
    for (g = 0; g < NUM_BANKS; g = g + 1) begin : g_bank
      ooe_ram_1r1w #(
          .DEPTH   (`OOE_LAP_BANK_DEPTH),
          .WIDTH   (ENTRY_W),
          .ADDR_W  (INDEX_W),
          .READ_REG(1)
      ) u_bank (
          .clk       (clk),
          .write_en  (entry_write_valid && (entry_write_bank == g)),
          .write_addr(entry_write_index),
          .write_data(entry_write_data),
          .read_en   (bank_read[g]),
          .read_addr (bank_read_index[g]),
          .read_data (bank_read_data[g*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  // Entry valid bits, indexed by {bank, index}
  reg [NUM_BANKS*`OOE_LAP_BANK_DEPTH-1:0] entry_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= {(NUM_BANKS * `OOE_LAP_BANK_DEPTH) {1'b0}};
    end else if (entry_write_valid) begin
      entry_valid_reg[{entry_write_bank, entry_write_index}] <= 1'b1;
    end
  end

  // TRAINING PIPELINE
  wire bypass_valid;
  wire [1:0] bypass_bank;
  wire [INDEX_W-1:0] bypass_index;
  wire [ENTRY_W-1:0] bypass_data;
  wire count_valid;
  wire [KEY_W-1:0] count_key;
  wire train_ordered;

  ooe_lap_train u_train (
      .clk              (clk),
      .rst_n            (rst_n),
      .train_valid      (train_valid),
      .train_key        (train_key),
      .train_addr       (train_addr),
      .t1_ordered       (train_ordered),
      .entry_read_data  (bank_read_data),
      .entry_valid      (entry_valid_reg),
      .entry_write_valid(entry_write_valid),
      .entry_write_bank (entry_write_bank),
      .entry_write_index(entry_write_index),
      .entry_write_data (entry_write_data),
      .bypass_valid_reg (bypass_valid),
      .bypass_bank_reg  (bypass_bank),
      .bypass_index_reg (bypass_index),
      .bypass_data_reg  (bypass_data),
      .count_valid      (count_valid),
      .count_key        (count_key)
  );

  // PREDICT STAGE REGISTERS
  reg [NUM_SLOTS-1:0] predict_lookup_reg;
  reg [NUM_SLOTS-1:0] predict_grant_reg;
  reg [    KEY_W-1:0] predict_key_reg    [0:NUM_SLOTS-1];
  reg [NUM_SLOTS-1:0] predict_same_reg   [0:NUM_SLOTS-1];
  reg [          1:0] predict_before_reg [0:NUM_SLOTS-1];

  always @(posedge clk) begin
    if (!rst_n || flush_valid) begin
      predict_lookup_reg <= {NUM_SLOTS{1'b0}};
      predict_grant_reg  <= {NUM_SLOTS{1'b0}};
    end else begin
      predict_lookup_reg <= lookup_valid;
      predict_grant_reg  <= lookup_grant;
    end
  end

  generate
    for (g = 0; g < NUM_SLOTS; g = g + 1) begin : g_predict_key
      always @(posedge clk) begin
        if (lookup_valid[g]) begin
          predict_key_reg[g]    <= lookup_key[g];
          predict_same_reg[g]   <= lookup_same[g];
          predict_before_reg[g] <= lookup_before[g];
        end
      end
    end
  endgenerate

  // IN-FLIGHT RECORDS
  reg [NUM_RECORDS-1:0] record_valid_reg;
  reg [KEY_W-1:0] record_key_reg[0:NUM_RECORDS-1];
  reg [COUNT_W-1:0] record_accepted_reg[0:NUM_RECORDS-1];
  reg [COUNT_W-1:0] record_pending_reg[0:NUM_RECORDS-1];  // accepted after the trained one
  reg [STRIDE_W-1:0] record_stride_reg[0:NUM_RECORDS-1];
  reg [NUM_RECORDS-1:0] record_stride_known_reg;
  reg [COUNT_W-1:0] record_trained_reg[0:NUM_RECORDS-1];  // instance in the entry's last
  reg [NUM_RECORDS-1:0] record_hold_reg;  // no stride address until a newer instance trains
  reg [COUNT_W-1:0] record_resume_reg[0:NUM_RECORDS-1];  // first instance after a kill

  // Product of a signed stride and a small multiple, as a tree of shifted adds.
  function [PRODUCT_W-1:0] stride_multiple;
    input [STRIDE_W-1:0] stride;
    input [FACTOR_W-1:0] factor;
    reg [PRODUCT_W-1:0] wide;
    reg [PRODUCT_W-1:0] part0;
    reg [PRODUCT_W-1:0] part1;
    reg [PRODUCT_W-1:0] part2;
    reg [PRODUCT_W-1:0] part3;
    reg [PRODUCT_W-1:0] part4;
    reg [PRODUCT_W-1:0] part5;
    reg [PRODUCT_W-1:0] part6;
    begin
      wide = {{FACTOR_W{stride[STRIDE_W-1]}}, stride};
      part0 = factor[0] ? wide : {PRODUCT_W{1'b0}};
      part1 = factor[1] ? (wide << 1) : {PRODUCT_W{1'b0}};
      part2 = factor[2] ? (wide << 2) : {PRODUCT_W{1'b0}};
      part3 = factor[3] ? (wide << 3) : {PRODUCT_W{1'b0}};
      part4 = factor[4] ? (wide << 4) : {PRODUCT_W{1'b0}};
      part5 = factor[5] ? (wide << 5) : {PRODUCT_W{1'b0}};
      part6 = factor[6] ? (wide << 6) : {PRODUCT_W{1'b0}};
      stride_multiple = ((part0 + part1) + (part2 + part3)) + ((part4 + part5) + part6);
    end
  endfunction

  // PREDICTION
  reg [  NUM_SLOTS-1:0] slot_hit;
  reg [NUM_RECORDS-1:0] slot_match       [0:NUM_SLOTS-1];
  reg [   STRIDE_W-1:0] slot_entry_stride[0:NUM_SLOTS-1];
  reg [     ADDR_W-1:0] slot_stride_addr [0:NUM_SLOTS-1];

  always @* begin : predict_logic
    integer slot;
    integer record;
    reg [1:0] bank;
    reg [INDEX_W-1:0] index;
    // A lookup does not need the history, the stride confidence's low bit or
    // the other counters' low bits.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [ENTRY_W-1:0] entry;
    /* verilator lint_on UNUSEDSIGNAL */
    reg entry_valid;
    reg [STRIDE_W-1:0] entry_stride;
    reg matched;
    reg [COUNT_W-1:0] in_flight;
    reg [STRIDE_W-1:0] record_stride;
    reg record_ready;
    reg [FACTOR_W-1:0] factor;
    reg [PRODUCT_W-1:0] offset;
    reg [STRIDE_W+2:0] entry_offset;
    reg [STRIDE_W+2:0] wide_stride;
    reg stride_ready;
    reg ctx_ready;
    reg use_ctx;
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      bank = predict_key_reg[slot][1:0];
      index = predict_key_reg[slot][9:2];
      entry = bank_read_data[bank*ENTRY_W+:ENTRY_W];
      entry_valid = entry_valid_reg[{bank, index}];
      if (bypass_valid && (bypass_bank == bank) && (bypass_index == index)) begin
        entry = bypass_data;
        entry_valid = 1'b1;
      end

      slot_hit[slot] = predict_lookup_reg[slot] && predict_grant_reg[slot] && entry_valid &&
          (entry[`OOE_LAPE_TAG_MSB:`OOE_LAPE_TAG_LSB] == predict_key_reg[slot][17:10]);
      entry_stride = entry[`OOE_LAPE_STRIDE_MSB:`OOE_LAPE_STRIDE_LSB];
      slot_entry_stride[slot] = entry_stride;

      // record match, keys are unique
      in_flight = {COUNT_W{1'b0}};
      record_stride = {STRIDE_W{1'b0}};
      record_ready = 1'b0;
      for (record = 0; record < NUM_RECORDS; record = record + 1) begin
        slot_match[slot][record] = record_valid_reg[record] &&
            (record_key_reg[record] == predict_key_reg[slot]);
        if (slot_match[slot][record]) begin
          in_flight = record_pending_reg[record];
          record_stride = record_stride_reg[record];
          record_ready = record_stride_known_reg[record] && !record_hold_reg[record];
        end
      end
      matched = |slot_match[slot];

      // stride address, from the record's count or the entry alone
      factor = in_flight + {{(FACTOR_W - 2) {1'b0}}, predict_before_reg[slot]} +
          {{(FACTOR_W - 1) {1'b0}}, 1'b1};
      offset = stride_multiple(record_stride, factor);
      wide_stride = {{3{entry_stride[STRIDE_W-1]}}, entry_stride};
      case (predict_before_reg[slot])
        2'd0: entry_offset = wide_stride;
        2'd1: entry_offset = wide_stride << 1;
        2'd2: entry_offset = wide_stride + (wide_stride << 1);
        default: entry_offset = wide_stride << 2;
      endcase
      if (!matched) begin
        offset = {{(PRODUCT_W - STRIDE_W - 3) {entry_offset[STRIDE_W+2]}}, entry_offset};
      end
      slot_stride_addr[slot] = entry[`OOE_LAPE_LAST_MSB:`OOE_LAPE_LAST_LSB] +
          {{(ADDR_W - PRODUCT_W) {offset[PRODUCT_W-1]}}, offset};

      // chooser
      stride_ready = entry[`OOE_LAPE_STRIDE_CONF_MSB] && (!matched || record_ready);
      ctx_ready = entry[`OOE_LAPE_CTX_VALID] && entry[`OOE_LAPE_CTX_CONF_MSB] && !matched &&
          (predict_before_reg[slot] == 2'd0);
      use_ctx = ctx_ready && (entry[`OOE_LAPE_CHOOSER_MSB] || !stride_ready);

      predict_valid[slot] = slot_hit[slot] && (stride_ready || ctx_ready);
      predict_lead[slot] = slot_hit[slot] && stride_ready && !use_ctx &&
          entry[`OOE_LAPE_STRIDE_CONF_LSB];
      predict_stride[slot*STRIDE_W+:STRIDE_W] = matched ? record_stride : entry_stride;
      predict_addr[slot*ADDR_W+:ADDR_W] = use_ctx ?
          entry[`OOE_LAPE_CTX_ADDR_MSB:`OOE_LAPE_CTX_ADDR_LSB] : slot_stride_addr[slot];
    end
  end

  // RECORD SELECT
  // Rename accepts a prefix of the group, so the last accepted slot of a key
  // holds its youngest instance.
  wire kill_restore = kill_valid && !flush_valid;
  wire [NUM_SLOTS-1:0] accept = lookup_accept & predict_lookup_reg &
      {NUM_SLOTS{!flush_valid && !kill_valid}};
  reg [NUM_RECORDS-1:0] record_allocate;
  reg [NUM_RECORDS-1:0] record_update;
  reg [NUM_RECORDS-1:0] record_refresh;
  reg [COUNT_W-1:0] record_add[0:NUM_RECORDS-1];
  reg [1:0] record_slot[0:NUM_RECORDS-1];  // youngest accepted instance
  reg [1:0] refresh_slot[0:NUM_RECORDS-1];
  reg [NUM_SLOTS-1:0] slot_counted;  // a record counts the instance
  reg [RECORD_W-1:0] slot_record[0:NUM_SLOTS-1];
  reg [COUNT_W-1:0] slot_ordinal[0:NUM_SLOTS-1];  // instance number within the record

  always @* begin : record_select_logic
    integer slot;
    integer later;
    integer record;
    reg [NUM_RECORDS-1:0] record_free;
    reg [NUM_RECORDS-1:0] looked_up;
    reg placed;
    reg [2:0] group_count;
    reg [1:0] group_last;
    looked_up = {NUM_RECORDS{1'b0}};
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      if (predict_lookup_reg[slot]) looked_up = looked_up | slot_match[slot];
    end
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      slot_counted[slot] = 1'b0;
      slot_record[slot]  = {RECORD_W{1'b0}};
      slot_ordinal[slot] = {{(COUNT_W - 2) {1'b0}}, predict_before_reg[slot]};
    end
    for (record = 0; record < NUM_RECORDS; record = record + 1) begin
      record_free[record] = !looked_up[record] && (!record_valid_reg[record] ||
          (record_pending_reg[record] == {COUNT_W{1'b0}}));
      record_update[record] = 1'b0;
      record_refresh[record] = 1'b0;
      record_add[record] = {COUNT_W{1'b0}};
      record_slot[record] = 2'd0;
      refresh_slot[record] = 2'd0;
    end

    // accepts and stride refresh of matched records
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      for (record = 0; record < NUM_RECORDS; record = record + 1) begin
        if (accept[slot] && slot_match[slot][record]) begin
          record_update[record] = 1'b1;
          record_add[record] = record_add[record] + COUNT_ONE;
          record_slot[record] = slot[1:0];
          slot_counted[slot] = 1'b1;
          slot_record[slot] = record[RECORD_W-1:0];
          slot_ordinal[slot] = record_accepted_reg[record] +
              {{(COUNT_W - 2) {1'b0}}, predict_before_reg[slot]};
        end
        if (slot_hit[slot] && slot_match[slot][record]) begin
          record_refresh[record] = 1'b1;
          refresh_slot[record]   = slot[1:0];
        end
      end
    end

    // allocation by the first accepted slot of an unmatched key
    record_allocate = {NUM_RECORDS{1'b0}};
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      group_count = 3'd0;
      group_last  = slot[1:0];
      for (later = slot; later < NUM_SLOTS; later = later + 1) begin
        if (accept[later] && ((later == slot) || predict_same_reg[later][slot])) begin
          group_count = group_count + 3'd1;
          group_last  = later[1:0];
        end
      end
      placed = 1'b0;
      if (accept[slot] && (predict_before_reg[slot] == 2'd0) && !(|slot_match[slot])) begin
        for (record = 0; record < NUM_RECORDS; record = record + 1) begin
          if (!placed && record_free[record]) begin
            placed = 1'b1;
            record_free[record] = 1'b0;
            record_allocate[record] = 1'b1;
            record_add[record] = {{(COUNT_W - 3) {1'b0}}, group_count};
            record_slot[record] = group_last;
            record_refresh[record] = slot_hit[slot];
            refresh_slot[record] = slot[1:0];
            for (later = slot; later < NUM_SLOTS; later = later + 1) begin
              if (accept[later] && ((later == slot) || predict_same_reg[later][slot])) begin
                slot_counted[later] = 1'b1;
                slot_record[later]  = record[RECORD_W-1:0];
              end
            end
          end
        end
      end
    end
  end

  // INSTANCE TABLE
  // Each load-queue entry keeps the record and the number of its load
  // instance, so that a training names the instance that it is for. Every
  // renamed load writes its entry, counted or not.
  reg  [LQ_DEPTH-1:0] instance_counted_reg;
  reg  [RECORD_W-1:0] instance_record_reg  [ 0:LQ_DEPTH-1];
  reg  [ COUNT_W-1:0] instance_ordinal_reg [ 0:LQ_DEPTH-1];
  wire [LQ_IDX_W-1:0] slot_lq_index        [0:NUM_SLOTS-1];

  generate
    for (g = 0; g < NUM_SLOTS; g = g + 1) begin : g_lq_index
      assign slot_lq_index[g] = accept_lq_index[g*LQ_IDX_W+:LQ_IDX_W];
    end
  endgenerate

  generate
    for (g = 0; g < LQ_DEPTH; g = g + 1) begin : g_instance
      reg write;
      reg counted;
      reg [RECORD_W-1:0] owner;
      reg [COUNT_W-1:0] ordinal;

      always @* begin : instance_write_logic
        integer slot;
        write   = 1'b0;
        counted = 1'b0;
        owner   = {RECORD_W{1'b0}};
        ordinal = {COUNT_W{1'b0}};
        for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
          if (lookup_accept[slot] && (slot_lq_index[slot] == g)) begin
            write   = 1'b1;
            counted = slot_counted[slot];
            owner   = slot_record[slot];
            ordinal = slot_ordinal[slot];
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          instance_counted_reg[g] <= 1'b0;
        end else if (write) begin
          instance_counted_reg[g] <= counted;
        end
      end

      always @(posedge clk) begin
        if (write && counted) begin
          instance_record_reg[g]  <= owner;
          instance_ordinal_reg[g] <= ordinal;
        end
      end
    end
  endgenerate

  // TRAINED INSTANCE
  // The instance is read in T0 and compared with the record's last trained
  // instance in T1. Only the instance right after it checks the stride.
  reg t1_counted_reg;
  reg [RECORD_W-1:0] t1_record_reg;
  reg [COUNT_W-1:0] t1_ordinal_reg;
  reg t2_counted_reg;
  reg [RECORD_W-1:0] t2_record_reg;
  reg [COUNT_W-1:0] t2_ordinal_reg;

  wire [RECORD_W-1:0] train_record = instance_record_reg[train_lq_index];
  wire train_counted = instance_counted_reg[train_lq_index] && record_valid_reg[train_record] &&
      (record_key_reg[train_record] == train_key);

  always @(posedge clk) begin
    if (!rst_n) begin
      t1_counted_reg <= 1'b0;
      t2_counted_reg <= 1'b0;
    end else begin
      t1_counted_reg <= train_valid && train_counted;
      t2_counted_reg <= t1_counted_reg;
    end
  end

  always @(posedge clk) begin
    if (train_valid) begin
      t1_record_reg  <= train_record;
      t1_ordinal_reg <= instance_ordinal_reg[train_lq_index];
    end
    if (t1_counted_reg) begin
      t2_record_reg  <= t1_record_reg;
      t2_ordinal_reg <= t1_ordinal_reg;
    end
  end

  wire t1_after_t2 = t2_counted_reg && (t2_record_reg == t1_record_reg);
  wire [COUNT_W-1:0] t1_previous = t1_after_t2 ? t2_ordinal_reg : record_trained_reg[t1_record_reg];
  assign train_ordered = !t1_counted_reg || (t1_ordinal_reg == t1_previous + COUNT_ONE);

  // CHECKPOINT COPIES
  wire [COUNT_W-1:0] record_accepted_next[0:NUM_RECORDS-1];
  wire [NUM_RECORDS*COUNT_W-1:0] capture_accepted;
  wire [NUM_RECORDS*COUNT_W-1:0] restore_accepted;
  wire [NUM_RECORDS-1:0] restore_stale;

  generate
    for (g = 0; g < NUM_RECORDS; g = g + 1) begin : g_capture
      assign capture_accepted[g*COUNT_W+:COUNT_W] = record_accepted_next[g];
    end
  endgenerate

  ooe_lap_checkpoints u_checkpoints (
      .clk                 (clk),
      .rst_n               (rst_n),
      .checkpoint_valid    (checkpoint_valid),
      .checkpoint_id       (checkpoint_id),
      .record_accepted_next(capture_accepted),
      .record_allocate     (record_allocate),
      .kill_valid          (kill_valid),
      .kill_checkpoint     (kill_checkpoint),
      .flush_valid         (flush_valid),
      .restore_accepted    (restore_accepted),
      .restore_stale       (restore_stale)
  );

  // RECORD UPDATE
  wire [STRIDE_W-1:0] count_stride = entry_write_data[`OOE_LAPE_STRIDE_MSB:`OOE_LAPE_STRIDE_LSB];

  generate
    for (g = 0; g < NUM_RECORDS; g = g + 1) begin : g_record
      wire [COUNT_W-1:0] restored = restore_accepted[g*COUNT_W+:COUNT_W];
      wire [KEY_W-1:0] key_next = record_allocate[g] ? predict_key_reg[record_slot[g]] :
          record_key_reg[g];
      wire train_count = count_valid && t2_counted_reg && (t2_record_reg == g) &&
          record_valid_reg[g] && !record_allocate[g] && (record_key_reg[g] == count_key);
      wire train_stride = count_valid && (key_next == count_key);

      assign record_accepted_next[g] = kill_restore ? restored :
          record_allocate[g] ? record_add[g] : record_accepted_reg[g] + record_add[g];

      always @(posedge clk) begin
        if (!rst_n || flush_valid) begin
          record_valid_reg[g] <= 1'b0;
        end else if (kill_restore && restore_stale[g]) begin
          record_valid_reg[g] <= 1'b0;
        end else if (record_allocate[g]) begin
          record_valid_reg[g] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          record_accepted_reg[g] <= {COUNT_W{1'b0}};
        end else if (kill_restore || record_allocate[g] || record_update[g]) begin
          record_accepted_reg[g] <= record_accepted_next[g];
        end
      end

      // Pending is the number of accepted instances younger than the trained
      // one. A kill that drops instances of the load holds the record until
      // an instance accepted after the kill trains. The kill is most often a
      // loop exit, after which the walk starts again elsewhere, and it can
      // also drop the trained instance itself, which would need a negative
      // count.
      wire [COUNT_W-1:0] trained_next = train_count ? t2_ordinal_reg :
          record_allocate[g] ? {COUNT_W{1'b1}} : record_trained_reg[g];
      wire [COUNT_W-1:0] distance = record_accepted_next[g] - trained_next - COUNT_ONE;
      wire [COUNT_W-1:0] resume_distance = t2_ordinal_reg - record_resume_reg[g];
      wire kill_drops = kill_restore && (restored != record_accepted_reg[g]);
      wire resumed = train_count && !resume_distance[COUNT_W-1];
      wire hold_next = !record_allocate[g] && (kill_drops || (record_hold_reg[g] && !resumed));
      wire record_change = record_allocate[g] || kill_restore || record_update[g] || train_count;

      always @(posedge clk) begin
        if (!rst_n) begin
          record_pending_reg[g] <= {COUNT_W{1'b0}};
          record_hold_reg[g]    <= 1'b0;
        end else if (record_change) begin
          record_pending_reg[g] <= distance[COUNT_W-1] ? {COUNT_W{1'b0}} : distance;
          record_hold_reg[g]    <= hold_next || distance[COUNT_W-1];
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          record_resume_reg[g] <= {COUNT_W{1'b0}};
        end else if (kill_drops) begin
          record_resume_reg[g] <= restored;
        end
      end

      always @(posedge clk) begin
        if (record_allocate[g] || train_count) begin
          record_trained_reg[g] <= trained_next;
        end
      end

      always @(posedge clk) begin
        if (record_allocate[g]) begin
          record_key_reg[g] <= key_next;
        end
      end

      always @(posedge clk) begin
        if (train_stride) begin
          record_stride_reg[g] <= count_stride;
        end else if (record_refresh[g]) begin
          record_stride_reg[g] <= slot_entry_stride[refresh_slot[g]];
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          record_stride_known_reg[g] <= 1'b0;
        end else if (train_stride || record_refresh[g]) begin
          record_stride_known_reg[g] <= 1'b1;
        end else if (record_allocate[g]) begin
          record_stride_known_reg[g] <= 1'b0;
        end
      end
    end
  endgenerate

endmodule
