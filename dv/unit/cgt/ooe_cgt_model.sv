package ooe_cgt_model_pkg;

  localparam int SLOTS = 4;
  localparam int AREGS = 32;
  localparam int CHECKPOINTS = 12;

  // one rename slot as the CGT sees it
  typedef struct {
    bit       valid;
    bit [4:0] rs1;
    bit       rs1_valid;
    bit [4:0] rs2;
    bit       rs2_valid;
    bit [4:0] rd;
    bit       rd_valid;
    bit       own_valid;
    int       own_tag;
    bit       predicted;
  } cgt_slot_t;

  class ooe_cgt_model #(
      int NUM_TAGS = 16
  );

    typedef bit [NUM_TAGS-1:0] vector_t;

    vector_t table_entry[AREGS];
    vector_t checkpoint_entry[CHECKPOINTS][AREGS];

    function new();
      reset();
    endfunction

    function void reset();
      foreach (table_entry[reg_index]) table_entry[reg_index] = '0;
      foreach (checkpoint_entry[ckpt, reg_index]) checkpoint_entry[ckpt][reg_index] = '0;
    endfunction

    // Sources of a slot see earlier slots of the same group and this cycle's clear.
    function void rename_group(input cgt_slot_t slot[SLOTS], input vector_t clear,
                               output vector_t source_vector[SLOTS]);
      vector_t working [AREGS];
      vector_t written;
      working = table_entry;
      for (int index = 0; index < SLOTS; index++) begin
        source_vector[index] = '0;
        if (!slot[index].valid) continue;
        if (slot[index].rs1_valid) source_vector[index] |= working[slot[index].rs1];
        if (slot[index].rs2_valid) source_vector[index] |= working[slot[index].rs2];
        source_vector[index] &= ~clear;
        if (!slot[index].rd_valid || slot[index].rd == 5'd0) continue;
        if (!slot[index].own_valid) written = source_vector[index];
        else if (slot[index].predicted) written = vector_t'(1) << slot[index].own_tag;
        else written = source_vector[index] | (vector_t'(1) << slot[index].own_tag);
        working[slot[index].rd] = written;
      end
      for (int reg_index = 0; reg_index < AREGS; reg_index++) begin
        table_entry[reg_index] = working[reg_index] & ~clear;
      end
      table_entry[0] = '0;
    endfunction

    // One clock of the table: flush wins over kill, and kill over rename.
    function void step(input cgt_slot_t slot[SLOTS], input bit checkpoint_valid,
                       input int checkpoint_id, input bit kill_valid, input int kill_checkpoint,
                       input bit flush_valid, input vector_t clear,
                       output vector_t source_vector[SLOTS]);
      foreach (source_vector[index]) source_vector[index] = '0;
      if (flush_valid) begin
        reset();
        return;
      end

      if (kill_valid) begin
        for (int reg_index = 0; reg_index < AREGS; reg_index++) begin
          table_entry[reg_index] = checkpoint_entry[kill_checkpoint][reg_index] & ~clear;
        end
      end else begin
        rename_group(slot, clear, source_vector);
      end

      foreach (checkpoint_entry[ckpt, reg_index]) begin
        checkpoint_entry[ckpt][reg_index] &= ~clear;
      end
      if (checkpoint_valid && !kill_valid) checkpoint_entry[checkpoint_id] = table_entry;
    endfunction

    function vector_t entry(int reg_index);
      return table_entry[reg_index];
    endfunction

    function vector_t checkpoint(int ckpt, int reg_index);
      return checkpoint_entry[ckpt][reg_index];
    endfunction

  endclass

endpackage
