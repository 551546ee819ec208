// Training pipeline of the load-address predictor and its context table.
`include "ooe_lap_defs.vh"

module ooe_lap_train (
    input wire clk,
    input wire rst_n,

    // TRAINING
    input wire                       train_valid,
    input wire [ `OOE_LAP_KEY_W-1:0] train_key,
    input wire [`OOE_LAP_ADDR_W-1:0] train_addr,
    input wire                       t1_ordered,   // instance right after the last trained one

    // ENTRY READ, one cycle after train_valid
    input wire [`OOE_LAP_BANKS*`OOE_LAPE_W-1:0] entry_read_data,
    input wire [`OOE_LAP_BANKS*`OOE_LAP_BANK_DEPTH-1:0] entry_valid,

    // ENTRY WRITE
    output wire                        entry_write_valid,
    output wire [                 1:0] entry_write_bank,
    output wire [`OOE_LAP_INDEX_W-1:0] entry_write_index,
    output reg  [     `OOE_LAPE_W-1:0] entry_write_data,

    // BYPASS OF THE WRITE OF THE CYCLE BEFORE
    output reg                        bypass_valid_reg,
    output reg [                 1:0] bypass_bank_reg,
    output reg [`OOE_LAP_INDEX_W-1:0] bypass_index_reg,
    output reg [     `OOE_LAPE_W-1:0] bypass_data_reg,

    // IN-FLIGHT RECORD TRAINING COUNT
    output wire                      count_valid,
    output wire [`OOE_LAP_KEY_W-1:0] count_key
);

  localparam ADDR_W = `OOE_LAP_ADDR_W;
  localparam KEY_W = `OOE_LAP_KEY_W;
  localparam HISTORY_W = `OOE_LAP_HISTORY_W;
  localparam STRIDE_W = `OOE_LAP_STRIDE_W;
  localparam ENTRY_W = `OOE_LAPE_W;
  localparam SLOT_W = HISTORY_W;

  // T1 REGISTERS
  reg              t1_valid_reg;
  reg [ KEY_W-1:0] t1_key_reg;
  reg [ADDR_W-1:0] t1_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      t1_valid_reg <= 1'b0;
    end else begin
      t1_valid_reg <= train_valid;
    end
  end

  always @(posedge clk) begin
    if (train_valid) begin
      t1_key_reg  <= train_key;
      t1_addr_reg <= train_addr;
    end
  end

  // T2 REGISTERS
  reg                  t2_valid_reg;
  reg  [    KEY_W-1:0] t2_key_reg;
  reg  [   ADDR_W-1:0] t2_addr_reg;
  reg  [          7:0] t2_tag_reg;
  reg  [ STRIDE_W-1:0] t2_stride_reg;
  reg  [          1:0] t2_stride_conf_reg;
  reg  [HISTORY_W-1:0] t2_history_reg;
  reg  [          1:0] t2_ctx_conf_reg;  // before the slot valid check
  reg  [          1:0] t2_chooser_reg;
  reg                  t2_ctx_write_reg;
  reg  [   SLOT_W-1:0] t2_write_slot_reg;
  reg  [   SLOT_W-1:0] t2_read_slot_reg;
  reg                  t2_same_slot_reg;

  // CONTEXT BYPASS REGISTERS
  reg                  ctx_bypass_valid_reg;
  reg  [   SLOT_W-1:0] ctx_bypass_slot_reg;
  reg  [   ADDR_W-1:0] ctx_bypass_addr_reg;

  // T1 ENTRY WITH BYPASS
  wire [          1:0] t1_bank = t1_key_reg[1:0];
  wire [          7:0] t1_index = t1_key_reg[9:2];
  wire [          7:0] t1_tag = t1_key_reg[17:10];
  wire [          9:0] t1_pc_bits = t1_key_reg[9:0];  // pc[11:2]
  reg  [  ENTRY_W-1:0] old_entry;
  reg                  old_valid;

  always @* begin
    old_entry = entry_read_data[t1_bank*ENTRY_W+:ENTRY_W];
    old_valid = entry_valid[{t1_bank, t1_index}];
    if (bypass_valid_reg && (bypass_bank_reg == t1_bank) && (bypass_index_reg == t1_index)) begin
      old_entry = bypass_data_reg;
      old_valid = 1'b1;
    end
    if (t2_valid_reg && (t2_key_reg[9:0] == t1_key_reg[9:0])) begin
      old_entry = entry_write_data;
      old_valid = 1'b1;
    end
  end

  // T1 UPDATE
  wire [ADDR_W-1:0] old_last = old_entry[`OOE_LAPE_LAST_MSB:`OOE_LAPE_LAST_LSB];
  wire [STRIDE_W-1:0] old_stride = old_entry[`OOE_LAPE_STRIDE_MSB:`OOE_LAPE_STRIDE_LSB];
  wire [1:0] old_stride_conf = old_entry[`OOE_LAPE_STRIDE_CONF_MSB:`OOE_LAPE_STRIDE_CONF_LSB];
  wire [HISTORY_W-1:0] old_history = old_entry[`OOE_LAPE_HISTORY_MSB:`OOE_LAPE_HISTORY_LSB];
  wire old_ctx_valid = old_entry[`OOE_LAPE_CTX_VALID];
  wire [ADDR_W-1:0] old_ctx_addr = old_entry[`OOE_LAPE_CTX_ADDR_MSB:`OOE_LAPE_CTX_ADDR_LSB];
  wire [1:0] old_ctx_conf = old_entry[`OOE_LAPE_CTX_CONF_MSB:`OOE_LAPE_CTX_CONF_LSB];
  wire [1:0] old_chooser = old_entry[`OOE_LAPE_CHOOSER_MSB:`OOE_LAPE_CHOOSER_LSB];

  wire hit = old_valid && (old_entry[`OOE_LAPE_TAG_MSB:`OOE_LAPE_TAG_LSB] == t1_tag);
  wire [ADDR_W-1:0] delta = t1_addr_reg - old_last;
  wire delta_fits = (delta[ADDR_W-1:STRIDE_W-1] == {(ADDR_W - STRIDE_W + 1) {1'b0}}) ||
      (delta[ADDR_W-1:STRIDE_W-1] == {(ADDR_W - STRIDE_W + 1) {1'b1}});
  wire stride_holds = hit && delta_fits && (delta[STRIDE_W-1:0] == old_stride);
  wire ctx_right = hit && old_ctx_valid && (old_ctx_addr == t1_addr_reg);

  wire [HISTORY_W-1:0] fold = t1_addr_reg[11:2] ^ t1_addr_reg[21:12] ^ t1_addr_reg[31:22] ^
      {2'b00, t1_addr_reg[39:32]};
  wire [HISTORY_W-1:0] new_history = hit ? ({old_history[7:0], 2'b00} ^ fold) : fold;
  wire [SLOT_W-1:0] write_slot = old_history ^ t1_pc_bits;
  wire [SLOT_W-1:0] read_slot = new_history ^ t1_pc_bits;

  reg [STRIDE_W-1:0] new_stride;
  reg [1:0] new_stride_conf;
  reg [1:0] new_ctx_conf;
  reg [1:0] new_chooser;

  // An instance that trains out of order, or a second time, says nothing
  // about the stride or the context address, so it moves last and leaves
  // the confidences and the chooser alone.
  wire unordered_hit = hit && !t1_ordered;

  always @* begin
    if (unordered_hit) begin
      new_stride = old_stride;
      new_stride_conf = old_stride_conf;
    end else if (stride_holds) begin
      new_stride = old_stride;
      new_stride_conf = (old_stride_conf == 2'd3) ? 2'd3 : old_stride_conf + 2'd1;
    end else begin
      new_stride = (hit && delta_fits) ? delta[STRIDE_W-1:0] : {STRIDE_W{1'b0}};
      new_stride_conf = 2'd0;
    end

    if (unordered_hit) begin
      new_ctx_conf = old_ctx_conf;
    end else if (ctx_right) begin
      new_ctx_conf = (old_ctx_conf == 2'd3) ? 2'd3 : old_ctx_conf + 2'd1;
    end else begin
      new_ctx_conf = 2'd0;
    end

    if (!hit) begin
      new_chooser = 2'd1;
    end else if (unordered_hit) begin
      new_chooser = old_chooser;
    end else if (ctx_right && !stride_holds) begin
      new_chooser = (old_chooser == 2'd3) ? 2'd3 : old_chooser + 2'd1;
    end else if (stride_holds && !ctx_right) begin
      new_chooser = (old_chooser == 2'd0) ? 2'd0 : old_chooser - 2'd1;
    end else begin
      new_chooser = old_chooser;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      t2_valid_reg <= 1'b0;
    end else begin
      t2_valid_reg <= t1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (t1_valid_reg) begin
      t2_key_reg         <= t1_key_reg;
      t2_addr_reg        <= t1_addr_reg;
      t2_tag_reg         <= t1_tag;
      t2_stride_reg      <= new_stride;
      t2_stride_conf_reg <= new_stride_conf;
      t2_history_reg     <= new_history;
      t2_ctx_conf_reg    <= new_ctx_conf;
      t2_chooser_reg     <= new_chooser;
      t2_ctx_write_reg   <= hit;
      t2_write_slot_reg  <= write_slot;
      t2_read_slot_reg   <= read_slot;
      t2_same_slot_reg   <= hit && (write_slot == read_slot);
    end
  end

  // CONTEXT TABLE
  reg  [`OOE_LAP_CONTEXT_DEPTH-1:0] ctx_valid_reg;
  wire [                ADDR_W-1:0] ctx_read_data;
  wire                              ctx_write = t2_valid_reg && t2_ctx_write_reg;

  ooe_ram_1r1w #(
      .DEPTH   (`OOE_LAP_CONTEXT_DEPTH),
      .WIDTH   (ADDR_W),
      .ADDR_W  (SLOT_W),
      .READ_REG(1)
  ) u_context (
      .clk       (clk),
      .write_en  (ctx_write),
      .write_addr(t2_write_slot_reg),
      .write_data(t2_addr_reg),
      .read_en   (t1_valid_reg),
      .read_addr (read_slot),
      .read_data (ctx_read_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_valid_reg <= {`OOE_LAP_CONTEXT_DEPTH{1'b0}};
    end else if (ctx_write) begin
      ctx_valid_reg[t2_write_slot_reg] <= 1'b1;
    end
  end

  // T2 CONTEXT SLOT WITH BYPASS
  reg              slot_valid;
  reg [ADDR_W-1:0] slot_addr;

  always @* begin
    slot_valid = ctx_valid_reg[t2_read_slot_reg];
    slot_addr  = ctx_read_data;
    if (ctx_bypass_valid_reg && (ctx_bypass_slot_reg == t2_read_slot_reg)) begin
      slot_valid = 1'b1;
      slot_addr  = ctx_bypass_addr_reg;
    end
    if (t2_same_slot_reg) begin
      slot_valid = 1'b1;
      slot_addr  = t2_addr_reg;
    end
  end

  // T2 ENTRY WRITE
  always @* begin
    entry_write_data = {ENTRY_W{1'b0}};
    entry_write_data[`OOE_LAPE_TAG_MSB:`OOE_LAPE_TAG_LSB] = t2_tag_reg;
    entry_write_data[`OOE_LAPE_LAST_MSB:`OOE_LAPE_LAST_LSB] = t2_addr_reg;
    entry_write_data[`OOE_LAPE_STRIDE_MSB:`OOE_LAPE_STRIDE_LSB] = t2_stride_reg;
    entry_write_data[`OOE_LAPE_STRIDE_CONF_MSB:`OOE_LAPE_STRIDE_CONF_LSB] = t2_stride_conf_reg;
    entry_write_data[`OOE_LAPE_HISTORY_MSB:`OOE_LAPE_HISTORY_LSB] = t2_history_reg;
    entry_write_data[`OOE_LAPE_CTX_VALID] = slot_valid;
    entry_write_data[`OOE_LAPE_CTX_ADDR_MSB:`OOE_LAPE_CTX_ADDR_LSB] =
        slot_valid ? slot_addr : {ADDR_W{1'b0}};
    entry_write_data[`OOE_LAPE_CTX_CONF_MSB:`OOE_LAPE_CTX_CONF_LSB] =
        slot_valid ? t2_ctx_conf_reg : 2'd0;
    entry_write_data[`OOE_LAPE_CHOOSER_MSB:`OOE_LAPE_CHOOSER_LSB] = t2_chooser_reg;
  end

  assign entry_write_valid = t2_valid_reg;
  assign entry_write_bank = t2_key_reg[1:0];
  assign entry_write_index = t2_key_reg[9:2];

  assign count_valid = t2_valid_reg;
  assign count_key = t2_key_reg;

  // BYPASS REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      bypass_valid_reg     <= 1'b0;
      ctx_bypass_valid_reg <= 1'b0;
    end else begin
      bypass_valid_reg     <= t2_valid_reg;
      ctx_bypass_valid_reg <= ctx_write;
    end
  end

  always @(posedge clk) begin
    if (t2_valid_reg) begin
      bypass_bank_reg  <= t2_key_reg[1:0];
      bypass_index_reg <= t2_key_reg[9:2];
      bypass_data_reg  <= entry_write_data;
    end
    if (ctx_write) begin
      ctx_bypass_slot_reg <= t2_write_slot_reg;
      ctx_bypass_addr_reg <= t2_addr_reg;
    end
  end

endmodule
