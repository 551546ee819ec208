// Reorder buffer, retire, traps, CSRs and the retire trace.
`include "ooe_defs.vh"

module ooe_commit #(
    parameter ROB_DEPTH = 128
) (
    input wire clk,
    input wire rst_n,

    // ALLOCATION, rename stage
    input  wire [               2:0] rob_alloc_count,
    output wire [`OOE_ROB_IDX_W-1:0] rob_tail,
    output wire [`OOE_ROB_IDX_W-1:0] rob_free_count,

    // WRITE, dispatch stage
    input wire [               `OOE_WIDTH-1:0] rob_write_valid,
    input wire [`OOE_WIDTH*`OOE_ROB_IDX_W-1:0] rob_write_idx,
    input wire [   `OOE_WIDTH*`OOE_ROBE_W-1:0] rob_write_entry,

    // COMPLETION
    input wire [                `OOE_NUM_CMPL-1:0] cmpl_valid,
    input wire [ `OOE_NUM_CMPL*`OOE_ROB_IDX_W-1:0] cmpl_rob,
    input wire [                `OOE_NUM_CMPL-1:0] cmpl_exc,
    input wire [   `OOE_NUM_CMPL*`OOE_CAUSE_W-1:0] cmpl_cause,
    input wire [      `OOE_NUM_CMPL*`OOE_XLEN-1:0] cmpl_tval,
    input wire [               `OOE_NUM_PORTS-1:0] issue_valid,
    input wire [`OOE_NUM_PORTS*`OOE_ROB_IDX_W-1:0] issue_rob,

    // ORDERING VIOLATION from the load-store unit
    input wire                      order_flush_valid,
    input wire [`OOE_ROB_IDX_W-1:0] order_flush_rob,

    // BRANCH KILL from the branch unit
    input wire                      kill_valid,
    input wire [`OOE_ROB_IDX_W-1:0] kill_rob,
    input wire [     `OOE_XLEN-1:0] kill_redirect_pc,

    // QUEUE ROWS STILL HOLDING A HEAD SLOT
    output wire [`OOE_WIDTH*`OOE_ROB_IDX_W-1:0] head_rob,
    input  wire [               `OOE_WIDTH-1:0] head_busy,
    input  wire                                 branch_fire_pending,

    // COMMIT-TIME FLUSH
    output wire flush_valid,

    // REDIRECT
    output wire                  m_redirect_valid,
    output wire [ `OOE_XLEN-1:0] m_redirect_pc,
    output wire [`OOE_RDR_W-1:0] m_redirect_reason,

    // HEAD, for ops that execute at the head
    output wire [`OOE_ROB_IDX_W-1:0] rob_head,
    output wire                      head_exec_enable,

    // COMMIT to rename and the load-store unit
    output wire [            `OOE_WIDTH-1:0] commit_valid,
    output wire [`OOE_WIDTH*`OOE_AREG_W-1:0] commit_rd,
    output wire [            `OOE_WIDTH-1:0] commit_dst_valid,
    output wire [`OOE_WIDTH*`OOE_PREG_W-1:0] commit_dst_preg,
    output wire [`OOE_WIDTH*`OOE_PREG_W-1:0] commit_stale_preg,
    output wire [                       2:0] commit_load_count,
    output wire [                       2:0] commit_store_count,

    // CSR ACCESS from ALU0, combinational
    input  wire                       csr_req_valid,
    input  wire [`OOE_CSR_ADDR_W-1:0] csr_req_addr,
    input  wire [    `OOE_FUNC_W-1:0] csr_req_func,
    input  wire [      `OOE_XLEN-1:0] csr_req_wdata,
    output wire [      `OOE_XLEN-1:0] csr_resp_rdata,
    output wire                       csr_resp_illegal,
    output wire [                7:0] spec_ctl,

    // MEMORY STATUS
    input  wire sq_drained,
    input  wire dcache_idle,
    output wire dcache_clean_req,
    input  wire dcache_clean_done,
    input  wire write_error_event,
    input  wire fill_error_event,

    // COUNTER EVENTS
    input wire [2:0] event_issue_count,         // issued ports, the selects of the cycle before
    input wire [7:0] event_reissue_count,
    input wire [5:0] event_misspeculate_count,
    input wire [2:0] event_hit_spec_count,
    input wire [2:0] event_predicted_count,
    input wire [1:0] event_predict_pass_count,
    input wire       event_order_flush,
    input wire [1:0] event_throttle_level,
    input wire       event_miss_stall,

    // TRACE SOURCES
    output wire [            `OOE_NUM_RF_TRACE-1:0] trace_rf_read_en,
    output wire [`OOE_NUM_RF_TRACE*`OOE_PREG_W-1:0] trace_rf_read_preg,
    input  wire [  `OOE_NUM_RF_TRACE*`OOE_XLEN-1:0] trace_rf_read_data,
    input  wire [      `OOE_WIDTH*`OOE_PADDR_W-1:0] lq_window_addr,
    input  wire [                 `OOE_WIDTH*2-1:0] lq_window_size,
    input  wire [      `OOE_WIDTH*`OOE_PADDR_W-1:0] sq_window_addr,
    input  wire [                 `OOE_WIDTH*2-1:0] sq_window_size,
    input  wire [         `OOE_WIDTH*`OOE_XLEN-1:0] sq_window_data,
    input  wire [                   `OOE_WIDTH-1:0] sq_window_write,

    // INTERRUPTS, TIME AND SLEEP
    input  wire                 irq_external,
    input  wire                 irq_timer,
    input  wire                 irq_software,
    input  wire [`OOE_XLEN-1:0] mtime,
    output wire                 sleep_request,
    output wire [         16:0] wake_mask,
    output wire                 bus_error_pending,

    // RETIRE TRACE
    output wire [             `OOE_WIDTH-1:0] m_trace_valid,
    output wire [   `OOE_WIDTH*`OOE_XLEN-1:0] m_trace_pc,
    output wire [   `OOE_WIDTH*`OOE_ILEN-1:0] m_trace_insn,
    output wire [           `OOE_WIDTH*2-1:0] m_trace_priv,
    output wire [             `OOE_WIDTH-1:0] m_trace_rd_valid,
    output wire [ `OOE_WIDTH*`OOE_AREG_W-1:0] m_trace_rd,
    output wire [   `OOE_WIDTH*`OOE_XLEN-1:0] m_trace_rd_value,
    output wire [             `OOE_WIDTH-1:0] m_trace_mem_valid,
    output wire [             `OOE_WIDTH-1:0] m_trace_mem_write,
    output wire [   `OOE_WIDTH*`OOE_XLEN-1:0] m_trace_mem_addr,
    output wire [           `OOE_WIDTH*2-1:0] m_trace_mem_size,
    output wire [   `OOE_WIDTH*`OOE_XLEN-1:0] m_trace_mem_wdata,
    output wire [             `OOE_WIDTH-1:0] m_trace_trap_valid,
    output wire [             `OOE_WIDTH-1:0] m_trace_trap_interrupt,
    output wire [`OOE_WIDTH*`OOE_CAUSE_W-1:0] m_trace_trap_cause,
    output wire [   `OOE_WIDTH*`OOE_XLEN-1:0] m_trace_trap_tval
);

  // ---------------------------------------------------------------------------
  // INTERNAL SIGNALS
  // ---------------------------------------------------------------------------
  wire [            `OOE_WIDTH-1:0] head_valid;
  wire [`OOE_WIDTH*`OOE_ROBE_W-1:0] head_entry;
  wire [            `OOE_WIDTH-1:0] head_order;
  reg  [`OOE_WIDTH*`OOE_ROBE_W-1:0] head_entry_ready;
  wire [             `OOE_XLEN-1:0] exc_tval;
  wire [            `OOE_WIDTH-1:0] retire_valid;
  wire [                       2:0] retire_count;
  wire                              trap_valid;
  wire                              trap_interrupt;
  wire [          `OOE_CAUSE_W-1:0] trap_cause;
  wire [             `OOE_XLEN-1:0] trap_tval;
  wire [             `OOE_XLEN-1:0] trap_pc;
  wire                              mret_valid;
  wire [                       1:0] priv;
  wire [             `OOE_XLEN-1:0] trap_base;
  wire [             `OOE_XLEN-1:0] irq_vector;
  wire [             `OOE_XLEN-1:0] mepc;
  wire                              irq_pending;
  wire [          `OOE_CAUSE_W-1:0] irq_cause;
  wire                              wake_pending;

  // ---------------------------------------------------------------------------
  // REORDER BUFFER
  // ---------------------------------------------------------------------------
  ooe_rob #(
      .ROB_DEPTH(ROB_DEPTH)
  ) u_rob (
      .clk            (clk),
      .rst_n          (rst_n),
      .rob_alloc_count(rob_alloc_count),
      .rob_tail       (rob_tail),
      .rob_free_count (rob_free_count),
      .rob_write_valid(rob_write_valid),
      .rob_write_idx  (rob_write_idx),
      .rob_write_entry(rob_write_entry),
      .cmpl_valid     (cmpl_valid),
      .cmpl_rob       (cmpl_rob),
      .cmpl_exc       (cmpl_exc),
      .cmpl_cause     (cmpl_cause),
      .cmpl_tval      (cmpl_tval),
      .issue_valid    (issue_valid),
      .issue_rob      (issue_rob),
      .order_valid    (order_flush_valid),
      .order_rob      (order_flush_rob),
      .kill_valid     (kill_valid),
      .kill_rob       (kill_rob),
      .flush_valid    (flush_valid),
      .retire_count   (retire_count),
      .rob_head       (rob_head),
      .head_valid     (head_valid),
      .head_entry     (head_entry),
      .head_order     (head_order),
      .exc_tval       (exc_tval)
  );

  // ---------------------------------------------------------------------------
  // HEAD SLOTS HELD BY QUEUE ROWS
  // ---------------------------------------------------------------------------
  // An op is complete for retirement only once its queue row has been removed, so
  // a slot whose row is still valid is shown to retire as not done. Nothing
  // retires while a removed branch waits to fire or in a branch-kill cycle,
  // because a branch held until its row was removed could otherwise retire with
  // the wrong path behind it before its kill.
  reg     [`OOE_WIDTH*`OOE_ROB_IDX_W-1:0] head_index;
  reg     [             `OOE_ROB_IDX_W:0] head_sum;
  integer                                 head_slot;

  always @* begin
    head_entry_ready = head_entry;
    for (head_slot = 0; head_slot < `OOE_WIDTH; head_slot = head_slot + 1) begin
      head_sum = {1'b0, rob_head} + head_slot[`OOE_ROB_IDX_W:0];
      if (head_sum >= ROB_DEPTH[`OOE_ROB_IDX_W:0]) begin
        head_sum = head_sum - ROB_DEPTH[`OOE_ROB_IDX_W:0];
      end
      head_index[head_slot*`OOE_ROB_IDX_W+:`OOE_ROB_IDX_W] = head_sum[`OOE_ROB_IDX_W-1:0];
      if (head_busy[head_slot] || kill_valid || branch_fire_pending) begin
        head_entry_ready[head_slot*`OOE_ROBE_W+`OOE_ROBE_DONE] = 1'b0;
      end
    end
  end

  assign head_rob = head_index;

  // ---------------------------------------------------------------------------
  // RETIRE
  // ---------------------------------------------------------------------------
  ooe_retire u_retire (
      .clk               (clk),
      .rst_n             (rst_n),
      .head_valid        (head_valid),
      .head_entry        (head_entry_ready),
      .head_order        (head_order),
      .exc_tval          (exc_tval),
      .kill_valid        (kill_valid),
      .kill_redirect_pc  (kill_redirect_pc),
      .priv              (priv),
      .irq_pending       (irq_pending),
      .irq_cause         (irq_cause),
      .wake_pending      (wake_pending),
      .trap_base         (trap_base),
      .irq_vector        (irq_vector),
      .mepc              (mepc),
      .sq_drained        (sq_drained),
      .dcache_idle       (dcache_idle),
      .dcache_clean_req  (dcache_clean_req),
      .dcache_clean_done (dcache_clean_done),
      .retire_valid      (retire_valid),
      .retire_count      (retire_count),
      .trap_valid        (trap_valid),
      .trap_interrupt    (trap_interrupt),
      .trap_cause        (trap_cause),
      .trap_tval         (trap_tval),
      .trap_pc           (trap_pc),
      .mret_valid        (mret_valid),
      .flush_valid       (flush_valid),
      .m_redirect_valid  (m_redirect_valid),
      .m_redirect_pc     (m_redirect_pc),
      .m_redirect_reason (m_redirect_reason),
      .head_exec_enable  (head_exec_enable),
      .sleep_request     (sleep_request),
      .commit_valid      (commit_valid),
      .commit_rd         (commit_rd),
      .commit_dst_valid  (commit_dst_valid),
      .commit_dst_preg   (commit_dst_preg),
      .commit_stale_preg (commit_stale_preg),
      .commit_load_count (commit_load_count),
      .commit_store_count(commit_store_count)
  );

  // ---------------------------------------------------------------------------
  // CSR FILE
  // ---------------------------------------------------------------------------
  // A CSR op executes only at the head, so the head entry's serialize bit
  // tells whether the access writes, including CSRRS/CSRRC with a zero value.
  ooe_csr u_csr (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .csr_req_valid           (csr_req_valid & ~flush_valid),
      .csr_req_addr            (csr_req_addr),
      .csr_req_func            (csr_req_func),
      .csr_req_wdata           (csr_req_wdata),
      .csr_req_write           (head_entry[`OOE_ROBE_SERIALIZE]),
      .csr_resp_rdata          (csr_resp_rdata),
      .csr_resp_illegal        (csr_resp_illegal),
      .retire_count            (retire_count),
      .trap_valid              (trap_valid),
      .trap_interrupt          (trap_interrupt),
      .trap_cause              (trap_cause),
      .trap_tval               (trap_tval),
      .trap_pc                 (trap_pc),
      .mret_valid              (mret_valid),
      .irq_external            (irq_external),
      .irq_timer               (irq_timer),
      .irq_software            (irq_software),
      .mtime                   (mtime),
      .write_error_event       (write_error_event),
      .fill_error_event        (fill_error_event),
      .event_issue_count       (event_issue_count),
      .event_reissue_count     (event_reissue_count),
      .event_misspeculate_count(event_misspeculate_count),
      .event_hit_spec_count    (event_hit_spec_count),
      .event_predicted_count   (event_predicted_count),
      .event_predict_pass_count(event_predict_pass_count),
      .event_order_flush       (event_order_flush),
      .event_throttle_level    (event_throttle_level),
      .event_miss_stall        (event_miss_stall),
      .priv                    (priv),
      .trap_base               (trap_base),
      .irq_vector              (irq_vector),
      .mepc                    (mepc),
      .irq_pending             (irq_pending),
      .irq_cause               (irq_cause),
      .wake_pending            (wake_pending),
      .wake_mask               (wake_mask),
      .bus_error_pending       (bus_error_pending),
      .spec_ctl                (spec_ctl)
  );

  // ---------------------------------------------------------------------------
  // TRACE
  // ---------------------------------------------------------------------------
  ooe_trace u_trace (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .retire_valid          (retire_valid),
      .head_entry            (head_entry),
      .priv                  (priv),
      .trap_valid            (trap_valid),
      .trap_interrupt        (trap_interrupt),
      .trap_cause            (trap_cause),
      .trap_tval             (trap_tval),
      .trace_rf_read_en      (trace_rf_read_en),
      .trace_rf_read_preg    (trace_rf_read_preg),
      .trace_rf_read_data    (trace_rf_read_data),
      .lq_window_addr        (lq_window_addr),
      .lq_window_size        (lq_window_size),
      .sq_window_addr        (sq_window_addr),
      .sq_window_size        (sq_window_size),
      .sq_window_data        (sq_window_data),
      .sq_window_write       (sq_window_write),
      .m_trace_valid         (m_trace_valid),
      .m_trace_pc            (m_trace_pc),
      .m_trace_insn          (m_trace_insn),
      .m_trace_priv          (m_trace_priv),
      .m_trace_rd_valid      (m_trace_rd_valid),
      .m_trace_rd            (m_trace_rd),
      .m_trace_rd_value      (m_trace_rd_value),
      .m_trace_mem_valid     (m_trace_mem_valid),
      .m_trace_mem_write     (m_trace_mem_write),
      .m_trace_mem_addr      (m_trace_mem_addr),
      .m_trace_mem_size      (m_trace_mem_size),
      .m_trace_mem_wdata     (m_trace_mem_wdata),
      .m_trace_trap_valid    (m_trace_trap_valid),
      .m_trace_trap_interrupt(m_trace_trap_interrupt),
      .m_trace_trap_cause    (m_trace_trap_cause),
      .m_trace_trap_tval     (m_trace_trap_tval)
  );

endmodule
