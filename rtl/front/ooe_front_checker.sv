// Assertions on the front end's dispatch handshake, register ownership and checkpoints.
`include "ooe_defs.vh"

module ooe_front_checker #(
    parameter NUM_AREGS = 32,
    parameter FL_DEPTH  = 128,
    parameter FL_PTR_W  = 8
) (
    input logic clk,
    input logic rst_n,

    // DISPATCH PORT AND RECOVERY
    input logic [   `OOE_WIDTH-1:0] s_dispatch_valid,
    input logic [   `OOE_WIDTH-1:0] s_dispatch_ready,
    input logic                     flush_valid,
    input logic                     kill_valid,
    input logic [`OOE_BRMASK_W-1:0] kill_mask,
    input logic [  `OOE_CKPT_W-1:0] kill_ckpt,
    input logic [`OOE_BRMASK_W-1:0] resolve_mask,

    // COMMIT
    input logic [            `OOE_WIDTH-1:0] commit_valid,
    input logic [            `OOE_WIDTH-1:0] commit_dst_valid,
    input logic [`OOE_WIDTH*`OOE_PREG_W-1:0] commit_dst_preg,

    // RENAME STATE
    input logic [  `OOE_PREG_W-1:0] rat        [    1:NUM_AREGS-1],
    input logic [  `OOE_PREG_W-1:0] rrat       [    1:NUM_AREGS-1],
    input logic [`OOE_NUM_CKPT-1:0] ckpt_valid,
    input logic [`OOE_BRMASK_W-1:0] ckpt_older [0:`OOE_NUM_CKPT-1],
    input logic                     ckpt_take,
    input logic [  `OOE_CKPT_W-1:0] ckpt_id,
    input logic [`OOE_BRMASK_W-1:0] branch_mask,

    // FREE LIST STATE
    input logic [`OOE_PREG_W-1:0] free_list  [0:FL_DEPTH-1],
    input logic [   FL_PTR_W-1:0] head,
    input logic [   FL_PTR_W-1:0] commit_head,
    input logic [   FL_PTR_W-1:0] tail,
    input logic [            2:0] pop_count,

    // PREDICTOR LOOKUP
    input logic [           `OOE_WIDTH-1:0] lookup_valid,
    input logic [`OOE_WIDTH*`OOE_DOP_W-1:0] lookup_op,
    input logic                             lookup_match,
    input logic [           `OOE_WIDTH-1:0] slot_memory,
    input logic [`OOE_WIDTH*`OOE_DOP_W-1:0] slot_op,

    // RENAME AND DISPATCH STAGES
    input logic [              `OOE_WIDTH-1:0] take,
    input logic [              `OOE_WIDTH-1:0] sb_alloc_valid,
    input logic [  `OOE_WIDTH*`OOE_PREG_W-1:0] sb_alloc_preg,
    input logic [              `OOE_WIDTH-1:0] rob_write_valid,
    input logic [              `OOE_WIDTH-1:0] iq0_insert_valid,
    input logic [              `OOE_WIDTH-1:0] iq1_insert_valid,
    input logic [              `OOE_WIDTH-1:0] mq_insert_valid,
    input logic [   `OOE_WIDTH*`OOE_MOP_W-1:0] insert_mop,
    input logic [`OOE_WIDTH*`OOE_BRMASK_W-1:0] insert_br_mask,
    input logic [                         5:0] iq0_free_count,
    input logic [                         5:0] iq1_free_count,
    input logic [                         5:0] mq_free_count
);

  localparam FL_INDEX_W = FL_PTR_W - 1;

  function automatic int count_ones(input logic [`OOE_WIDTH-1:0] bits);
    int n = 0;
    for (int i = 0; i < `OOE_WIDTH; i++) n += int'(bits[i]);
    return n;
  endfunction

  // Every register 1..159 is held exactly once by the retirement RAT or by the list between
  // the commit head and the tail.
  function automatic logic retirement_partition_ok();
    int held[`OOE_NUM_PREGS];
    logic [FL_PTR_W-1:0] span;
    logic [FL_INDEX_W-1:0] index;
    logic ok;
    for (int p = 0; p < `OOE_NUM_PREGS; p++) held[p] = 0;
    for (int a = 1; a < NUM_AREGS; a++) held[rrat[a]]++;
    span = tail - commit_head;
    for (int k = 0; k < FL_DEPTH; k++) begin
      index = commit_head[FL_INDEX_W-1:0] + k[FL_INDEX_W-1:0];
      if (k < int'(span)) held[free_list[index]]++;
    end
    ok = (held[0] == 0);
    for (int p = 1; p < `OOE_NUM_PREGS; p++) ok &= (held[p] == 1);
    return ok;
  endfunction

  // No two architectural registers share a physical register, and none of them is free.
  function automatic logic speculative_map_ok();
    int held[`OOE_NUM_PREGS];
    logic [FL_PTR_W-1:0] span;
    logic [FL_INDEX_W-1:0] index;
    logic ok;
    for (int p = 0; p < `OOE_NUM_PREGS; p++) held[p] = 0;
    for (int a = 1; a < NUM_AREGS; a++) held[rat[a]]++;
    span = tail - head;
    for (int k = 0; k < FL_DEPTH; k++) begin
      index = head[FL_INDEX_W-1:0] + k[FL_INDEX_W-1:0];
      if (k < int'(span)) held[free_list[index]]++;
    end
    ok = (held[0] == 0);
    for (int p = 1; p < `OOE_NUM_PREGS; p++) ok &= (held[p] <= 1);
    return ok;
  endfunction

  // The k-th committed destination of a cycle sits at commit head + k.
  function automatic logic commit_order_ok();
    logic ok = 1'b1;
    int k = 0;
    logic [FL_INDEX_W-1:0] index;
    for (int s = 0; s < `OOE_WIDTH; s++) begin
      if (commit_valid[s] && commit_dst_valid[s]) begin
        index = commit_head[FL_INDEX_W-1:0] + k[FL_INDEX_W-1:0];
        ok &= (free_list[index] == commit_dst_preg[s*`OOE_PREG_W+:`OOE_PREG_W]);
        k++;
      end
    end
    return ok;
  endfunction

  function automatic logic insert_masks_ok();
    logic ok = 1'b1;
    for (int s = 0; s < `OOE_WIDTH; s++) begin
      if (rob_write_valid[s]) begin
        ok &= ((insert_br_mask[s*`OOE_BRMASK_W+:`OOE_BRMASK_W] & ~ckpt_valid) == '0);
      end
    end
    return ok;
  endfunction

  // An allocated checkpoint's older set names only allocated checkpoints other than itself.
  function automatic logic older_sets_ok();
    logic ok = 1'b1;
    for (int c = 0; c < `OOE_NUM_CKPT; c++) begin
      if (ckpt_valid[c]) ok &= ((ckpt_older[c] & ~ckpt_valid) == '0) && !ckpt_older[c][c];
    end
    return ok;
  endfunction

  function automatic logic allocations_nonzero();
    logic ok = 1'b1;
    for (int s = 0; s < `OOE_WIDTH; s++) begin
      if (sb_alloc_valid[s]) ok &= (sb_alloc_preg[s*`OOE_PREG_W+:`OOE_PREG_W] != '0);
      if (rob_write_valid[s] && insert_mop[s*`OOE_MOP_W+`OOE_MOP_DST_VALID]) begin
        ok &= (insert_mop[s*`OOE_MOP_W+`OOE_MOP_DST_LSB+:`OOE_PREG_W] != '0);
      end
    end
    return ok;
  endfunction

  // ---------------------------------------------------------------------------
  // DISPATCH HANDSHAKE
  // ---------------------------------------------------------------------------
  a_ready_prefix :
  assert property (@(posedge clk) (s_dispatch_ready & (s_dispatch_ready + 1'b1)) == '0);

  a_valid_prefix :
  assume property (@(posedge clk) disable iff (!rst_n)
      (s_dispatch_valid & (s_dispatch_valid + 1'b1)) == '0);

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> s_dispatch_ready == '0);

  a_take_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) (take & (take + 1'b1)) == '0);

  a_dispatch_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rob_write_valid & (rob_write_valid + 1'b1)) == '0);

  a_no_rename_in_recovery :
  assert property (@(posedge clk) disable iff (!rst_n)
      (flush_valid || kill_valid) |-> (take == '0 && rob_write_valid == '0));

  a_inserts_in_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      (iq0_insert_valid | iq1_insert_valid | mq_insert_valid) == (rob_write_valid &
      (iq0_insert_valid | iq1_insert_valid | mq_insert_valid)));

  a_iq0_rows :
  assert property (@(posedge clk) disable iff (!rst_n) count_ones(
      iq0_insert_valid
  ) <= int'(iq0_free_count));

  a_iq1_rows :
  assert property (@(posedge clk) disable iff (!rst_n) count_ones(
      iq1_insert_valid
  ) <= int'(iq1_free_count));

  a_mq_rows :
  assert property (@(posedge clk) disable iff (!rst_n) count_ones(
      mq_insert_valid
  ) <= int'(mq_free_count));

  // ---------------------------------------------------------------------------
  // PREDICTOR LOOKUP
  // ---------------------------------------------------------------------------
  // A load, store or AMO is renamed in the slot its own lookup was made for, in the cycle
  // before, so every predictor answer and accept belongs to that op.
  for (genvar slot = 0; slot < `OOE_WIDTH; slot++) begin : g_lookup
    a_memory_after_match :
    assert property (@(posedge clk) disable iff (!rst_n)
        take[slot] && slot_memory[slot] |-> lookup_match);

    a_memory_looked_up :
    assert property (@(posedge clk) disable iff (!rst_n)
        take[slot] && slot_memory[slot] |-> $past(lookup_valid[slot]) &&
        ($past(lookup_op[slot*`OOE_DOP_W+:`OOE_DOP_W]) == slot_op[slot*`OOE_DOP_W+:`OOE_DOP_W]));
  end

  // ---------------------------------------------------------------------------
  // PHYSICAL REGISTERS
  // ---------------------------------------------------------------------------
  a_retirement_partition :
  assert property (@(posedge clk) disable iff (!rst_n) retirement_partition_ok());

  a_commit_span_full :
  assert property (@(posedge clk) disable iff (!rst_n) (tail - commit_head) == FL_PTR_W'(FL_DEPTH));

  a_speculative_map :
  assert property (@(posedge clk) disable iff (!rst_n) speculative_map_ok());

  a_pop_within_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      FL_PTR_W'(pop_count) <= FL_PTR_W'(tail - head));

  a_commit_order :
  assert property (@(posedge clk) disable iff (!rst_n) commit_order_ok());

  a_x0_never_renamed :
  assert property (@(posedge clk) disable iff (!rst_n) allocations_nonzero());

  // ---------------------------------------------------------------------------
  // CHECKPOINTS
  // ---------------------------------------------------------------------------
  a_take_free_checkpoint :
  assert property (@(posedge clk) disable iff (!rst_n)
      ckpt_take |-> (ckpt_id < `OOE_NUM_CKPT && !ckpt_valid[ckpt_id]));

  a_resolve_allocated :
  assert property (@(posedge clk) disable iff (!rst_n || flush_valid)
      (resolve_mask & ~ckpt_valid) == '0);

  a_kill_allocated :
  assert property (@(posedge clk) disable iff (!rst_n || flush_valid)
      kill_valid |-> (kill_mask == (`OOE_BRMASK_W'(1) << kill_ckpt) &&
      (kill_mask & ckpt_valid) != '0 && (kill_mask & resolve_mask) == '0));

  a_older_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      ckpt_take |-> (branch_mask & ~ckpt_valid) == '0);

  a_older_sets :
  assert property (@(posedge clk) disable iff (!rst_n) older_sets_ok());

  a_insert_masks_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) insert_masks_ok());

  a_freed_only_by_broadcast :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ((($past(
      ckpt_valid
  ) & ~ckpt_valid) & ~$past(
      resolve_mask
  )) == '0) || $past(
      flush_valid
  ) || $past(
      kill_valid
  ));

endmodule

bind ooe_front ooe_front_checker u_front_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_dispatch_valid(s_dispatch_valid),
    .s_dispatch_ready(s_dispatch_ready),
    .flush_valid     (flush_valid),
    .kill_valid      (kill_valid),
    .kill_mask       (kill_mask),
    .kill_ckpt       (kill_ckpt),
    .resolve_mask    (resolve_mask),
    .commit_valid    (commit_valid),
    .commit_dst_valid(commit_dst_valid),
    .commit_dst_preg (commit_dst_preg),
    .rat             (u_rename.rat_reg),
    .rrat            (u_rename.rrat_reg),
    .ckpt_valid      (u_rename.ckpt_valid_reg),
    .ckpt_older      (u_rename.ckpt_older_reg),
    .ckpt_take       (ckpt_take_valid),
    .ckpt_id         (ckpt_take_id),
    .branch_mask     (u_rename.branch_mask),
    .free_list       (u_free_list.list_reg),
    .head            (u_free_list.head_reg),
    .commit_head     (u_free_list.commit_head_reg),
    .tail            (u_free_list.tail_reg),
    .pop_count       (u_dispatch.pop_count),
    .lookup_valid    (lookup_valid),
    .lookup_op       (lookup_op),
    .lookup_match    (u_decode_buffer.lookup_match_reg),
    .slot_memory     (u_decode_buffer.slot_memory),
    .slot_op         (slot_op),
    .take            (u_dispatch.take),
    .sb_alloc_valid  (sb_alloc_valid),
    .sb_alloc_preg   (sb_alloc_preg),
    .rob_write_valid (rob_write_valid),
    .iq0_insert_valid(iq0_insert_valid),
    .iq1_insert_valid(iq1_insert_valid),
    .mq_insert_valid (mq_insert_valid),
    .insert_mop      (insert_mop),
    .insert_br_mask  (insert_br_mask),
    .iq0_free_count  (iq0_free_count),
    .iq1_free_count  (iq1_free_count),
    .mq_free_count   (mq_free_count)
);
