// Retire decision, head handling, traps and the commit-time flush.
`include "ooe_defs.vh"

module ooe_retire (
    input wire clk,
    input wire rst_n,

    // HEAD WINDOW
    input wire [            `OOE_WIDTH-1:0] head_valid,
    input wire [`OOE_WIDTH*`OOE_ROBE_W-1:0] head_entry,
    input wire [            `OOE_WIDTH-1:0] head_order,
    input wire [             `OOE_XLEN-1:0] exc_tval,

    // BRANCH KILL
    input wire                 kill_valid,
    input wire [`OOE_XLEN-1:0] kill_redirect_pc,

    // CSR STATE
    input wire [             1:0] priv,
    input wire                    irq_pending,
    input wire [`OOE_CAUSE_W-1:0] irq_cause,
    input wire                    wake_pending,
    input wire [   `OOE_XLEN-1:0] trap_base,
    input wire [   `OOE_XLEN-1:0] irq_vector,
    input wire [   `OOE_XLEN-1:0] mepc,

    // MEMORY STATUS
    input  wire sq_drained,
    input  wire dcache_idle,
    output wire dcache_clean_req,
    input  wire dcache_clean_done,

    // RETIRE AND TRAP
    output wire [  `OOE_WIDTH-1:0] retire_valid,
    output wire [             2:0] retire_count,
    output wire                    trap_valid,
    output wire                    trap_interrupt,
    output wire [`OOE_CAUSE_W-1:0] trap_cause,
    output wire [   `OOE_XLEN-1:0] trap_tval,
    output wire [   `OOE_XLEN-1:0] trap_pc,
    output wire                    mret_valid,

    // FLUSH AND REDIRECT
    output wire                  flush_valid,
    output wire                  m_redirect_valid,
    output wire [ `OOE_XLEN-1:0] m_redirect_pc,
    output wire [`OOE_RDR_W-1:0] m_redirect_reason,

    // HEAD EXECUTION AND SLEEP
    output wire head_exec_enable,
    output wire sleep_request,

    // COMMIT
    output wire [            `OOE_WIDTH-1:0] commit_valid,
    output wire [`OOE_WIDTH*`OOE_AREG_W-1:0] commit_rd,
    output wire [            `OOE_WIDTH-1:0] commit_dst_valid,
    output wire [`OOE_WIDTH*`OOE_PREG_W-1:0] commit_dst_preg,
    output wire [`OOE_WIDTH*`OOE_PREG_W-1:0] commit_stale_preg,
    output wire [                       2:0] commit_load_count,
    output wire [                       2:0] commit_store_count
);

  integer slot;

  // ---------------------------------------------------------------------------
  // HEAD FIELDS
  // ---------------------------------------------------------------------------
  reg [`OOE_WIDTH-1:0] slot_done;
  reg [`OOE_WIDTH-1:0] slot_exc;
  reg [`OOE_WIDTH-1:0] slot_special;
  reg [`OOE_WIDTH-1:0] slot_plain;
  reg [`OOE_WIDTH-1:0] slot_is_load;
  reg [`OOE_WIDTH-1:0] slot_is_store;
  reg [`OOE_OPC_W-1:0] slot_opc;

  always @(*) begin
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      slot_opc = head_entry[slot*`OOE_ROBE_W+`OOE_ROBE_OPC_LSB+:`OOE_OPC_W];
      slot_done[slot] = head_entry[slot*`OOE_ROBE_W+`OOE_ROBE_DONE];
      slot_exc[slot] = head_entry[slot*`OOE_ROBE_W+`OOE_ROBE_EXC];
      slot_is_load[slot] = head_entry[slot*`OOE_ROBE_W+`OOE_ROBE_IS_LOAD];
      slot_is_store[slot] = head_entry[slot*`OOE_ROBE_W+`OOE_ROBE_IS_STORE];
      slot_special[slot] = (slot_opc == `OOE_OPC_SYSTEM) || (slot_opc == `OOE_OPC_FENCE) ||
          (slot_opc == `OOE_OPC_FENCE_I) || head_entry[slot*`OOE_ROBE_W+`OOE_ROBE_SERIALIZE];
      slot_plain[slot] = head_valid[slot] & slot_done[slot] & ~slot_exc[slot] &
          ~slot_special[slot] & ~head_order[slot];
    end
  end

  wire [`OOE_XLEN-1:0] head_pc = head_entry[`OOE_ROBE_PC_LSB+:`OOE_XLEN];
  wire [`OOE_ILEN-1:0] head_insn = head_entry[`OOE_ROBE_INSN_LSB+:`OOE_ILEN];
  wire [`OOE_OPC_W-1:0] head_opc = head_entry[`OOE_ROBE_OPC_LSB+:`OOE_OPC_W];
  wire [`OOE_FUNC_W-1:0] head_func = head_entry[`OOE_ROBE_FUNC_LSB+:`OOE_FUNC_W];
  wire [`OOE_CAUSE_W-1:0] head_cause = head_entry[`OOE_ROBE_CAUSE_LSB+:`OOE_CAUSE_W];
  wire head_serialize = head_entry[`OOE_ROBE_SERIALIZE];
  wire [`OOE_XLEN-1:0] head_pc_next = head_pc + 64'd4;

  wire head_system = (head_opc == `OOE_OPC_SYSTEM);
  wire head_ecall = head_system && (head_func == `OOE_SYS_ECALL);
  wire head_ebreak = head_system && (head_func == `OOE_SYS_EBREAK);
  wire head_mret = head_system && (head_func == `OOE_SYS_MRET);
  wire head_wfi = head_system && (head_func == `OOE_SYS_WFI);
  wire head_fence = (head_opc == `OOE_OPC_FENCE);
  wire head_fence_i = (head_opc == `OOE_OPC_FENCE_I);
  wire machine_mode = (priv == `OOE_PRIV_M);

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  reg flush_valid_reg;
  reg flush_redirect_reg;
  reg [`OOE_XLEN-1:0] flush_pc_reg;
  reg [`OOE_RDR_W-1:0] flush_reason_reg;
  reg head_exec_enable_reg;
  reg exec_lock_reg;
  reg clean_req_reg;
  reg sleep_request_reg;

  // ---------------------------------------------------------------------------
  // DECISION
  // ---------------------------------------------------------------------------
  wire active = ~flush_valid_reg & ~sleep_request_reg;
  wire head_ready = active & head_valid[0] & slot_done[0];

  // An interrupt is never taken at an op that may already have been sent to
  // execute at the head, nor while the cache is being cleaned.
  wire irq_take = active & irq_pending & head_valid[0] & ~exec_lock_reg & ~head_exec_enable_reg &
      ~clean_req_reg;
  wire head_go = head_ready & ~irq_take;

  wire head_illegal = (head_system & ~machine_mode & (head_mret | head_wfi)) |
      (head_system & ~(head_ecall | head_ebreak | head_mret | head_wfi));
  wire exc_take = head_go & (slot_exc[0] | head_ecall | head_ebreak | head_illegal);
  wire ok_go = head_go & ~slot_exc[0] & ~head_illegal;
  wire mret_take = ok_go & head_mret;
  wire wfi_take = ok_go & head_wfi & sq_drained & dcache_idle;
  wire fence_take = ok_go & head_fence & sq_drained;
  wire fence_i_start = ok_go & head_fence_i & sq_drained & ~clean_req_reg;
  wire fence_i_take = ok_go & head_fence_i & clean_req_reg & dcache_clean_done;
  wire serial_take = ok_go & head_serialize & ~head_system & ~head_fence & ~head_fence_i;
  wire order_take = ok_go & head_order[0];
  wire wake_take = sleep_request_reg & wake_pending;

  reg [`OOE_WIDTH-1:0] plain_run;
  reg [2:0] retire_total;
  reg [2:0] load_total;
  reg [2:0] store_total;
  reg [`OOE_WIDTH-1:0] retire_slots;

  always @(*) begin
    plain_run[0] = active & ~irq_take & slot_plain[0];
    for (slot = 1; slot < `OOE_WIDTH; slot = slot + 1) begin
      plain_run[slot] = plain_run[slot-1] & slot_plain[slot];
    end
    retire_slots = plain_run;
    retire_slots[0] = plain_run[0] | mret_take | wfi_take | fence_take | fence_i_take | serial_take;
    retire_total = 3'd0;
    load_total = 3'd0;
    store_total = 3'd0;
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      retire_total = retire_total + {2'b00, retire_slots[slot]};
      load_total   = load_total + {2'b00, retire_slots[slot] & slot_is_load[slot]};
      store_total  = store_total + {2'b00, retire_slots[slot] & slot_is_store[slot]};
    end
  end

  // TRAP
  reg [`OOE_CAUSE_W-1:0] exc_cause;
  reg [   `OOE_XLEN-1:0] exc_value;

  always @(*) begin
    if (slot_exc[0]) begin
      exc_cause = head_cause;
    end else if (head_ecall) begin
      exc_cause = machine_mode ? `OOE_EXC_ECALL_M : `OOE_EXC_ECALL_U;
    end else if (head_ebreak) begin
      exc_cause = `OOE_EXC_BREAKPOINT;
    end else begin
      exc_cause = `OOE_EXC_ILLEGAL;
    end
    case (exc_cause)
      `OOE_EXC_ILLEGAL:     exc_value = {{(`OOE_XLEN - `OOE_ILEN) {1'b0}}, head_insn};
      `OOE_EXC_INSN_ACCESS: exc_value = head_pc;
      `OOE_EXC_BREAKPOINT:  exc_value = head_pc;
      `OOE_EXC_ECALL_U:     exc_value = {`OOE_XLEN{1'b0}};
      `OOE_EXC_ECALL_M:     exc_value = {`OOE_XLEN{1'b0}};
      default:              exc_value = exc_tval;
    endcase
  end

  assign trap_valid     = irq_take | exc_take;
  assign trap_interrupt = irq_take;
  assign trap_cause     = irq_take ? irq_cause : exc_cause;
  assign trap_tval      = irq_take ? {`OOE_XLEN{1'b0}} : exc_value;
  assign trap_pc        = head_pc;
  assign mret_valid     = mret_take;
  assign retire_valid   = retire_slots;
  assign retire_count   = retire_total;

  // ---------------------------------------------------------------------------
  // FLUSH, HEAD EXECUTION AND SLEEP STATE
  // ---------------------------------------------------------------------------
  wire flush_issue = irq_take | exc_take | mret_take | wfi_take | fence_i_take | serial_take |
      order_take | wake_take;

  reg [`OOE_XLEN-1:0] flush_pc_next;
  reg [`OOE_RDR_W-1:0] flush_reason_next;

  always @(*) begin
    flush_pc_next     = flush_pc_reg;
    flush_reason_next = flush_reason_reg;
    if (irq_take) begin
      flush_pc_next     = irq_vector;
      flush_reason_next = `OOE_RDR_TRAP;
    end else if (exc_take) begin
      flush_pc_next     = trap_base;
      flush_reason_next = `OOE_RDR_TRAP;
    end else if (mret_take) begin
      flush_pc_next     = mepc;
      flush_reason_next = `OOE_RDR_MRET;
    end else if (fence_i_take) begin
      flush_pc_next     = head_pc_next;
      flush_reason_next = `OOE_RDR_FENCE_I;
    end else if (serial_take) begin
      flush_pc_next     = head_pc_next;
      flush_reason_next = `OOE_RDR_SERIAL;
    end else if (order_take) begin
      // the marked load is not retired and is fetched again
      flush_pc_next     = head_pc;
      flush_reason_next = `OOE_RDR_ORDER;
    end else if (wfi_take) begin
      // kept through sleep for the wake redirect
      flush_pc_next     = head_pc_next;
      flush_reason_next = `OOE_RDR_WAKE;
    end
  end

  wire sleep_request_next = (sleep_request_reg & ~wake_take) | wfi_take;
  wire head_moves = (retire_total != 3'd0);

  // Once enabled for a head-only op (CSR, LR, SC, AMO), the enable stays up
  // until that op leaves the head, so a pending interrupt can never strand it.
  wire head_only_op = head_valid[0] & ((head_opc == `OOE_OPC_CSR) | (head_opc == `OOE_OPC_AMO));
  wire exec_lock_next = ~flush_valid_reg & ~head_moves &
      (exec_lock_reg | (head_exec_enable_reg & head_only_op));

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_valid_reg      <= 1'b0;
      flush_redirect_reg   <= 1'b0;
      flush_reason_reg     <= `OOE_RDR_BRANCH;
      head_exec_enable_reg <= 1'b0;
      exec_lock_reg        <= 1'b0;
      clean_req_reg        <= 1'b0;
      sleep_request_reg    <= 1'b0;
    end else begin
      flush_valid_reg      <= flush_issue;
      flush_redirect_reg   <= flush_issue & ~wfi_take;
      flush_reason_reg     <= flush_reason_next;
      head_exec_enable_reg <= ~flush_issue & ~sleep_request_next & (~irq_pending | exec_lock_next);
      exec_lock_reg        <= exec_lock_next;
      clean_req_reg        <= (clean_req_reg & ~dcache_clean_done) | fence_i_start;
      sleep_request_reg    <= sleep_request_next;
    end
  end

  always @(posedge clk) begin
    if (flush_issue) begin
      flush_pc_reg <= flush_pc_next;
    end
  end

  assign flush_valid       = flush_valid_reg;
  assign head_exec_enable  = head_exec_enable_reg;
  assign sleep_request     = sleep_request_reg;
  assign dcache_clean_req  = clean_req_reg;

  // REDIRECT, flush before branch kill
  assign m_redirect_valid  = rst_n & (flush_valid_reg ? flush_redirect_reg : kill_valid);
  assign m_redirect_pc     = flush_valid_reg ? flush_pc_reg : kill_redirect_pc;
  assign m_redirect_reason = flush_valid_reg ? flush_reason_reg : `OOE_RDR_BRANCH;

  // ---------------------------------------------------------------------------
  // COMMIT
  // ---------------------------------------------------------------------------
  reg [`OOE_WIDTH*`OOE_AREG_W-1:0] commit_rd_mux;
  reg [`OOE_WIDTH-1:0] commit_dst_valid_mux;
  reg [`OOE_WIDTH*`OOE_PREG_W-1:0] commit_dst_mux;
  reg [`OOE_WIDTH*`OOE_PREG_W-1:0] commit_stale_mux;

  always @(*) begin
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      commit_rd_mux[slot*`OOE_AREG_W+:`OOE_AREG_W] =
          head_entry[slot*`OOE_ROBE_W+`OOE_ROBE_RD_LSB+:`OOE_AREG_W];
      commit_dst_valid_mux[slot] = head_entry[slot*`OOE_ROBE_W+`OOE_ROBE_DST_VALID];
      commit_dst_mux[slot*`OOE_PREG_W+:`OOE_PREG_W] =
          head_entry[slot*`OOE_ROBE_W+`OOE_ROBE_DST_LSB+:`OOE_PREG_W];
      commit_stale_mux[slot*`OOE_PREG_W+:`OOE_PREG_W] =
          head_entry[slot*`OOE_ROBE_W+`OOE_ROBE_STALE_LSB+:`OOE_PREG_W];
    end
  end

  assign commit_valid       = retire_slots;
  assign commit_rd          = commit_rd_mux;
  assign commit_dst_valid   = commit_dst_valid_mux & retire_slots;
  assign commit_dst_preg    = commit_dst_mux;
  assign commit_stale_preg  = commit_stale_mux;
  assign commit_load_count  = load_total;
  assign commit_store_count = store_total;

endmodule
