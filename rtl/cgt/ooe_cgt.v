// Collapsed graph table with its branch checkpoint copies.
`include "ooe_defs.vh"

module ooe_cgt #(
    parameter NUM_TAGS = 16,
    parameter TAG_W    = $clog2(NUM_TAGS)
) (
    input wire clk,
    input wire rst_n,

    // RENAME GROUP
    input  wire [           3:0] rename_valid,
    input  wire [          19:0] rename_rs1,
    input  wire [          19:0] rename_rs2,
    input  wire [           3:0] rename_rs1_valid,
    input  wire [           3:0] rename_rs2_valid,
    input  wire [          19:0] rename_rd,
    input  wire [           3:0] rename_rd_valid,
    input  wire [           3:0] rename_own_valid,
    input  wire [   4*TAG_W-1:0] rename_own_tag,
    input  wire [           3:0] rename_predicted,
    output wire [4*NUM_TAGS-1:0] source_vector,

    // CHECKPOINTS AND RECOVERY
    input wire                   checkpoint_valid,
    input wire [`OOE_CKPT_W-1:0] checkpoint_id,
    input wire                   kill_valid,
    input wire [`OOE_CKPT_W-1:0] kill_checkpoint,
    input wire                   flush_valid,

    // TAG RESOLUTION
    input wire [NUM_TAGS-1:0] tag_clear
);

  localparam NUM_SLOTS = 4;
  localparam REG_W = 5;
  localparam NUM_ENTRIES = 31;  // x1 to x31, x0 has no entry
  localparam TABLE_W = NUM_ENTRIES * NUM_TAGS;

  // TABLE STATE
  wire [TABLE_W-1:0] table_value;
  reg [TABLE_W-1:0] table_next;
  wire [TABLE_W-1:0] restore_value;
  wire [TABLE_W+NUM_TAGS-1:0] read_value = {table_value, {NUM_TAGS{1'b0}}};  // x0 reads empty

  // GROUP VECTORS
  reg [NUM_TAGS-1:0] slot_source[0:NUM_SLOTS-1];
  reg [NUM_TAGS-1:0] slot_write[0:NUM_SLOTS-1];
  reg [NUM_SLOTS-1:0] slot_writes;

  always @* begin : group_logic
    integer slot;
    integer older;
    reg [REG_W-1:0] rs1;
    reg [REG_W-1:0] rs2;
    reg [NUM_TAGS-1:0] rs1_vector;
    reg [NUM_TAGS-1:0] rs2_vector;
    reg [NUM_TAGS-1:0] own_vector;
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      rs1 = rename_rs1[slot*REG_W+:REG_W];
      rs2 = rename_rs2[slot*REG_W+:REG_W];
      slot_writes[slot] = rename_valid[slot] && rename_rd_valid[slot] &&
          (rename_rd[slot*REG_W+:REG_W] != {REG_W{1'b0}});

      // table read
      rs1_vector = read_value[rs1*NUM_TAGS+:NUM_TAGS];
      rs2_vector = read_value[rs2*NUM_TAGS+:NUM_TAGS];

      // in-group forwarding, youngest older writer last
      for (older = 0; older < slot; older = older + 1) begin
        if (slot_writes[older] && (rename_rd[older*REG_W+:REG_W] == rs1)) begin
          rs1_vector = slot_write[older];
        end
        if (slot_writes[older] && (rename_rd[older*REG_W+:REG_W] == rs2)) begin
          rs2_vector = slot_write[older];
        end
      end

      slot_source[slot] = ((rename_rs1_valid[slot] ? rs1_vector : {NUM_TAGS{1'b0}}) |
                           (rename_rs2_valid[slot] ? rs2_vector : {NUM_TAGS{1'b0}})) & ~tag_clear;

      own_vector = {NUM_TAGS{1'b0}};
      if (rename_own_valid[slot]) begin
        own_vector[rename_own_tag[slot*TAG_W+:TAG_W]] = 1'b1;
      end
      if (rename_own_valid[slot] && rename_predicted[slot]) begin
        slot_write[slot] = own_vector & ~tag_clear;
      end else begin
        slot_write[slot] = (slot_source[slot] | own_vector) & ~tag_clear;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NUM_SLOTS; g = g + 1) begin : g_source
      assign source_vector[g*NUM_TAGS+:NUM_TAGS] = slot_source[g];
    end
  endgenerate

  // NEXT TABLE
  // A kill restores the checkpoint and drops the group, and a flush wins over both.
  wire kill_restore = kill_valid && !flush_valid;
  wire group_update = !kill_valid && !flush_valid;
  reg [NUM_ENTRIES-1:0] entry_written;

  always @* begin : table_logic
    integer entry;
    integer slot;
    reg [REG_W-1:0] entry_id;
    for (entry = 0; entry < NUM_ENTRIES; entry = entry + 1) begin
      entry_id = entry[REG_W-1:0] + 1'b1;
      entry_written[entry] = 1'b0;
      table_next[entry*NUM_TAGS+:NUM_TAGS] = table_value[entry*NUM_TAGS+:NUM_TAGS] & ~tag_clear;
      for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
        if (slot_writes[slot] && (rename_rd[slot*REG_W+:REG_W] == entry_id)) begin
          entry_written[entry] = group_update;
          table_next[entry*NUM_TAGS+:NUM_TAGS] = slot_write[slot];
        end
      end
      if (!group_update) begin
        table_next[entry*NUM_TAGS+:NUM_TAGS] = table_value[entry*NUM_TAGS+:NUM_TAGS] & ~tag_clear;
      end
    end
  end

  // ENTRY REGISTERS
  generate
    for (g = 0; g < NUM_ENTRIES; g = g + 1) begin : g_entry
      reg  [NUM_TAGS-1:0] vector_reg;
      wire [NUM_TAGS-1:0] vector_next;
      wire                vector_enable;

      assign vector_next = kill_restore ? restore_value[g*NUM_TAGS+:NUM_TAGS] :
          table_next[g*NUM_TAGS+:NUM_TAGS];
      assign vector_enable = flush_valid || kill_valid || entry_written[g] || |(vector_reg & tag_clear);

      always @(posedge clk) begin
        if (!rst_n || flush_valid) begin
          vector_reg <= {NUM_TAGS{1'b0}};
        end else if (vector_enable) begin
          vector_reg <= vector_next;
        end
      end

      assign table_value[g*NUM_TAGS+:NUM_TAGS] = vector_reg;
    end
  endgenerate

  // CHECKPOINT COPIES
  // A copy is written only when it is captured. The columns cleared since the
  // capture are kept in a mask beside it and removed on restore, so the copy
  // bits need no clear gate and load only through their own clock gate.
  wire [`OOE_NUM_CKPT*TABLE_W-1:0] checkpoint_copy;
  wire [`OOE_NUM_CKPT*NUM_TAGS-1:0] checkpoint_mask;
  wire capture_valid = checkpoint_valid && group_update;

  generate
    for (g = 0; g < `OOE_NUM_CKPT; g = g + 1) begin : g_checkpoint
      reg  [ TABLE_W-1:0] copy_reg;  // guarded by the mask, not reset
      reg  [NUM_TAGS-1:0] mask_reg;
      wire                capture = capture_valid && (checkpoint_id == g);
      wire                copy_clk;

      ooe_clock_gate u_copy_gate (
          .clk        (clk),
          .enable     (capture),
          .test_enable(1'b0),
          .gated_clk  (copy_clk)
      );

      always @(posedge copy_clk) begin
        copy_reg <= table_next;
      end

      // A flush or reset masks every column, which empties the copy.
      always @(posedge clk) begin
        if (!rst_n || flush_valid) begin
          mask_reg <= {NUM_TAGS{1'b1}};
        end else if (capture) begin
          mask_reg <= {NUM_TAGS{1'b0}};
        end else if (|tag_clear) begin
          mask_reg <= mask_reg | tag_clear;
        end
      end

      assign checkpoint_copy[g*TABLE_W+:TABLE_W]   = copy_reg;
      assign checkpoint_mask[g*NUM_TAGS+:NUM_TAGS] = mask_reg;
    end
  endgenerate

  // RESTORE MUX
  wire [NUM_TAGS-1:0] restore_mask = checkpoint_mask[kill_checkpoint*NUM_TAGS+:NUM_TAGS] | tag_clear;
  assign restore_value = checkpoint_copy[kill_checkpoint*TABLE_W+:TABLE_W] &
      ~{NUM_ENTRIES{restore_mask}};

endmodule
