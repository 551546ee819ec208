// Load-address predictor with stride and context components.
`include "ooe_lap_defs.vh"

module ooe_lap (
    input wire clk,
    input wire rst_n,

    // LOOKUP, decode-buffer slots
    input  wire [  3:0] lookup_valid,
    // The predictor uses pc bits 19:2 only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [255:0] lookup_pc,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg  [  3:0] predict_valid,
    output reg  [159:0] predict_addr,
    input  wire [  3:0] lookup_accept,

    // TRAINING
    input wire        train_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [63:0] train_pc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [39:0] train_addr,

    input wire flush_valid
);

  localparam NUM_SLOTS = 4;
  localparam NUM_BANKS = `OOE_LAP_BANKS;
  localparam ADDR_W = `OOE_LAP_ADDR_W;
  localparam KEY_W = `OOE_LAP_KEY_W;
  localparam INDEX_W = `OOE_LAP_INDEX_W;
  localparam STRIDE_W = `OOE_LAP_STRIDE_W;
  localparam ENTRY_W = `OOE_LAPE_W;
  localparam NUM_RECORDS = `OOE_LAP_RECORDS;
  localparam RECORD_W = `OOE_LAP_RECORD_W;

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
  // the bank gets it.
  reg [NUM_SLOTS-1:0] lookup_grant;
  reg [  INDEX_W-1:0] bank_read_index[0:NUM_BANKS-1];

  always @* begin : grant_logic
    integer bank;
    integer slot;
    reg [NUM_BANKS-1:0] bank_taken;
    bank_taken = {NUM_BANKS{1'b0}};
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      bank_read_index[bank] = {INDEX_W{1'b0}};
      if (train_valid && (train_key[1:0] == bank[1:0])) begin
        bank_taken[bank] = 1'b1;
        bank_read_index[bank] = train_key[9:2];
      end
    end
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      lookup_grant[slot] = 1'b0;
      if (lookup_valid[slot] && !bank_taken[lookup_key[slot][1:0]]) begin
        lookup_grant[slot] = 1'b1;
        bank_taken[lookup_key[slot][1:0]] = 1'b1;
        bank_read_index[lookup_key[slot][1:0]] = lookup_key[slot][9:2];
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
  wire free_valid;
  wire [KEY_W-1:0] free_key;
  wire free_break;
  wire [ADDR_W-1:0] free_addr;

  ooe_lap_train u_train (
      .clk              (clk),
      .rst_n            (rst_n),
      .train_valid      (train_valid),
      .train_key        (train_key),
      .train_addr       (train_addr),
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
      .free_valid       (free_valid),
      .free_key         (free_key),
      .free_break       (free_break),
      .free_addr        (free_addr)
  );

  // PREDICT STAGE REGISTERS
  reg [NUM_SLOTS-1:0] predict_lookup_reg;
  reg [NUM_SLOTS-1:0] predict_grant_reg;
  reg [    KEY_W-1:0] predict_key_reg    [0:NUM_SLOTS-1];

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
          predict_key_reg[g] <= lookup_key[g];
        end
      end
    end
  endgenerate

  // IN-FLIGHT RECORDS
  reg [NUM_RECORDS-1:0] record_valid_reg;
  reg [      KEY_W-1:0] record_key_reg   [0:NUM_RECORDS-1];
  reg [     ADDR_W-1:0] record_last_reg  [0:NUM_RECORDS-1];
  reg [   STRIDE_W-1:0] record_stride_reg[0:NUM_RECORDS-1];
  reg [   RECORD_W-1:0] ring_pointer_reg;

  // PREDICTION
  reg [  NUM_SLOTS-1:0] slot_hit;
  reg [NUM_RECORDS-1:0] slot_match       [  0:NUM_SLOTS-1];
  reg [   STRIDE_W-1:0] slot_entry_stride[  0:NUM_SLOTS-1];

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
    reg [ADDR_W-1:0] base;
    reg [STRIDE_W-1:0] stride;
    reg matched;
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
      slot_entry_stride[slot] = entry[`OOE_LAPE_STRIDE_MSB:`OOE_LAPE_STRIDE_LSB];

      // record match, keys are unique
      base = entry[`OOE_LAPE_LAST_MSB:`OOE_LAPE_LAST_LSB];
      stride = entry[`OOE_LAPE_STRIDE_MSB:`OOE_LAPE_STRIDE_LSB];
      for (record = 0; record < NUM_RECORDS; record = record + 1) begin
        slot_match[slot][record] = record_valid_reg[record] &&
            (record_key_reg[record] == predict_key_reg[slot]);
        if (slot_match[slot][record]) begin
          base   = record_last_reg[record];
          stride = record_stride_reg[record];
        end
      end
      matched = |slot_match[slot];

      // chooser
      stride_ready = entry[`OOE_LAPE_STRIDE_CONF_MSB];
      ctx_ready = entry[`OOE_LAPE_CTX_VALID] && entry[`OOE_LAPE_CTX_CONF_MSB] && !matched;
      use_ctx = ctx_ready && (entry[`OOE_LAPE_CHOOSER_MSB] || !stride_ready);

      predict_valid[slot] = slot_hit[slot] && (stride_ready || ctx_ready);
      predict_addr[slot*ADDR_W+:ADDR_W] = use_ctx ?
          entry[`OOE_LAPE_CTX_ADDR_MSB:`OOE_LAPE_CTX_ADDR_LSB] :
          base + {{(ADDR_W - STRIDE_W) {stride[STRIDE_W-1]}}, stride};
    end
  end

  // RECORD UPDATE
  wire [NUM_SLOTS-1:0] accept = lookup_accept & predict_lookup_reg & {NUM_SLOTS{!flush_valid}};
  reg [NUM_RECORDS-1:0] record_allocate;
  reg [NUM_RECORDS-1:0] record_update;
  reg [1:0] allocate_slot[0:NUM_RECORDS-1];
  reg [1:0] update_slot[0:NUM_RECORDS-1];
  reg [RECORD_W-1:0] ring_pointer_next;

  always @* begin : record_select_logic
    integer slot;
    integer record;
    reg [RECORD_W-1:0] target;
    target = ring_pointer_reg;
    record_allocate = {NUM_RECORDS{1'b0}};
    record_update = {NUM_RECORDS{1'b0}};
    for (record = 0; record < NUM_RECORDS; record = record + 1) begin
      allocate_slot[record] = 2'd0;
      update_slot[record]   = 2'd0;
    end
    for (slot = NUM_SLOTS - 1; slot >= 0; slot = slot - 1) begin
      for (record = 0; record < NUM_RECORDS; record = record + 1) begin
        if (accept[slot] && slot_match[slot][record]) begin
          record_update[record] = 1'b1;
          update_slot[record]   = slot[1:0];
        end
      end
    end
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      if (accept[slot] && slot_hit[slot] && !(|slot_match[slot])) begin
        record_allocate[target] = 1'b1;
        allocate_slot[target] = slot[1:0];
        target = target + 1'b1;
      end
    end
    ring_pointer_next = target;
  end

  always @(posedge clk) begin
    if (!rst_n || flush_valid) begin
      ring_pointer_reg <= {RECORD_W{1'b0}};
    end else begin
      ring_pointer_reg <= ring_pointer_next;
    end
  end

  generate
    for (g = 0; g < NUM_RECORDS; g = g + 1) begin : g_record
      wire free_match = free_valid && record_valid_reg[g] && (record_key_reg[g] == free_key);
      wire free_stride = free_match && free_break;
      wire free_caught_up = free_match && !record_update[g] && (record_last_reg[g] == free_addr);

      always @(posedge clk) begin
        if (!rst_n || flush_valid) begin
          record_valid_reg[g] <= 1'b0;
        end else if (record_allocate[g]) begin
          record_valid_reg[g] <= 1'b1;
        end else if (free_stride || free_caught_up) begin
          record_valid_reg[g] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (record_allocate[g]) begin
          record_key_reg[g]    <= predict_key_reg[allocate_slot[g]];
          record_last_reg[g]   <= predict_addr[allocate_slot[g]*ADDR_W+:ADDR_W];
          record_stride_reg[g] <= slot_entry_stride[allocate_slot[g]];
        end else if (record_update[g]) begin
          record_last_reg[g] <= predict_addr[update_slot[g]*ADDR_W+:ADDR_W];
        end
      end
    end
  endgenerate

endmodule
