// Bound assertions for the reorder buffer, retire, flush and trace rules.
`include "ooe_defs.vh"

module ooe_commit_checker #(
    parameter ROB_DEPTH = 128
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [                          2:0] rob_alloc_count,
    input logic [           `OOE_ROB_IDX_W-1:0] rob_free_count,
    input logic [               `OOE_WIDTH-1:0] rob_write_valid,
    input logic [`OOE_WIDTH*`OOE_ROB_IDX_W-1:0] rob_write_idx,
    input logic                                 kill_valid,
    input logic [           `OOE_ROB_IDX_W-1:0] kill_rob,
    input logic                                 flush_valid,
    input logic                                 m_redirect_valid,
    input logic [           `OOE_ROB_IDX_W-1:0] rob_head,
    input logic                                 head_exec_enable,
    input logic [               `OOE_WIDTH-1:0] head_valid,
    input logic [   `OOE_WIDTH*`OOE_ROBE_W-1:0] head_entry,
    input logic [               `OOE_WIDTH-1:0] commit_valid,
    input logic [                          2:0] retire_count,
    input logic                                 trap_valid,
    input logic                                 trap_interrupt,
    input logic                                 sleep_request,
    input logic                                 sq_drained,
    input logic                                 dcache_idle,
    input logic                                 dcache_clean_req,
    input logic                                 dcache_clean_done,
    input logic [               `OOE_WIDTH-1:0] m_trace_valid,
    input logic [               `OOE_WIDTH-1:0] m_trace_trap_valid,
    input logic [               `OOE_WIDTH-1:0] head_order,
    input logic [               `OOE_RDR_W-1:0] m_redirect_reason,
    input logic [                `OOE_XLEN-1:0] m_redirect_pc,
    input logic [               `OOE_WIDTH-1:0] bank_read_en,
    input logic [`OOE_WIDTH*$clog2(ROB_DEPTH/`OOE_WIDTH)-1:0] bank_read_row
);

  localparam IDX_W = `OOE_ROB_IDX_W;
  localparam ROW_W = $clog2(ROB_DEPTH / `OOE_WIDTH);

  function automatic logic is_prefix(input logic [`OOE_WIDTH-1:0] bits);
    return (bits & (bits + 1'b1)) == '0;
  endfunction

  function automatic int unsigned age(input logic [IDX_W-1:0] idx, input logic [IDX_W-1:0] head);
    return (idx >= head) ? int'(idx - head) : int'(idx) + ROB_DEPTH - int'(head);
  endfunction

  // ---------------------------------------------------------------------------
  // HEAD STATUS
  // ---------------------------------------------------------------------------
  logic [`OOE_WIDTH-1:0] head_done;
  logic [`OOE_WIDTH-1:0] head_exc;
  logic [`OOE_WIDTH-1:0] commit_past_kill;

  always_comb begin
    for (int slot = 0; slot < `OOE_WIDTH; slot++) begin
      head_done[slot] = head_entry[slot*`OOE_ROBE_W+`OOE_ROBE_DONE];
      head_exc[slot] = head_entry[slot*`OOE_ROBE_W+`OOE_ROBE_EXC];
      commit_past_kill[slot] = commit_valid[slot] && kill_valid && (slot > age(kill_rob, rob_head));
    end
  end

  // head_exec_enable seen for a head-only op (CSR, LR, SC, AMO) at the head
  logic exec_seen;
  logic head_only_at_head;

  assign head_only_at_head = head_valid[0] &&
      ((head_entry[`OOE_ROBE_OPC_MSB:`OOE_ROBE_OPC_LSB] == `OOE_OPC_CSR) ||
       (head_entry[`OOE_ROBE_OPC_MSB:`OOE_ROBE_OPC_LSB] == `OOE_OPC_AMO));

  always_ff @(posedge clk) begin
    if (!rst_n || flush_valid || (retire_count != 3'd0)) begin
      exec_seen <= 1'b0;
    end else if (head_exec_enable && head_only_at_head) begin
      exec_seen <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // RETIRE
  // ---------------------------------------------------------------------------
  a_commit_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) is_prefix(commit_valid));

  a_commit_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      (commit_valid & ~(head_valid & head_done & ~head_exc)) == '0);

  a_retire_count :
  assert property (@(posedge clk) disable iff (!rst_n) retire_count == 3'($countones(
      commit_valid
  )));

  a_commit_not_past_kill :
  assert property (@(posedge clk) disable iff (!rst_n) commit_past_kill == '0);

  a_trap_alone :
  assert property (@(posedge clk) disable iff (!rst_n) trap_valid |-> commit_valid == '0);

  a_trap_at_valid_head :
  assert property (@(posedge clk) disable iff (!rst_n) trap_valid |-> head_valid[0]);

  // ---------------------------------------------------------------------------
  // FLUSH AND HEAD HANDLING
  // ---------------------------------------------------------------------------
  a_flush_after_trap :
  assert property (@(posedge clk) disable iff (!rst_n) trap_valid |=> flush_valid);

  a_nothing_during_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_valid |-> (commit_valid == '0) && !trap_valid);

  a_nothing_during_sleep :
  assert property (@(posedge clk) disable iff (!rst_n)
      sleep_request |-> (commit_valid == '0) && !trap_valid);

  a_flush_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_valid && !sleep_request |=> !flush_valid);

  a_no_irq_after_exec_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
      trap_valid && trap_interrupt |-> !exec_seen && !head_exec_enable);

  a_exec_enable_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      exec_seen && !flush_valid && (retire_count == 3'd0) |-> head_exec_enable);

  // head ops that retire alone, each under its own condition
  logic [`OOE_OPC_W-1:0] head_opc;
  logic [`OOE_FUNC_W-1:0] head_func;
  logic head_serialize;
  logic head_special;

  assign head_opc = head_entry[`OOE_ROBE_OPC_MSB:`OOE_ROBE_OPC_LSB];
  assign head_func = head_entry[`OOE_ROBE_FUNC_MSB:`OOE_ROBE_FUNC_LSB];
  assign head_serialize = head_entry[`OOE_ROBE_SERIALIZE];
  assign head_special = (head_opc == `OOE_OPC_SYSTEM) || (head_opc == `OOE_OPC_FENCE) ||
      (head_opc == `OOE_OPC_FENCE_I) || head_serialize;

  a_special_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid[0] && head_special |-> commit_valid[`OOE_WIDTH-1:1] == '0);

  a_fence_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid[0] && (head_opc == `OOE_OPC_FENCE) |-> sq_drained);

  a_wfi_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid[0] && (head_opc == `OOE_OPC_SYSTEM) && (head_func == `OOE_SYS_WFI)
      |-> sq_drained && dcache_idle ##1 flush_valid && sleep_request);

  a_fence_i_cleaned :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid[0] && (head_opc == `OOE_OPC_FENCE_I) |-> dcache_clean_req && dcache_clean_done
      ##1 flush_valid);

  a_serialize_flushes :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid[0] && head_serialize |=> flush_valid);

  a_no_ecall_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid[0] && (head_opc == `OOE_OPC_SYSTEM) |->
      (head_func == `OOE_SYS_MRET) || (head_func == `OOE_SYS_WFI));

  // ORDERING FLUSH: a marked op never retires, and its flush refetches its own pc
  for (genvar slot = 0; slot < `OOE_WIDTH; slot++) begin : g_order
    a_marked_not_retired :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_order[slot] |-> !commit_valid[slot]);
  end

  logic [`OOE_XLEN-1:0] head_pc_past;
  logic order_taken;
  always_ff @(posedge clk) begin
    head_pc_past <= head_entry[`OOE_ROBE_PC_LSB+:`OOE_XLEN];
    order_taken  <= rst_n && !flush_valid && !trap_valid && !sleep_request && head_valid[0] &&
        head_order[0] && head_done[0] && !head_exc[0] && (retire_count == 3'd0);
  end

  a_order_flush_to_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_valid && m_redirect_valid && (m_redirect_reason == `OOE_RDR_ORDER) |->
      order_taken && (m_redirect_pc == head_pc_past));

  a_clean_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dcache_clean_req && !dcache_clean_done |=> dcache_clean_req);

  a_no_redirect_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_redirect_valid);

  // ---------------------------------------------------------------------------
  // ALLOCATION AND WRITES
  // ---------------------------------------------------------------------------
  a_alloc_within_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !kill_valid && !flush_valid |-> 8'(rob_alloc_count) <= rob_free_count);

  a_free_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rob_free_count) <= ROB_DEPTH);

  for (genvar slot = 0; slot < `OOE_WIDTH; slot++) begin : g_write
    a_write_index_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        rob_write_valid[slot] |-> int'(rob_write_idx[slot*IDX_W+:IDX_W]) < ROB_DEPTH);
  end

  // ---------------------------------------------------------------------------
  // ENTRY BANK READS
  // ---------------------------------------------------------------------------
  // A bank's read register holds while its read enable is low, which is
  // exact only if the row has not moved.
  for (genvar bank = 0; bank < `OOE_WIDTH; bank++) begin : g_bank_read
    a_bank_read_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        !bank_read_en[bank] |->
        bank_read_row[bank*ROW_W+:ROW_W] == $past(bank_read_row[bank*ROW_W+:ROW_W]));
  end

  // ---------------------------------------------------------------------------
  // TRACE
  // ---------------------------------------------------------------------------
  a_trace_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) is_prefix(m_trace_valid));

  a_trace_trap_in_valid_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (m_trace_trap_valid & ~m_trace_valid) == '0);

  a_trace_trap_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((m_trace_trap_valid << 1) & m_trace_valid) == '0);

  a_trace_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> m_trace_valid == '0);

endmodule

bind ooe_commit ooe_commit_checker #(
    .ROB_DEPTH(ROB_DEPTH)
) u_commit_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .rob_alloc_count   (rob_alloc_count),
    .rob_free_count    (rob_free_count),
    .rob_write_valid   (rob_write_valid),
    .rob_write_idx     (rob_write_idx),
    .kill_valid        (kill_valid),
    .kill_rob          (kill_rob),
    .flush_valid       (flush_valid),
    .m_redirect_valid  (m_redirect_valid),
    .rob_head          (rob_head),
    .head_exec_enable  (head_exec_enable),
    .head_valid        (head_valid),
    .head_entry        (head_entry),
    .commit_valid      (commit_valid),
    .retire_count      (retire_count),
    .trap_valid        (trap_valid),
    .trap_interrupt    (trap_interrupt),
    .sleep_request     (sleep_request),
    .sq_drained        (sq_drained),
    .dcache_idle       (dcache_idle),
    .dcache_clean_req  (dcache_clean_req),
    .dcache_clean_done (dcache_clean_done),
    .m_trace_valid     (m_trace_valid),
    .m_trace_trap_valid(m_trace_trap_valid),
    .head_order        (head_order),
    .m_redirect_reason (m_redirect_reason),
    .m_redirect_pc     (m_redirect_pc),
    .bank_read_en      (u_rob.bank_read_en),
    .bank_read_row     (u_rob.bank_read_row)
);
