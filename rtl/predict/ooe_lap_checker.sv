// Bank grants, training priority and in-flight records of the load-address predictor.
`include "ooe_lap_defs.vh"

module ooe_lap_checker (
    input wire          clk,
    input wire          rst_n,
    input wire [   3:0] lookup_valid,
    input wire [ 255:0] lookup_pc,
    input wire [   3:0] predict_valid,
    input wire          train_valid,
    input wire [   1:0] train_bank,
    input wire [   7:0] train_index,
    input wire          kill_valid,
    input wire          flush_valid,
    input wire [   3:0] lookup_grant,
    input wire [   3:0] bank_read,
    input wire [   7:0] record_valid,
    input wire [ 143:0] record_keys,
    input wire [  55:0] record_accepted,
    input wire [  55:0] restore_accepted,
    input wire [   7:0] restore_stale,
    input wire          entry_write_valid,
    input wire [   9:0] entry_write_slot,
    input wire [1023:0] entry_valid
);

  localparam NUM_RECORDS = `OOE_LAP_RECORDS;
  localparam KEY_W = `OOE_LAP_KEY_W;

  // SAME-BANK GRANTS
  reg training_lost;
  reg index_split;
  reg duplicate_key;

  always @* begin : grant_logic
    integer slot;
    integer other;
    reg [1:0] slot_bank;
    reg [7:0] slot_index;
    training_lost = 1'b0;
    index_split   = 1'b0;
    for (slot = 0; slot < 4; slot = slot + 1) begin
      slot_bank  = lookup_pc[slot*64+2+:2];
      slot_index = lookup_pc[slot*64+4+:8];
      if (lookup_grant[slot]) begin
        if (train_valid && (train_bank == slot_bank) && (train_index != slot_index)) begin
          training_lost = 1'b1;
        end
        for (other = 0; other < 4; other = other + 1) begin
          if (lookup_grant[other] && (lookup_pc[other*64+2+:2] == slot_bank) &&
              (lookup_pc[other*64+4+:8] != slot_index)) begin
            index_split = 1'b1;
          end
        end
      end
    end

    duplicate_key = 1'b0;
    for (slot = 0; slot < NUM_RECORDS; slot = slot + 1) begin
      for (other = slot + 1; other < NUM_RECORDS; other = other + 1) begin
        if (record_valid[slot] && record_valid[other] &&
            (record_keys[slot*KEY_W+:KEY_W] == record_keys[other*KEY_W+:KEY_W])) begin
          duplicate_key = 1'b1;
        end
      end
    end
  end

  function automatic bit grant_banks_read(input bit [3:0] grant, input bit [255:0] pc,
                                          input bit [3:0] read);
    for (int slot = 0; slot < 4; slot++) begin
      if (grant[slot] && !read[pc[slot*64+2+:2]]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // BANK READ PORT
  a_training_wins :
  assert property (@(posedge clk) disable iff (!rst_n) !training_lost)
  else $error("lookup granted another index of a bank that a training reads");

  a_grant_one_index_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !index_split)
  else $error("lookups granted two indexes of one bank");

  // A bank read register holds in a cycle with no read, so every granted
  // lookup and every training must load the register of its own bank.
  a_grant_loads_bank :
  assert property (@(posedge clk) disable iff (!rst_n) grant_banks_read(
      lookup_grant, lookup_pc, bank_read
  ))
  else $error("granted lookup whose bank read register holds");

  a_training_loads_bank :
  assert property (@(posedge clk) disable iff (!rst_n) train_valid |-> bank_read[train_bank])
  else $error("training whose bank read register holds");

  a_grant_needs_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) (lookup_grant & ~lookup_valid) == 4'd0)
  else $error("grant without a lookup");

  // PREDICTIONS
  a_predict_after_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (predict_valid & ~$past(
      lookup_valid &{4{!flush_valid}}
  )) == 4'd0)
  else $error("prediction without a lookup in the cycle before");

  a_predict_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (predict_valid & ~$past(
      lookup_grant
  )) == 4'd0)
  else $error("prediction for a slot that had no bank read");

  // IN-FLIGHT RECORDS
  a_record_keys_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate_key)
  else $error("two in-flight records hold one load");

  a_records_flushed :
  assert property (@(posedge clk) disable iff (!rst_n) flush_valid |=> record_valid == 8'd0)
  else $error("in-flight record survives a flush");

  // BRANCH KILL
  a_kill_restores_counts :
  assert property (@(posedge clk) disable iff (!rst_n) kill_valid && !flush_valid |=>
      record_accepted == $past(
      restore_accepted
  ))
  else $error("accept counts differ from the killed checkpoint's copy");

  a_kill_drops_stale :
  assert property (@(posedge clk) disable iff (!rst_n) kill_valid && !flush_valid |=>
      (record_valid & $past(
      restore_stale
  )) == 8'd0)
  else $error("record allocated after the killed checkpoint survives the kill");

  // TRAINING WRITE
  a_entry_valid_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) entry_write_valid |=> entry_valid[$past(
      entry_write_slot
  )])
  else $error("trained entry not marked valid");

endmodule

bind ooe_lap ooe_lap_checker u_lap_checker (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_valid(lookup_valid),
    .lookup_pc(lookup_pc),
    .predict_valid(predict_valid),
    .train_valid(train_valid),
    .train_bank(train_pc[3:2]),
    .train_index(train_pc[11:4]),
    .kill_valid(kill_valid),
    .flush_valid(flush_valid),
    .lookup_grant(lookup_grant),
    .bank_read(bank_read),
    .record_valid(record_valid_reg),
    .record_keys({
      record_key_reg[7],
      record_key_reg[6],
      record_key_reg[5],
      record_key_reg[4],
      record_key_reg[3],
      record_key_reg[2],
      record_key_reg[1],
      record_key_reg[0]
    }),
    .record_accepted({
      record_accepted_reg[7],
      record_accepted_reg[6],
      record_accepted_reg[5],
      record_accepted_reg[4],
      record_accepted_reg[3],
      record_accepted_reg[2],
      record_accepted_reg[1],
      record_accepted_reg[0]
    }),
    .restore_accepted(restore_accepted),
    .restore_stale(restore_stale),
    .entry_write_valid(entry_write_valid),
    .entry_write_slot({entry_write_bank, entry_write_index}),
    .entry_valid(entry_valid_reg)
);
