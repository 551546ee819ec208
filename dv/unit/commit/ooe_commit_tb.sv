`include "ooe_defs.vh"

module ooe_commit_tb;

  parameter int ROB_DEPTH = 128;
  localparam int IDX_W = `OOE_ROB_IDX_W;
  localparam int W = `OOE_WIDTH;

  // reference values from the privileged specification and the CSR map
  localparam logic [63:0] MISA_RV64IMAU = 64'h8000_0000_0010_1101;
  localparam logic [63:0] MSTATUS_UXL = 64'h0000_0002_0000_0000;
  localparam logic [63:0] MSTATUS_MIE = 64'h8;
  localparam logic [63:0] MSTATUS_MPIE = 64'h80;
  localparam logic [63:0] MSTATUS_MPP_M = 64'h1800;
  localparam logic [63:0] MSTATUS_MPRV = 64'h2_0000;
  localparam logic [63:0] MSTATUS_TW = 64'h20_0000;
  localparam logic [63:0] MCAUSE_INT = 64'h8000_0000_0000_0000;
  localparam logic [63:0] MTIME_VALUE = 64'h0000_00AB_CDEF_0123;

  // ---------------------------------------------------------------------------
  // CLOCK, SLEEP CONTROL AND DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  logic [2:0] rob_alloc_count;
  logic [IDX_W-1:0] rob_tail;
  logic [IDX_W-1:0] rob_free_count;
  logic [W-1:0] rob_write_valid;
  logic [W*IDX_W-1:0] rob_write_idx;
  logic [W*`OOE_ROBE_W-1:0] rob_write_entry;
  logic [`OOE_NUM_CMPL-1:0] cmpl_valid;
  logic [`OOE_NUM_CMPL*IDX_W-1:0] cmpl_rob;
  logic [`OOE_NUM_CMPL-1:0] cmpl_exc;
  logic [`OOE_NUM_CMPL*`OOE_CAUSE_W-1:0] cmpl_cause;
  logic [`OOE_NUM_CMPL*64-1:0] cmpl_tval;
  logic order_flush_valid;
  logic [IDX_W-1:0] order_flush_rob;
  logic kill_valid;
  logic [IDX_W-1:0] kill_rob;
  logic [63:0] kill_redirect_pc;
  logic flush_valid;
  logic m_redirect_valid;
  logic [63:0] m_redirect_pc;
  logic [`OOE_RDR_W-1:0] m_redirect_reason;
  logic [IDX_W-1:0] rob_head;
  logic head_exec_enable;
  logic [W-1:0] commit_valid;
  logic [W*`OOE_AREG_W-1:0] commit_rd;
  logic [W-1:0] commit_dst_valid;
  logic [W*`OOE_PREG_W-1:0] commit_dst_preg;
  logic [W*`OOE_PREG_W-1:0] commit_stale_preg;
  logic [2:0] commit_load_count;
  logic [2:0] commit_store_count;
  logic csr_req_valid;
  logic [11:0] csr_req_addr;
  logic [5:0] csr_req_func;
  logic [63:0] csr_req_wdata;
  logic [63:0] csr_resp_rdata;
  logic csr_resp_illegal;
  logic [7:0] spec_ctl;
  logic sq_drained;
  logic dcache_idle;
  logic dcache_clean_req;
  logic dcache_clean_done;
  logic write_error_event;
  logic fill_error_event;
  logic [`OOE_NUM_RF_TRACE-1:0] trace_rf_read_en;
  logic [`OOE_NUM_RF_TRACE*`OOE_PREG_W-1:0] trace_rf_read_preg;
  logic [`OOE_NUM_RF_TRACE*64-1:0] trace_rf_read_data;
  logic irq_external;
  logic irq_timer;
  logic irq_software;
  logic sleep_request;
  logic [16:0] wake_mask;
  logic bus_error_pending;
  logic [W-1:0] m_trace_valid;
  logic [W*64-1:0] m_trace_pc;
  logic [W*32-1:0] m_trace_insn;
  logic [W*2-1:0] m_trace_priv;
  logic [W-1:0] m_trace_rd_valid;
  logic [W*5-1:0] m_trace_rd;
  logic [W*64-1:0] m_trace_rd_value;
  logic [W-1:0] m_trace_mem_valid;
  logic [W-1:0] m_trace_mem_write;
  logic [W*64-1:0] m_trace_mem_addr;
  logic [W*2-1:0] m_trace_mem_size;
  logic [W*64-1:0] m_trace_mem_wdata;
  logic [W-1:0] m_trace_trap_valid;
  logic [W-1:0] m_trace_trap_interrupt;
  logic [W*5-1:0] m_trace_trap_cause;
  logic [W*64-1:0] m_trace_trap_tval;
  logic [W*`OOE_PADDR_W-1:0] lq_window_addr;
  logic [W*2-1:0] lq_window_size;
  logic [W*`OOE_PADDR_W-1:0] sq_window_addr;
  logic [W*2-1:0] sq_window_size;
  logic [W*64-1:0] sq_window_data;
  logic [W-1:0] sq_window_write;
  logic engine_clock_enable;
  logic sleep;
  logic gclk;

  ooe_sleep_ctrl u_sleep_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .sleep_request      (sleep_request),
      .flush_valid        (flush_valid),
      .dcache_idle        (dcache_idle),
      .wake_mask          (wake_mask),
      .irq_external       (irq_external),
      .irq_timer          (irq_timer),
      .irq_software       (irq_software),
      .bus_error_pending  (bus_error_pending),
      .engine_clock_enable(engine_clock_enable),
      .sleep              (sleep)
  );

  ooe_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (engine_clock_enable),
      .test_enable(1'b0),
      .gated_clk  (gclk)
  );

  // the register file returns a value derived from the preg number
  always_comb begin
    for (int port = 0; port < `OOE_NUM_RF_TRACE; port++) begin
      trace_rf_read_data[port*64+:64] = 64'h5A00 + 64'(trace_rf_read_preg[port*8+:8]);
    end
  end

  ooe_commit #(
      .ROB_DEPTH(ROB_DEPTH)
  ) u_dut (
      .clk                   (gclk),
      .rst_n                 (rst_n),
      .rob_alloc_count       (rob_alloc_count),
      .rob_tail              (rob_tail),
      .rob_free_count        (rob_free_count),
      .rob_write_valid       (rob_write_valid),
      .rob_write_idx         (rob_write_idx),
      .rob_write_entry       (rob_write_entry),
      .cmpl_valid            (cmpl_valid),
      .cmpl_rob              (cmpl_rob),
      .cmpl_exc              (cmpl_exc),
      .cmpl_cause            (cmpl_cause),
      .cmpl_tval             (cmpl_tval),
      .issue_valid           ('0),
      .issue_rob             ('0),
      .order_flush_valid     (order_flush_valid),
      .order_flush_rob       (order_flush_rob),
      .kill_valid            (kill_valid),
      .kill_rob              (kill_rob),
      .kill_redirect_pc      (kill_redirect_pc),
      .head_rob              (),
      .head_busy             ('0),
      .branch_fire_pending   (1'b0),
      .flush_valid           (flush_valid),
      .m_redirect_valid      (m_redirect_valid),
      .m_redirect_pc         (m_redirect_pc),
      .m_redirect_reason     (m_redirect_reason),
      .rob_head              (rob_head),
      .head_exec_enable      (head_exec_enable),
      .commit_valid          (commit_valid),
      .commit_rd             (commit_rd),
      .commit_dst_valid      (commit_dst_valid),
      .commit_dst_preg       (commit_dst_preg),
      .commit_stale_preg     (commit_stale_preg),
      .commit_load_count     (commit_load_count),
      .commit_store_count    (commit_store_count),
      .csr_req_valid         (csr_req_valid),
      .csr_req_addr          (csr_req_addr),
      .csr_req_func          (csr_req_func),
      .csr_req_wdata         (csr_req_wdata),
      .csr_resp_rdata        (csr_resp_rdata),
      .csr_resp_illegal      (csr_resp_illegal),
      .spec_ctl              (spec_ctl),
      .sq_drained            (sq_drained),
      .dcache_idle           (dcache_idle),
      .dcache_clean_req      (dcache_clean_req),
      .dcache_clean_done     (dcache_clean_done),
      .write_error_event     (write_error_event),
      .fill_error_event      (fill_error_event),
      .trace_rf_read_en      (trace_rf_read_en),
      .trace_rf_read_preg    (trace_rf_read_preg),
      .trace_rf_read_data    (trace_rf_read_data),
      .lq_window_addr        (lq_window_addr),
      .lq_window_size        (lq_window_size),
      .sq_window_addr        (sq_window_addr),
      .sq_window_size        (sq_window_size),
      .sq_window_data        (sq_window_data),
      .sq_window_write       (sq_window_write),
      .irq_external          (irq_external),
      .irq_timer             (irq_timer),
      .irq_software          (irq_software),
      .mtime                 (MTIME_VALUE),
      .sleep_request         (sleep_request),
      .wake_mask             (wake_mask),
      .bus_error_pending     (bus_error_pending),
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

  // ---------------------------------------------------------------------------
  // MONITORS
  // ---------------------------------------------------------------------------
  // Outputs are sampled at the falling edge, away from the gated-clock edge.
  typedef struct {
    logic [63:0] pc;
    logic [2:0]  reason;
  } redirect_t;

  typedef struct {
    logic [63:0] pc;
    logic [31:0] insn;
    logic [1:0]  priv;
    logic        rd_valid;
    logic [63:0] rd_value;
    logic        mem_valid;
    logic        mem_write;
    logic [63:0] mem_addr;
    logic [1:0]  mem_size;
    logic [63:0] mem_wdata;
    logic        trap;
    logic        interrupt;
    logic [4:0]  cause;
    logic [63:0] tval;
  } trace_t;

  redirect_t redirects[$];
  trace_t traces[$];
  int cycles_asleep;

  always @(negedge clk) begin
    if (rst_n) begin
      if (m_redirect_valid) begin
        redirects.push_back('{pc: m_redirect_pc, reason: m_redirect_reason});
      end
      for (int slot = 0; slot < W; slot++) begin
        if (m_trace_valid[slot] && gclk_ran) begin
          traces.push_back(
              '{pc: m_trace_pc[slot*64+:64], insn: m_trace_insn[slot*32+:32],
              priv: m_trace_priv[slot*2+:2], rd_valid: m_trace_rd_valid[slot],
              rd_value: m_trace_rd_value[slot*64+:64], mem_valid: m_trace_mem_valid[slot],
              mem_write: m_trace_mem_write[slot], mem_addr: m_trace_mem_addr[slot*64+:64],
              mem_size: m_trace_mem_size[slot*2+:2], mem_wdata: m_trace_mem_wdata[slot*64+:64],
              trap: m_trace_trap_valid[slot], interrupt: m_trace_trap_interrupt[slot],
              cause: m_trace_trap_cause[slot*5+:5], tval: m_trace_trap_tval[slot*64+:64]});
        end
      end
      if (sleep) begin
        cycles_asleep++;
      end
    end
  end

  // the trace holds its last value while the engine clock is stopped
  logic gclk_ran;
  always @(posedge clk) gclk_ran <= engine_clock_enable;

  // ---------------------------------------------------------------------------
  // CHECK HELPERS
  // ---------------------------------------------------------------------------
  int passed = 0;
  int failed = 0;

  task automatic check(input string name, input logic [63:0] got, input logic [63:0] expected);
    if (got === expected) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: got %h expected %h", name, got, expected);
    end
  endtask

  task automatic step(input int count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic expect_redirect(input string name, input logic [2:0] reason,
                                 input logic [63:0] pc);
    if (redirects.size() == 0) begin
      failed++;
      $display("FAIL %s: no redirect", name);
    end else begin
      redirect_t got = redirects.pop_front();
      check({name, " reason"}, 64'(got.reason), 64'(reason));
      check({name, " pc"}, got.pc, pc);
    end
  endtask

  task automatic expect_no_redirect(input string name);
    check({name, " no redirect"}, 64'(redirects.size()), 64'd0);
    redirects.delete();
  endtask

  task automatic expect_trap_trace(input string name, input logic [63:0] pc, input logic interrupt,
                                   input logic [4:0] cause, input logic [63:0] tval);
    if (traces.size() == 0) begin
      failed++;
      $display("FAIL %s: no trace", name);
    end else begin
      trace_t got = traces[$];
      check({name, " trace trap"}, 64'(got.trap), 64'd1);
      check({name, " trace pc"}, got.pc, pc);
      check({name, " trace interrupt"}, 64'(got.interrupt), 64'(interrupt));
      check({name, " trace cause"}, 64'(got.cause), 64'(cause));
      check({name, " trace tval"}, got.tval, tval);
    end
    traces.delete();
  endtask

  // ---------------------------------------------------------------------------
  // OP DRIVERS
  // ---------------------------------------------------------------------------
  logic [63:0] next_pc = 64'h8000_0000;

  function automatic logic [`OOE_ROBE_W-1:0] make_entry(
      input logic [3:0] opc, input logic [5:0] func, input logic [63:0] pc, input logic [31:0] insn,
      input logic done, input logic exc, input logic [4:0] cause, input logic serialize,
      input logic [7:0] dst);
    logic [`OOE_ROBE_W-1:0] entry;
    entry = '0;
    entry[`OOE_ROBE_PC_MSB:`OOE_ROBE_PC_LSB] = pc;
    entry[`OOE_ROBE_INSN_MSB:`OOE_ROBE_INSN_LSB] = insn;
    entry[`OOE_ROBE_OPC_MSB:`OOE_ROBE_OPC_LSB] = opc;
    entry[`OOE_ROBE_FUNC_MSB:`OOE_ROBE_FUNC_LSB] = func;
    entry[`OOE_ROBE_RD_MSB:`OOE_ROBE_RD_LSB] = (dst != 0) ? 5'd10 : 5'd0;
    entry[`OOE_ROBE_DST_VALID] = (dst != 0);
    entry[`OOE_ROBE_DST_MSB:`OOE_ROBE_DST_LSB] = dst;
    entry[`OOE_ROBE_STALE_MSB:`OOE_ROBE_STALE_LSB] = 8'd3;
    entry[`OOE_ROBE_DONE] = done;
    entry[`OOE_ROBE_EXC] = exc;
    entry[`OOE_ROBE_CAUSE_MSB:`OOE_ROBE_CAUSE_LSB] = cause;
    entry[`OOE_ROBE_SERIALIZE] = serialize;
    return entry;
  endfunction

  // one op through rename (allocation) and dispatch (write)
  task automatic dispatch(input logic [`OOE_ROBE_W-1:0] entry, output logic [IDX_W-1:0] idx);
    idx = rob_tail;
    rob_alloc_count = 3'd1;
    step();
    rob_alloc_count = 3'd0;
    rob_write_valid = 4'b0001;
    rob_write_idx = '0;
    rob_write_idx[IDX_W-1:0] = idx;
    rob_write_entry = '0;
    rob_write_entry[`OOE_ROBE_W-1:0] = entry;
    step();
    rob_write_valid = '0;
  endtask

  task automatic complete(input logic [IDX_W-1:0] idx, input int port, input logic exc,
                          input logic [4:0] cause, input logic [63:0] tval);
    cmpl_valid = '0;
    cmpl_valid[port] = 1'b1;
    cmpl_rob[port*IDX_W+:IDX_W] = idx;
    cmpl_exc[port] = exc;
    cmpl_cause[port*5+:5] = cause;
    cmpl_tval[port*64+:64] = tval;
    step();
    cmpl_valid = '0;
  endtask

  task automatic wait_head(input logic [IDX_W-1:0] idx, output logic ok);
    ok = 1'b0;
    for (int cycle = 0; cycle < 40; cycle++) begin
      if (head_exec_enable && (rob_head == idx)) begin
        ok = 1'b1;
        break;
      end
      step();
    end
  endtask

  // a CSR op executed at the head as ALU0 would, then completed
  task automatic csr_op(input logic [11:0] addr, input logic [5:0] func, input logic [63:0] wdata,
                        input logic write, output logic [63:0] rdata, output logic illegal,
                        output logic [63:0] pc, output logic [31:0] insn);
    logic [IDX_W-1:0] idx;
    logic ok;
    pc = next_pc;
    next_pc += 4;
    insn = {addr, 5'd1, func[2:0], 5'd10, 7'h73};
    dispatch(make_entry(`OOE_OPC_CSR, func, pc, insn, 1'b0, 1'b0, 5'd0, write, 8'd40), idx);
    wait_head(idx, ok);
    if (!ok) begin
      failed++;
      $display(
          "FAIL csr %h: never enabled at the head (head %0d idx %0d valid %b done %b irq %b lock %b sleep %b)",
          addr, rob_head, idx, u_dut.head_valid, u_dut.u_rob.window_done_reg, u_dut.irq_pending,
          u_dut.u_retire.exec_lock_reg, sleep_request);
      $display("  enabled %h priv %0d mie %b time %0t", u_dut.u_csr.irq_enabled, u_dut.priv,
               u_dut.u_csr.mstatus_mie_reg, $time);
    end
    csr_req_valid = 1'b1;
    csr_req_addr  = addr;
    csr_req_func  = func;
    csr_req_wdata = wdata;
    #1;
    rdata   = csr_resp_rdata;
    illegal = csr_resp_illegal;
    step();
    csr_req_valid = 1'b0;
    complete(idx, `OOE_CMPL_ALU0, illegal, `OOE_EXC_ILLEGAL, 64'd0);
    step(6);
  endtask

  task automatic csr_read(input string name, input logic [11:0] addr, output logic [63:0] value);
    logic illegal;
    logic [63:0] pc;
    logic [31:0] insn;
    csr_op(addr, `OOE_CSR_RS, 64'd0, 1'b0, value, illegal, pc, insn);
    check({name, " read legal"}, 64'(illegal), 64'd0);
    expect_no_redirect(name);
  endtask

  task automatic read_expect(input string name, input logic [11:0] addr,
                             input logic [63:0] expected);
    logic [63:0] value;
    csr_read(name, addr, value);
    check(name, value, expected);
  endtask

  task automatic csr_write(input string name, input logic [11:0] addr, input logic [63:0] value);
    logic illegal;
    logic [63:0] old;
    logic [63:0] pc;
    logic [31:0] insn;
    csr_op(addr, `OOE_CSR_RW, value, 1'b1, old, illegal, pc, insn);
    check({name, " write legal"}, 64'(illegal), 64'd0);
    expect_redirect(name, `OOE_RDR_SERIAL, pc + 4);
    expect_no_redirect(name);
  endtask

  // an access that must raise illegal instruction and trap to mtvec
  task automatic csr_illegal(input string name, input logic [11:0] addr, input logic [5:0] func,
                             input logic write, input logic [63:0] vector);
    logic illegal;
    logic [63:0] old;
    logic [63:0] pc;
    logic [31:0] insn;
    csr_op(addr, func, 64'd1, write, old, illegal, pc, insn);
    check({name, " illegal"}, 64'(illegal), 64'd1);
    expect_redirect(name, `OOE_RDR_TRAP, vector);
    expect_no_redirect(name);
    expect_trap_trace(name, pc, 1'b0, `OOE_EXC_ILLEGAL, 64'(insn));
    read_expect({name, " mcause"}, `OOE_CSR_MCAUSE, 64'd2);
    read_expect({name, " mepc"}, `OOE_CSR_MEPC, pc);
    read_expect({name, " mtval"}, `OOE_CSR_MTVAL, 64'(insn));
  endtask

  // an op written done at dispatch (system, fence, faulted)
  task automatic done_op(input logic [3:0] opc, input logic [5:0] func, input logic exc,
                         input logic [4:0] cause, output logic [63:0] pc, output logic [31:0] insn);
    logic [IDX_W-1:0] idx;
    pc = next_pc;
    next_pc += 4;
    insn = 32'h0000_0073 | {20'd0, opc, func, 2'b00};
    dispatch(make_entry(opc, func, pc, insn, 1'b1, exc, cause, 1'b0, 8'd0), idx);
    step(6);
  endtask

  task automatic mret_to(input string name, input logic [63:0] target);
    logic [63:0] pc;
    logic [31:0] insn;
    csr_write({name, " mepc"}, `OOE_CSR_MEPC, target);
    done_op(`OOE_OPC_SYSTEM, `OOE_SYS_MRET, 1'b0, 5'd0, pc, insn);
    expect_redirect(name, `OOE_RDR_MRET, target);
    expect_no_redirect(name);
    traces.delete();
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  logic [63:0] value;
  logic [63:0] pc;
  logic [31:0] insn;
  logic [IDX_W-1:0] idx;

  initial begin
    rst_n = 1'b0;
    rob_alloc_count = '0;
    rob_write_valid = '0;
    rob_write_idx = '0;
    rob_write_entry = '0;
    cmpl_valid = '0;
    cmpl_rob = '0;
    cmpl_exc = '0;
    cmpl_cause = '0;
    cmpl_tval = '0;
    kill_valid = 1'b0;
    kill_rob = '0;
    kill_redirect_pc = '0;
    order_flush_valid = 1'b0;
    order_flush_rob = '0;
    csr_req_valid = 1'b0;
    csr_req_addr = '0;
    csr_req_func = '0;
    csr_req_wdata = '0;
    sq_drained = 1'b1;
    dcache_idle = 1'b1;
    dcache_clean_done = 1'b0;
    write_error_event = 1'b0;
    fill_error_event = 1'b0;
    irq_external = 1'b0;
    irq_timer = 1'b0;
    irq_software = 1'b0;
    cycles_asleep = 0;
    lq_window_addr = {40'h0, 40'h0, 40'h20_0000_0200, 40'h10_0000_0100};
    lq_window_size = {2'd0, 2'd0, 2'd2, 2'd3};
    sq_window_addr = {40'h0, 40'h0, 40'h0, 40'h30_0000_0301};
    sq_window_size = {2'd0, 2'd0, 2'd0, 2'd0};
    sq_window_data = {64'h0, 64'h0, 64'h0, 64'h0000_0000_0000_00EF};
    sq_window_write = 4'b0001;
    step(3);
    check("reset redirect quiet", 64'(redirects.size()), 64'd0);
    check("reset clock enable", 64'(engine_clock_enable), 64'd1);
    rst_n = 1'b1;
    step();

    // RESET VALUES
    check("free count", 64'(rob_free_count), 64'(ROB_DEPTH));
    check("spec_ctl port", 64'(spec_ctl), 64'h20);
    read_expect("mstatus reset", `OOE_CSR_MSTATUS, MSTATUS_UXL);
    read_expect("misa", `OOE_CSR_MISA, MISA_RV64IMAU);
    read_expect("mie reset", `OOE_CSR_MIE, 64'd0);
    read_expect("mtvec reset", `OOE_CSR_MTVEC, 64'd0);
    read_expect("mcounteren reset", `OOE_CSR_MCOUNTEREN, 64'd0);
    read_expect("mcountinhibit reset", `OOE_CSR_MCOUNTINHIBIT, 64'd0);
    read_expect("mscratch reset", `OOE_CSR_MSCRATCH, 64'd0);
    read_expect("mepc reset", `OOE_CSR_MEPC, 64'd0);
    read_expect("mcause reset", `OOE_CSR_MCAUSE, 64'd0);
    read_expect("mtval reset", `OOE_CSR_MTVAL, 64'd0);
    read_expect("mip idle", `OOE_CSR_MIP, 64'd0);
    read_expect("mvendorid", `OOE_CSR_MVENDORID, 64'd0);
    read_expect("marchid", `OOE_CSR_MARCHID, 64'd0);
    read_expect("mimpid", `OOE_CSR_MIMPID, 64'd0);
    read_expect("mhartid", `OOE_CSR_MHARTID, 64'd0);
    read_expect("mspecctl reset", `OOE_CSR_MSPECCTL, 64'h20);
    read_expect("mooestatus reset", `OOE_CSR_MOOESTATUS, 64'd0);
    read_expect("time", `OOE_CSR_TIME, MTIME_VALUE);
    // 18 reads have retired before this one
    read_expect("minstret count", `OOE_CSR_MINSTRET, 64'd18);
    traces.delete();

    // FIELD MASKS
    csr_write("mstatus ones", `OOE_CSR_MSTATUS, '1);
    read_expect(
        "mstatus ones", `OOE_CSR_MSTATUS,
        MSTATUS_UXL | MSTATUS_MIE | MSTATUS_MPIE | MSTATUS_MPP_M | MSTATUS_MPRV | MSTATUS_TW);
    csr_write("mstatus mpp 1", `OOE_CSR_MSTATUS, 64'h800);
    read_expect("mstatus mpp 1", `OOE_CSR_MSTATUS, MSTATUS_UXL);
    csr_write("mtvec ones", `OOE_CSR_MTVEC, '1);
    read_expect("mtvec ones", `OOE_CSR_MTVEC, 64'hFFFF_FFFF_FFFF_FFFD);
    csr_write("mepc odd", `OOE_CSR_MEPC, 64'h8000_0007);
    read_expect("mepc odd", `OOE_CSR_MEPC, 64'h8000_0004);
    csr_write("mcause ones", `OOE_CSR_MCAUSE, '1);
    read_expect("mcause ones", `OOE_CSR_MCAUSE, 64'h8000_0000_0000_001F);
    csr_write("mie ones", `OOE_CSR_MIE, '1);
    read_expect("mie ones", `OOE_CSR_MIE, 64'h1_0888);
    csr_write("mie clear", `OOE_CSR_MIE, 64'd0);
    csr_write("mcounteren ones", `OOE_CSR_MCOUNTEREN, '1);
    read_expect("mcounteren ones", `OOE_CSR_MCOUNTEREN, 64'h7);
    csr_write("mcountinhibit ones", `OOE_CSR_MCOUNTINHIBIT, '1);
    // CY, IR and the nine event counters 3 to 11 can be inhibited
    read_expect("mcountinhibit ones", `OOE_CSR_MCOUNTINHIBIT, 64'hFFD);
    csr_write("minstret", `OOE_CSR_MINSTRET, 64'd1000);
    read_expect("minstret inhibited", `OOE_CSR_MINSTRET, 64'd1000);
    read_expect("minstret still", `OOE_CSR_MINSTRET, 64'd1000);
    csr_write("mcountinhibit clear", `OOE_CSR_MCOUNTINHIBIT, 64'd0);
    csr_write("minstret again", `OOE_CSR_MINSTRET, 64'd500);
    read_expect("minstret written", `OOE_CSR_MINSTRET, 64'd500);
    read_expect("minstret plus one", `OOE_CSR_MINSTRET, 64'd501);
    csr_write("mspecctl ones", `OOE_CSR_MSPECCTL, '1);
    read_expect("mspecctl ones", `OOE_CSR_MSPECCTL, 64'hF3);
    check("spec_ctl port ones", 64'(spec_ctl), 64'hF3);
    csr_write("misa ignored", `OOE_CSR_MISA, 64'd0);
    read_expect("misa kept", `OOE_CSR_MISA, MISA_RV64IMAU);
    csr_write("mip ignored", `OOE_CSR_MIP, '1);
    read_expect("mip kept", `OOE_CSR_MIP, 64'd0);
    csr_write("mscratch", `OOE_CSR_MSCRATCH, 64'h0F);
    begin
      logic illegal;
      csr_op(`OOE_CSR_MSCRATCH, `OOE_CSR_RS, 64'hF0, 1'b1, value, illegal, pc, insn);
      check("csrrs old", value, 64'h0F);
      expect_redirect("csrrs", `OOE_RDR_SERIAL, pc + 4);
      csr_op(`OOE_CSR_MSCRATCH, `OOE_CSR_RCI, 64'h0F, 1'b1, value, illegal, pc, insn);
      check("csrrci old", value, 64'hFF);
      expect_redirect("csrrci", `OOE_RDR_SERIAL, pc + 4);
    end
    read_expect("mscratch cleared bits", `OOE_CSR_MSCRATCH, 64'hF0);
    csr_write("mstatus clear", `OOE_CSR_MSTATUS, 64'd0);
    csr_write("mtvec base", `OOE_CSR_MTVEC, 64'h0000_1000);
    traces.delete();

    // ILLEGAL ACCESSES
    csr_illegal("missing csr", 12'h7FF, `OOE_CSR_RS, 1'b0, 64'h1000);
    csr_illegal("hpmcounter3", 12'hC03, `OOE_CSR_RS, 1'b0, 64'h1000);
    csr_illegal("write mvendorid", `OOE_CSR_MVENDORID, `OOE_CSR_RW, 1'b1, 64'h1000);
    csr_illegal("write cycle", `OOE_CSR_CYCLE, `OOE_CSR_RW, 1'b1, 64'h1000);
    read_expect("mstatus after illegal", `OOE_CSR_MSTATUS, MSTATUS_UXL | MSTATUS_MPP_M);

    // ECALL FROM MACHINE MODE
    csr_write("mstatus mie", `OOE_CSR_MSTATUS, MSTATUS_MIE);
    done_op(`OOE_OPC_SYSTEM, `OOE_SYS_ECALL, 1'b0, 5'd0, pc, insn);
    expect_redirect("ecall m", `OOE_RDR_TRAP, 64'h1000);
    expect_trap_trace("ecall m", pc, 1'b0, `OOE_EXC_ECALL_M, 64'd0);
    read_expect("ecall m mcause", `OOE_CSR_MCAUSE, 64'd11);
    read_expect("ecall m mepc", `OOE_CSR_MEPC, pc);
    read_expect("ecall m mtval", `OOE_CSR_MTVAL, 64'd0);
    read_expect("ecall m mstatus", `OOE_CSR_MSTATUS, MSTATUS_UXL | MSTATUS_MPIE | MSTATUS_MPP_M);

    // MRET TO USER MODE, then an illegal access from user mode
    csr_write("mstatus for mret", `OOE_CSR_MSTATUS, MSTATUS_MPIE);
    mret_to("mret to user", 64'h2000);
    csr_illegal("user mstatus", `OOE_CSR_MSTATUS, `OOE_CSR_RS, 1'b0, 64'h1000);
    read_expect("user trap mstatus", `OOE_CSR_MSTATUS, MSTATUS_UXL | MSTATUS_MPIE);

    // ECALL FROM USER MODE
    mret_to("mret for ecall", 64'h2100);
    done_op(`OOE_OPC_SYSTEM, `OOE_SYS_ECALL, 1'b0, 5'd0, pc, insn);
    expect_redirect("ecall u", `OOE_RDR_TRAP, 64'h1000);
    expect_trap_trace("ecall u", pc, 1'b0, `OOE_EXC_ECALL_U, 64'd0);
    read_expect("ecall u mcause", `OOE_CSR_MCAUSE, 64'd8);

    // COUNTER ACCESS FROM USER MODE
    csr_write("mcounteren none", `OOE_CSR_MCOUNTEREN, 64'd0);
    mret_to("mret for cycle", 64'h2200);
    csr_illegal("user cycle", `OOE_CSR_CYCLE, `OOE_CSR_RS, 1'b0, 64'h1000);
    csr_write("mcounteren cy ir", `OOE_CSR_MCOUNTEREN, 64'h5);
    mret_to("mret for instret", 64'h2300);
    csr_read("user instret", `OOE_CSR_INSTRET, value);
    csr_illegal("user time", `OOE_CSR_TIME, `OOE_CSR_RS, 1'b0, 64'h1000);

    // USER-MODE MRET AND WFI ARE ILLEGAL
    mret_to("mret for wfi", 64'h2400);
    done_op(`OOE_OPC_SYSTEM, `OOE_SYS_WFI, 1'b0, 5'd0, pc, insn);
    expect_redirect("user wfi", `OOE_RDR_TRAP, 64'h1000);
    expect_trap_trace("user wfi", pc, 1'b0, `OOE_EXC_ILLEGAL, 64'(insn));
    mret_to("mret for mret", 64'h2500);
    done_op(`OOE_OPC_SYSTEM, `OOE_SYS_MRET, 1'b0, 5'd0, pc, insn);
    expect_redirect("user mret", `OOE_RDR_TRAP, 64'h1000);
    expect_trap_trace("user mret", pc, 1'b0, `OOE_EXC_ILLEGAL, 64'(insn));
    read_expect("user mret mepc", `OOE_CSR_MEPC, pc);

    // EXCEPTIONS FROM DISPATCH AND COMPLETION
    done_op(`OOE_OPC_SYSTEM, `OOE_SYS_EBREAK, 1'b0, 5'd0, pc, insn);
    expect_redirect("ebreak", `OOE_RDR_TRAP, 64'h1000);
    expect_trap_trace("ebreak", pc, 1'b0, `OOE_EXC_BREAKPOINT, pc);
    read_expect("ebreak mtval", `OOE_CSR_MTVAL, pc);
    done_op(`OOE_OPC_ILLEGAL, 6'd0, 1'b1, `OOE_EXC_ILLEGAL, pc, insn);
    expect_redirect("illegal op", `OOE_RDR_TRAP, 64'h1000);
    expect_trap_trace("illegal op", pc, 1'b0, `OOE_EXC_ILLEGAL, 64'(insn));
    done_op(`OOE_OPC_ALU, 6'd0, 1'b1, `OOE_EXC_INSN_ACCESS, pc, insn);
    expect_redirect("fetch fault", `OOE_RDR_TRAP, 64'h1000);
    expect_trap_trace("fetch fault", pc, 1'b0, `OOE_EXC_INSN_ACCESS, pc);
    read_expect("fetch fault mtval", `OOE_CSR_MTVAL, pc);
    pc = next_pc;
    next_pc += 4;
    dispatch(make_entry(`OOE_OPC_LOAD, `OOE_MEM_H, pc, 32'h0011_1083, 1'b0, 1'b0, 5'd0, 1'b0, 8'd50
             ), idx);
    step(2);
    complete(idx, `OOE_CMPL_LOAD, 1'b1, `OOE_EXC_LOAD_MISALIGNED, 64'h8000_1001);
    step(6);
    expect_redirect("load misaligned", `OOE_RDR_TRAP, 64'h1000);
    expect_trap_trace("load misaligned", pc, 1'b0, `OOE_EXC_LOAD_MISALIGNED, 64'h8000_1001);
    read_expect("load misaligned mtval", `OOE_CSR_MTVAL, 64'h8000_1001);
    read_expect("load misaligned mcause", `OOE_CSR_MCAUSE, 64'd4);

    // INTERRUPTS, vectored
    csr_write("mtvec vectored", `OOE_CSR_MTVEC, 64'h4001);
    csr_write("mie timer", `OOE_CSR_MIE, 64'h80);
    irq_test("timer", 5'd7, 1'b0, 1'b1, 1'b0, 1'b0, 64'h401C, 1'b1);
    read_expect("timer mstatus", `OOE_CSR_MSTATUS, MSTATUS_UXL | MSTATUS_MPIE | MSTATUS_MPP_M);
    read_expect("timer mtval", `OOE_CSR_MTVAL, 64'd0);
    csr_write("mie all", `OOE_CSR_MIE, 64'h1_0888);
    irq_test("external first", 5'd11, 1'b1, 1'b1, 1'b1, 1'b0, 64'h402C, 1'b1);
    irq_test("software second", 5'd3, 1'b0, 1'b1, 1'b1, 1'b0, 64'h400C, 1'b1);
    irq_test("timer third", 5'd7, 1'b0, 1'b1, 1'b0, 1'b0, 64'h401C, 1'b1);
    irq_test("bus error", 5'd16, 1'b0, 1'b0, 1'b0, 1'b1, 64'h4040, 1'b1);
    read_expect("mooestatus sticky", `OOE_CSR_MOOESTATUS, 64'd1);
    read_expect("mip local", `OOE_CSR_MIP, 64'h1_0000);
    csr_write("mooestatus clear", `OOE_CSR_MOOESTATUS, 64'd0);
    read_expect("mip cleared", `OOE_CSR_MIP, 64'd0);

    // USER MODE TAKES AN INTERRUPT WITH MSTATUS.MIE CLEAR
    csr_write("mtvec direct", `OOE_CSR_MTVEC, 64'h1000);
    csr_write("mstatus user", `OOE_CSR_MSTATUS, 64'd0);
    mret_to("mret for user irq", 64'h2600);
    irq_test("user timer", 5'd7, 1'b0, 1'b1, 1'b0, 1'b0, 64'h1000, 1'b0);
    read_expect("user timer mstatus", `OOE_CSR_MSTATUS, MSTATUS_UXL);

    // FENCE waits for the store queue
    traces.delete();
    sq_drained = 1'b0;
    done_op(`OOE_OPC_FENCE, 6'd0, 1'b0, 5'd0, pc, insn);
    check("fence waits", 64'(traces.size()), 64'd0);
    sq_drained = 1'b1;
    step(4);
    check("fence retired", 64'(traces.size()), 64'd1);
    expect_no_redirect("fence");
    traces.delete();

    // FENCE.I cleans the data cache, then redirects
    done_op(`OOE_OPC_FENCE_I, 6'd0, 1'b0, 5'd0, pc, insn);
    check("fence.i clean request", 64'(dcache_clean_req), 64'd1);
    check("fence.i waits", 64'(traces.size()), 64'd0);
    dcache_clean_done = 1'b1;
    step();
    dcache_clean_done = 1'b0;
    step(4);
    check("fence.i clean dropped", 64'(dcache_clean_req), 64'd0);
    expect_redirect("fence.i", `OOE_RDR_FENCE_I, pc + 4);
    check("fence.i retired", 64'(traces.size()), 64'd1);
    traces.delete();

    // WFI sleeps until an enabled interrupt is pending, then wakes to pc + 4
    csr_write("mie timer only", `OOE_CSR_MIE, 64'h80);
    dcache_idle = 1'b0;
    traces.delete();
    done_op(`OOE_OPC_SYSTEM, `OOE_SYS_WFI, 1'b0, 5'd0, pc, insn);
    check("wfi waits for idle", 64'(sleep_request), 64'd0);
    dcache_idle = 1'b1;
    step(8);
    check("wfi sleeping", 64'(sleep), 64'd1);
    check("wfi clock stopped", 64'(engine_clock_enable), 64'd0);
    check("wfi retired", 64'(traces.size()), 64'd1);
    check("wfi trace not a trap", 64'(traces[0].trap), 64'd0);
    expect_no_redirect("wfi sleeping");
    traces.delete();
    irq_timer = 1'b1;
    step(6);
    check("wfi awake", 64'(sleep), 64'd0);
    expect_redirect("wfi wake", `OOE_RDR_WAKE, pc + 4);
    expect_no_redirect("wfi wake");
    irq_timer = 1'b0;
    check("slept some cycles", 64'(cycles_asleep > 3), 64'd1);

    // A data cache that turns busy after the WFI retires holds sleep off
    traces.delete();
    fork
      done_op(`OOE_OPC_SYSTEM, `OOE_SYS_WFI, 1'b0, 5'd0, pc, insn);
      begin
        @(posedge sleep_request);
        #1 dcache_idle = 1'b0;
      end
    join
    check("wfi retired before a busy cache", 64'(traces.size()), 64'd1);
    for (int cycle = 0; cycle < 10; cycle++) begin
      check("no sleep while the cache is busy", 64'(sleep), 64'd0);
      check("clock runs while the cache is busy", 64'(engine_clock_enable), 64'd1);
      step();
    end
    expect_no_redirect("wfi waiting for the cache");
    dcache_idle = 1'b1;
    step(3);
    check("sleep once the cache is idle", 64'(sleep), 64'd1);
    traces.delete();
    irq_timer = 1'b1;
    step(6);
    check("awake after the busy cache", 64'(sleep), 64'd0);
    expect_redirect("wake after the busy cache", `OOE_RDR_WAKE, pc + 4);
    expect_no_redirect("wake after the busy cache");
    irq_timer = 1'b0;

    // Sleep is not taken at the edge that ends the WFI flush
    traces.delete();
    fork
      done_op(`OOE_OPC_SYSTEM, `OOE_SYS_WFI, 1'b0, 5'd0, pc, insn);
      begin
        @(posedge sleep_request);
        #1 check("wfi flush beside the request", 64'(flush_valid), 64'd1);
        @(posedge clk);
        #1 check("no sleep at the end of the flush", 64'(sleep), 64'd0);
      end
    join
    check("sleep after the flush", 64'(sleep), 64'd1);
    traces.delete();
    irq_timer = 1'b1;
    step(6);
    check("awake after the flush case", 64'(sleep), 64'd0);
    expect_redirect("wake after the flush case", `OOE_RDR_WAKE, pc + 4);
    expect_no_redirect("wake after the flush case");
    irq_timer = 1'b0;

    // FOUR RETIRE IN ONE CYCLE
    four_wide();

    // MEMORY FIELDS FROM THE LOAD AND STORE WINDOWS
    memory_trace();

    // AN INTERRUPT WAITS FOR A HEAD OP ALREADY SENT TO EXECUTE
    irq_after_enable();

    // BRANCH KILL
    kill_test();
    order_flush_test();

    // A COMPLETED OP KEEPS ITS STATE WHILE YOUNGER OPS ARE WRITTEN
    younger_write();

    // RANDOM STREAM THROUGH THE WRAP
    random_stream("stream", 6 * ROB_DEPTH + 37, 32'h0C0FFEE, 1'b0);
    random_stream("kill stream", 16 * ROB_DEPTH + 37, 32'h0BADCAFE, 1'b1);

    // RESET IN MID-OPERATION
    pc = next_pc;
    dispatch(make_entry(`OOE_OPC_ALU, 6'd0, pc, 32'h13, 1'b1, 1'b0, 5'd0, 1'b0, 8'd60), idx);
    rst_n = 1'b0;
    step(2);
    rst_n = 1'b1;
    step(4);
    check("reset free count", 64'(rob_free_count), 64'(ROB_DEPTH));
    read_expect("reset mtvec", `OOE_CSR_MTVEC, 64'd0);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // interrupt taken at an ALU op that has not executed
  task automatic irq_test(input string name, input logic [4:0] cause, input logic external,
                          input logic timer, input logic software, input logic bus_error,
                          input logic [63:0] vector, input logic machine_mode);
    logic [63:0] op_pc;
    logic [63:0] old;
    logic [IDX_W-1:0] op_idx;
    irq_external = external;
    irq_timer = timer;
    irq_software = software;
    write_error_event = bus_error;
    step();
    write_error_event = 1'b0;
    if (machine_mode) begin
      csr_op(`OOE_CSR_MSTATUS, `OOE_CSR_RS, MSTATUS_MIE, 1'b1, old, op_illegal, op_pc, op_insn);
    end
    redirects.delete();
    traces.delete();
    op_pc = next_pc;
    next_pc += 4;
    dispatch(make_entry(`OOE_OPC_ALU, 6'd0, op_pc, 32'h13, 1'b0, 1'b0, 5'd0, 1'b0, 8'd70), op_idx);
    step(6);
    expect_redirect(name, `OOE_RDR_TRAP, vector);
    expect_no_redirect(name);
    expect_trap_trace(name, op_pc, 1'b1, cause, 64'd0);
    read_expect({name, " mcause"}, `OOE_CSR_MCAUSE, MCAUSE_INT | 64'(cause));
    read_expect({name, " mepc"}, `OOE_CSR_MEPC, op_pc);
    irq_external = 1'b0;
    irq_timer = 1'b0;
    irq_software = 1'b0;
  endtask

  logic op_illegal;
  logic [31:0] op_insn;
  logic [W-1:0] widest_trace;
  always @(negedge clk) begin
    if (rst_n && gclk_ran && ($countones(m_trace_valid) > $countones(widest_trace))) begin
      widest_trace <= m_trace_valid;
    end
  end

  task automatic four_wide();
    logic [IDX_W-1:0] base;
    base = rob_tail;
    widest_trace = '0;
    rob_alloc_count = 3'd4;
    step();
    rob_alloc_count = 3'd0;
    rob_write_valid = 4'b1111;
    for (int slot = 0; slot < W; slot++) begin
      rob_write_idx[slot*IDX_W+:IDX_W] = IDX_W'((int'(base) + slot) % ROB_DEPTH);
      rob_write_entry[slot*`OOE_ROBE_W+:`OOE_ROBE_W] =
          make_entry(`OOE_OPC_ALU, 6'd0, next_pc + 64'(4 * slot), 32'h13, 1'b0, 1'b0, 5'd0, 1'b0,
                     8'(80 + slot));
    end
    step();
    rob_write_valid = '0;
    step();
    cmpl_valid = 6'b001111;
    for (int slot = 0; slot < W; slot++) begin
      cmpl_rob[slot*IDX_W+:IDX_W] = IDX_W'((int'(base) + slot) % ROB_DEPTH);
      cmpl_exc[slot] = 1'b0;
    end
    step();
    cmpl_valid = '0;
    step(4);
    check("four retire together", 64'(widest_trace), 64'hF);
    check("four traced", 64'(traces.size()), 64'd4);
    if (traces.size() == 4) begin
      check("four pc 3", traces[3].pc, next_pc + 64'd12);
      check("four rd value 2", traces[2].rd_value, 64'h5A00 + 64'd82);
    end
    next_pc += 16;
    traces.delete();
    expect_no_redirect("four wide");
    check("four free count", 64'(rob_free_count), 64'(ROB_DEPTH));
  endtask

  int most_loads;
  int most_stores;
  always @(negedge clk) begin
    if (rst_n && gclk_ran) begin
      if (int'(commit_load_count) > most_loads) most_loads <= int'(commit_load_count);
      if (int'(commit_store_count) > most_stores) most_stores <= int'(commit_store_count);
    end
  end

  // load, store, ALU op and load retiring together
  task automatic memory_trace();
    logic [IDX_W-1:0] base;
    logic [`OOE_ROBE_W-1:0] entry;
    base = rob_tail;
    most_loads = 0;
    most_stores = 0;
    traces.delete();
    rob_alloc_count = 3'd4;
    step();
    rob_alloc_count = 3'd0;
    rob_write_valid = 4'b1111;
    for (int slot = 0; slot < W; slot++) begin
      rob_write_idx[slot*IDX_W+:IDX_W] = IDX_W'((int'(base) + slot) % ROB_DEPTH);
      entry = make_entry(
          (slot == 1) ? `OOE_OPC_STORE : ((slot == 2) ? `OOE_OPC_ALU : `OOE_OPC_LOAD),
          6'd0,
          next_pc + 64'(4 * slot),
          32'h3,
          1'b0,
          1'b0,
          5'd0,
          1'b0,
          (slot == 1) ? 8'd0 : 8'(100 + slot)
      );
      entry[`OOE_ROBE_IS_LOAD] = (slot == 0) || (slot == 3);
      entry[`OOE_ROBE_IS_STORE] = (slot == 1);
      rob_write_entry[slot*`OOE_ROBE_W+:`OOE_ROBE_W] = entry;
    end
    step();
    rob_write_valid = '0;
    step();
    cmpl_valid = 6'b110011;
    cmpl_exc = '0;
    cmpl_rob[0*IDX_W+:IDX_W] = base;
    cmpl_rob[5*IDX_W+:IDX_W] = IDX_W'((int'(base) + 1) % ROB_DEPTH);
    cmpl_rob[1*IDX_W+:IDX_W] = IDX_W'((int'(base) + 2) % ROB_DEPTH);
    cmpl_rob[4*IDX_W+:IDX_W] = IDX_W'((int'(base) + 3) % ROB_DEPTH);
    step();
    cmpl_valid = '0;
    step(4);
    check("memory traced", 64'(traces.size()), 64'd4);
    if (traces.size() == 4) begin
      check("load 0 mem", {traces[0].mem_valid, traces[0].mem_write}, 64'b10);
      check("load 0 addr", traces[0].mem_addr, 64'h10_0000_0100);
      check("load 0 size", 64'(traces[0].mem_size), 64'd3);
      check("load 0 rd", traces[0].rd_value, 64'h5A00 + 64'd100);
      check("store mem", {traces[1].mem_valid, traces[1].mem_write}, 64'b11);
      check("store addr", traces[1].mem_addr, 64'h30_0000_0301);
      check("store size", 64'(traces[1].mem_size), 64'd0);
      check("store data", traces[1].mem_wdata, 64'hEF);
      check("store no rd", 64'(traces[1].rd_valid), 64'd0);
      check("alu no mem", 64'(traces[2].mem_valid), 64'd0);
      check("load 1 addr", traces[3].mem_addr, 64'h20_0000_0200);
      check("load 1 size", 64'(traces[3].mem_size), 64'd2);
    end
    check("commit load count", 64'(most_loads), 64'd2);
    check("commit store count", 64'(most_stores), 64'd1);
    next_pc += 16;
    traces.delete();
    expect_no_redirect("memory trace");
  endtask

  // The CSR op is enabled at the head before the interrupt arrives, so it
  // retires first and the interrupt is taken at the next op.
  task automatic irq_after_enable();
    logic [IDX_W-1:0] csr_idx;
    logic [IDX_W-1:0] alu_idx;
    logic [63:0] csr_pc;
    logic [63:0] alu_pc;
    logic ok;
    csr_write("mtvec for lock", `OOE_CSR_MTVEC, 64'h1000);
    csr_write("mie for lock", `OOE_CSR_MIE, 64'h80);
    csr_write("mstatus for lock", `OOE_CSR_MSTATUS, MSTATUS_MIE);
    traces.delete();
    csr_pc = next_pc;
    next_pc += 4;
    dispatch(make_entry(
             `OOE_OPC_CSR, `OOE_CSR_RS, csr_pc, 32'h3400_2573, 1'b0, 1'b0, 5'd0, 1'b0, 8'd44),
             csr_idx);
    wait_head(csr_idx, ok);
    check("lock enabled", 64'(ok), 64'd1);
    irq_timer = 1'b1;
    step(5);
    check("lock no early trap", 64'(redirects.size()), 64'd0);
    check("lock still enabled", 64'(head_exec_enable), 64'd1);
    csr_req_valid = 1'b1;
    csr_req_addr  = `OOE_CSR_MSCRATCH;
    csr_req_func  = `OOE_CSR_RS;
    csr_req_wdata = 64'd0;
    step();
    csr_req_valid = 1'b0;
    complete(csr_idx, `OOE_CMPL_ALU0, 1'b0, 5'd0, 64'd0);
    step(4);
    check("lock op retired", 64'(traces.size()), 64'd1);
    if (traces.size() == 1) begin
      check("lock op trace pc", traces[0].pc, csr_pc);
      check("lock op not a trap", 64'(traces[0].trap), 64'd0);
    end
    traces.delete();
    alu_pc = next_pc;
    next_pc += 4;
    dispatch(make_entry(`OOE_OPC_ALU, 6'd0, alu_pc, 32'h13, 1'b0, 1'b0, 5'd0, 1'b0, 8'd45),
             alu_idx);
    step(6);
    expect_redirect("lock irq", `OOE_RDR_TRAP, 64'h1000);
    expect_trap_trace("lock irq", alu_pc, 1'b1, `OOE_IRQ_MTI, 64'd0);
    irq_timer = 1'b0;
    step(2);
  endtask

  task automatic kill_test();
    logic [IDX_W-1:0] base;
    base = rob_tail;
    rob_alloc_count = 3'd4;
    step();
    rob_alloc_count = 3'd0;
    rob_write_valid = 4'b1111;
    for (int slot = 0; slot < W; slot++) begin
      rob_write_idx[slot*IDX_W+:IDX_W] = IDX_W'((int'(base) + slot) % ROB_DEPTH);
      rob_write_entry[slot*`OOE_ROBE_W+:`OOE_ROBE_W] = make_entry(
          (slot == 1) ? `OOE_OPC_BRANCH : `OOE_OPC_ALU,
          6'd0,
          next_pc + 64'(4 * slot),
          32'h13,
          1'b0,
          1'b0,
          5'd0,
          1'b0,
          (slot == 1) ? 8'd0 : 8'(90 + slot)
      );
    end
    step();
    rob_write_valid = '0;
    // the branch completes and kills in the same cycle
    cmpl_valid = 6'b000011;
    cmpl_rob[0+:IDX_W] = base;
    cmpl_rob[IDX_W+:IDX_W] = IDX_W'((int'(base) + 1) % ROB_DEPTH);
    cmpl_exc = '0;
    kill_valid = 1'b1;
    kill_rob = IDX_W'((int'(base) + 1) % ROB_DEPTH);
    kill_redirect_pc = 64'h9000;
    step();
    cmpl_valid = '0;
    kill_valid = 1'b0;
    step(5);
    expect_redirect("kill", `OOE_RDR_BRANCH, 64'h9000);
    expect_no_redirect("kill");
    check("kill retired two", 64'(traces.size()), 64'd2);
    check("kill tail", 64'(rob_tail), 64'((int'(base) + 2) % ROB_DEPTH));
    check("kill free count", 64'(rob_free_count), 64'(ROB_DEPTH));
    next_pc = 64'h9000;
    traces.delete();
  endtask

  // ---------------------------------------------------------------------------
  // ORDERING FLUSH
  // ---------------------------------------------------------------------------
  // Four ops with a load in slot 2. The load is marked in the cycle that the
  // group completes, which is the latest a mark can come. The two older ops
  // retire, the load does not, and the flush refetches the load's own pc with
  // no trap in the trace.
  task automatic order_group(input string name, input int load_slot, input bit mark_early,
                             input bit older_exc);
    logic [IDX_W-1:0] base;
    logic [IDX_W-1:0] load_idx;
    logic [`OOE_ROBE_W-1:0] entry;
    logic [63:0] load_pc;
    base = rob_tail;
    load_idx = IDX_W'((int'(base) + load_slot) % ROB_DEPTH);
    load_pc = next_pc + 64'(4 * load_slot);
    traces.delete();
    rob_alloc_count = 3'd4;
    step();
    rob_alloc_count = 3'd0;
    rob_write_valid = 4'b1111;
    for (int slot = 0; slot < W; slot++) begin
      rob_write_idx[slot*IDX_W+:IDX_W] = IDX_W'((int'(base) + slot) % ROB_DEPTH);
      entry = make_entry((slot == load_slot) ? `OOE_OPC_LOAD : `OOE_OPC_ALU, 6'd3,
                         next_pc + 64'(4 * slot), 32'h3, 1'b0, 1'b0, 5'd0, 1'b0,
                         8'(110 + slot));
      entry[`OOE_ROBE_IS_LOAD] = (slot == load_slot);
      rob_write_entry[slot*`OOE_ROBE_W+:`OOE_ROBE_W] = entry;
    end
    step();
    rob_write_valid = '0;
    if (mark_early) begin
      order_flush_valid = 1'b1;
      order_flush_rob = load_idx;
      step();
      order_flush_valid = 1'b0;
      step(3);
      check({name, " waits for completion"}, 64'(traces.size()), 64'd0);
    end
    cmpl_valid = 6'b001111;
    for (int slot = 0; slot < W; slot++) begin
      cmpl_rob[slot*IDX_W+:IDX_W] = IDX_W'((int'(base) + slot) % ROB_DEPTH);
      cmpl_exc[slot] = older_exc && (slot == 0);
      cmpl_cause[slot*5+:5] = `OOE_EXC_LOAD_ACCESS;
      cmpl_tval[slot*64+:64] = 64'h8000_3000;
    end
    order_flush_valid = !mark_early;
    order_flush_rob = load_idx;
    step();
    cmpl_valid = '0;
    cmpl_exc = '0;
    order_flush_valid = 1'b0;
    step(6);
    if (older_exc) begin
      expect_redirect({name, " trap first"}, `OOE_RDR_TRAP, 64'h1000);
      expect_trap_trace({name, " trap first"}, next_pc, 1'b0, `OOE_EXC_LOAD_ACCESS,
                        64'h8000_3000);
    end else begin
      expect_redirect(name, `OOE_RDR_ORDER, load_pc);
      check({name, " older retired"}, 64'(traces.size()), 64'(load_slot));
      for (int t = 0; t < traces.size(); t++) begin
        check({name, " trace pc"}, traces[t].pc, next_pc + 64'(4 * t));
        check({name, " no trap"}, 64'(traces[t].trap), 64'd0);
      end
    end
    expect_no_redirect(name);
    check({name, " free count"}, 64'(rob_free_count), 64'(ROB_DEPTH));
    traces.delete();
    next_pc = load_pc;
  endtask

  // A mark on a load that a branch kill removes does not follow its entry.
  task automatic order_mark_killed();
    logic [IDX_W-1:0] branch_idx;
    logic [IDX_W-1:0] load_idx;
    logic [IDX_W-1:0] reuse_idx;
    logic [`OOE_ROBE_W-1:0] entry;
    traces.delete();
    dispatch(make_entry(`OOE_OPC_BRANCH, 6'd0, next_pc, 32'h63, 1'b0, 1'b0, 5'd0, 1'b0, 8'd0),
             branch_idx);
    entry = make_entry(`OOE_OPC_LOAD, 6'd3, next_pc + 4, 32'h3, 1'b0, 1'b0, 5'd0, 1'b0, 8'd120);
    entry[`OOE_ROBE_IS_LOAD] = 1'b1;
    dispatch(entry, load_idx);
    complete(load_idx, `OOE_CMPL_LOAD, 1'b0, 5'd0, 64'd0);
    order_flush_valid = 1'b1;
    order_flush_rob = load_idx;
    cmpl_valid = '0;
    cmpl_valid[0] = 1'b1;
    cmpl_rob[0+:IDX_W] = branch_idx;
    cmpl_exc = '0;
    kill_valid = 1'b1;
    kill_rob = branch_idx;
    kill_redirect_pc = 64'hA000;
    step();
    order_flush_valid = 1'b0;
    cmpl_valid = '0;
    kill_valid = 1'b0;
    dispatch(make_entry(`OOE_OPC_ALU, 6'd0, 64'hA000, 32'h13, 1'b0, 1'b0, 5'd0, 1'b0, 8'd121),
             reuse_idx);
    check("order killed entry reused", 64'(reuse_idx), 64'(load_idx));
    complete(reuse_idx, 0, 1'b0, 5'd0, 64'd0);
    step(6);
    expect_redirect("order killed", `OOE_RDR_BRANCH, 64'hA000);
    expect_no_redirect("order killed");
    check("order killed retired", 64'(traces.size()), 64'd2);
    check("order killed free count", 64'(rob_free_count), 64'(ROB_DEPTH));
    traces.delete();
    next_pc = 64'hA004;
  endtask

  task automatic order_flush_test();
    order_group("order slot 2", 2, 1'b0, 1'b0);
    order_group("order slot 0", 0, 1'b0, 1'b0);
    order_group("order slot 3 marked early", 3, 1'b1, 1'b0);
    order_group("order behind trap", 2, 1'b0, 1'b1);
    order_mark_killed();
  endtask

  // The middle op completes with an exception behind an unfinished head, then a
  // younger op is written. The exception must still be taken at the middle op.
  task automatic younger_write();
    logic [IDX_W-1:0] head_idx;
    logic [IDX_W-1:0] fault_idx;
    logic [IDX_W-1:0] young_idx;
    logic [63:0] head_pc;
    logic [63:0] fault_pc;
    logic [63:0] trap_base;
    csr_read("younger write mtvec", `OOE_CSR_MTVEC, trap_base);
    trap_base[1:0] = 2'b00;
    traces.delete();
    redirects.delete();
    head_pc  = next_pc;
    fault_pc = next_pc + 64'd4;
    next_pc += 12;
    dispatch(make_entry(`OOE_OPC_ALU, 6'd0, head_pc, 32'h13, 1'b0, 1'b0, 5'd0, 1'b0, 8'd70),
             head_idx);
    dispatch(make_entry(
             `OOE_OPC_LOAD, `OOE_MEM_H, fault_pc, 32'h0011_1083, 1'b0, 1'b0, 5'd0, 1'b0, 8'd71),
             fault_idx);
    complete(fault_idx, `OOE_CMPL_LOAD, 1'b1, `OOE_EXC_LOAD_MISALIGNED, 64'h8000_2001);
    dispatch(make_entry(`OOE_OPC_ALU, 6'd0, fault_pc + 64'd4, 32'h13, 1'b0, 1'b0, 5'd0, 1'b0, 8'd72
             ), young_idx);
    step(2);
    check("younger write head waits", 64'(traces.size()), 64'd0);
    complete(head_idx, 0, 1'b0, 5'd0, 64'd0);
    step(6);
    check("younger write traced", 64'(traces.size()), 64'd2);
    if (traces.size() == 2) check("younger write head pc", traces[0].pc, head_pc);
    expect_redirect("younger write", `OOE_RDR_TRAP, trap_base);
    expect_no_redirect("younger write");
    expect_trap_trace("younger write", fault_pc, 1'b0, `OOE_EXC_LOAD_MISALIGNED, 64'h8000_2001);
    check("younger write free count", 64'(rob_free_count), 64'(ROB_DEPTH));
    check("younger write young idx", 64'(young_idx), 64'((int'(fault_idx) + 1) % ROB_DEPTH));
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM STREAM
  // ---------------------------------------------------------------------------
  // Groups of up to four ops are allocated, written a cycle later and completed
  // in random order, some at dispatch. Quiet phases let the buffer drain, so an
  // op is written and read at the head in one cycle, and busy phases fill it
  // past the wrap. The trace and the commit ports must give every op back in
  // order with the fields it was written with, and no op may retire before it
  // was done.
  //
  // With kills on, some ops are branches, which complete only on ALU0. A
  // written branch either resolves later or is completed and kills in the same
  // cycle, the oldest one in half of the kills so that the tail falls back
  // next to the retiring head. As the engine does,
  // the kill cycle allocates nothing and drops the group that was due to be
  // written, and the ops after the kill are allocated at the branch + 1, into
  // the killed rows.
  typedef struct {
    int          seq;
    logic [IDX_W-1:0] idx;
    bit          control;
    logic [63:0] pc;
    logic [31:0] insn;
    logic [4:0]  rd;
    logic        dst_valid;
    logic [7:0]  dst;
    logic [7:0]  stale;
  } stream_op_t;

  localparam int HeadWindow = 8;

  stream_op_t stream_traced[$];
  stream_op_t stream_committed[$];
  longint stream_done_edge[int];
  bit stream_on = 1'b0;
  longint stream_edge = 0;
  longint stream_kill_edge = -10;
  bit stream_kill_unretired;
  int stream_kills_beside_retire;

  always @(posedge clk) stream_edge <= stream_edge + 1;

  always @(negedge clk) begin
    stream_op_t op;
    if (rst_n && gclk_ran && stream_on) begin
      if ((commit_valid != '0) && stream_kill_unretired && (stream_edge - stream_kill_edge <= 1)) begin
        stream_kills_beside_retire++;
        stream_kill_unretired = 1'b0;
      end
      for (int slot = 0; slot < W; slot++) begin
        if (commit_valid[slot]) begin
          if (stream_committed.size() == 0) begin
            failed++;
            $display("FAIL stream: unexpected commit in slot %0d", slot);
          end else begin
            op = stream_committed.pop_front();
            check("stream commit rd", 64'(commit_rd[slot*5+:5]), 64'(op.rd));
            check("stream commit dst valid", 64'(commit_dst_valid[slot]), 64'(op.dst_valid));
            check("stream commit dst", 64'(commit_dst_preg[slot*8+:8]), 64'(op.dst));
            check("stream commit stale", 64'(commit_stale_preg[slot*8+:8]), 64'(op.stale));
            if (!stream_done_edge.exists(op.seq) || (stream_done_edge[op.seq] > stream_edge)) begin
              failed++;
              $display("FAIL stream: op %0d at row %0d retired before it was done, cycle %0d",
                       op.seq, op.idx, stream_edge);
            end
          end
        end
      end
    end
  end

  function automatic logic [`OOE_ROBE_W-1:0] stream_entry(input stream_op_t op, input logic done);
    logic [`OOE_ROBE_W-1:0] entry;
    entry = '0;
    entry[`OOE_ROBE_PC_MSB:`OOE_ROBE_PC_LSB] = op.pc;
    entry[`OOE_ROBE_INSN_MSB:`OOE_ROBE_INSN_LSB] = op.insn;
    entry[`OOE_ROBE_OPC_MSB:`OOE_ROBE_OPC_LSB] =
        !op.control ? `OOE_OPC_ALU : op.dst_valid ? `OOE_OPC_JAL : `OOE_OPC_BRANCH;
    entry[`OOE_ROBE_RD_MSB:`OOE_ROBE_RD_LSB] = op.rd;
    entry[`OOE_ROBE_DST_VALID] = op.dst_valid;
    entry[`OOE_ROBE_DST_MSB:`OOE_ROBE_DST_LSB] = op.dst;
    entry[`OOE_ROBE_STALE_MSB:`OOE_ROBE_STALE_LSB] = op.stale;
    entry[`OOE_ROBE_DONE] = done;
    return entry;
  endfunction

  function automatic int ring_distance(input logic [IDX_W-1:0] from, input logic [IDX_W-1:0] to);
    return (int'(to) - int'(from) + ROB_DEPTH) % ROB_DEPTH;
  endfunction

  task automatic random_stream(input string name, input int total, input int seed, input bit kills);
    stream_op_t group_op[W];
    logic group_done[W];
    int group_size;
    stream_op_t op_of[int];
    int waiting[$];
    int written[$];
    int branches[$];
    int allocated;
    int picked;
    int busy;
    int cycle;
    int seq;
    logic [IDX_W-1:0] tail;
    bit tail_checked;
    redirect_t expected_redirects[$];
    bit killed_row[ROB_DEPTH];
    int kill_count;
    int killed_ops;
    int depth_count[4];
    int kills_in_window;
    int rewrites_in_window;
    int traced_total;
    void'($urandom(seed));
    traces.delete();
    redirects.delete();
    stream_traced.delete();
    stream_committed.delete();
    stream_done_edge.delete();
    stream_kill_unretired = 1'b0;
    stream_kills_beside_retire = 0;
    stream_on = 1'b1;
    group_size = 0;
    allocated = 0;
    cycle = 0;
    seq = 0;
    busy = 1;
    tail = rob_tail;
    tail_checked = 1'b0;
    for (int row = 0; row < ROB_DEPTH; row++) killed_row[row] = 1'b0;
    kill_count = 0;
    killed_ops = 0;
    for (int bucket = 0; bucket < 4; bucket++) depth_count[bucket] = 0;
    kills_in_window = 0;
    rewrites_in_window = 0;
    while ((allocated < total) || (group_size != 0) || (waiting.size() != 0) ||
           (branches.size() != 0)) begin
      int branch;
      if (cycle % 97 == 0) busy = $urandom_range(0, 2);
      if (!tail_checked || (rob_tail !== tail)) begin
        check({name, " tail"}, 64'(rob_tail), 64'(tail));
        tail_checked = 1'b1;
      end

      // PICK A BRANCH TO KILL
      branch = -1;
      if (kills && (branches.size() != 0) && ($urandom_range(0, 5) == 0)) begin
        branch = ($urandom_range(0, 1) != 0) ? branches[0] :
            branches[$urandom_range(0, branches.size() - 1)];
      end

      // WRITE THE GROUP ALLOCATED LAST CYCLE
      rob_write_valid = '0;
      written.delete();
      if (branch < 0) begin
        for (int slot = 0; slot < group_size; slot++) begin
          rob_write_valid[slot] = 1'b1;
          rob_write_idx[slot*IDX_W+:IDX_W] = group_op[slot].idx;
          rob_write_entry[slot*`OOE_ROBE_W+:`OOE_ROBE_W] =
              stream_entry(group_op[slot], group_done[slot]);
          if (group_op[slot].control) branches.push_back(group_op[slot].seq);
          else if (!group_done[slot]) written.push_back(group_op[slot].seq);
          else stream_done_edge[group_op[slot].seq] = stream_edge + 1;
          if (killed_row[group_op[slot].idx]) begin
            if (ring_distance(rob_head, group_op[slot].idx) < HeadWindow) rewrites_in_window++;
            killed_row[group_op[slot].idx] = 1'b0;
          end
        end
      end

      // KILL EVERY OP AFTER THE BRANCH
      kill_valid = 1'b0;
      if (branch >= 0) begin
        int depth;
        depth = 0;
        while ((stream_committed.size() != 0) && (stream_committed[$].seq > branch)) begin
          killed_row[stream_committed[$].idx] = 1'b1;
          void'(stream_committed.pop_back());
          void'(stream_traced.pop_back());
          depth++;
        end
        for (int i = waiting.size() - 1; i >= 0; i--) begin
          if (waiting[i] > branch) waiting.delete(i);
        end
        for (int i = branches.size() - 1; i >= 0; i--) begin
          if (branches[i] >= branch) branches.delete(i);
        end
        kill_valid = 1'b1;
        kill_rob = op_of[branch].idx;
        kill_redirect_pc = {$urandom(), $urandom()};
        kill_redirect_pc[1:0] = 2'b00;
        expected_redirects.push_back('{pc: kill_redirect_pc, reason: `OOE_RDR_BRANCH});
        if (ring_distance(rob_head, op_of[branch].idx) < HeadWindow - 1) kills_in_window++;
        tail = IDX_W'((int'(op_of[branch].idx) + 1) % ROB_DEPTH);
        stream_kill_edge = stream_edge + 1;
        stream_kill_unretired = 1'b1;
        kill_count++;
        killed_ops += depth;
        depth_count[(depth == 0) ? 0 : (depth < 5) ? 1 : (depth < 17) ? 2 : 3]++;
      end

      // COMPLETE OPS WRITTEN IN EARLIER CYCLES
      cmpl_valid = '0;
      cmpl_exc   = '0;
      if (branch >= 0) begin
        cmpl_valid[`OOE_CMPL_ALU0] = 1'b1;
        cmpl_rob[`OOE_CMPL_ALU0*IDX_W+:IDX_W] = op_of[branch].idx;
        stream_done_edge[branch] = stream_edge + 1;
      end else if ((branches.size() != 0) && ($urandom_range(0, 5) == 0)) begin
        picked = $urandom_range(0, branches.size() - 1);
        cmpl_valid[`OOE_CMPL_ALU0] = 1'b1;
        cmpl_rob[`OOE_CMPL_ALU0*IDX_W+:IDX_W] = op_of[branches[picked]].idx;
        stream_done_edge[branches[picked]] = stream_edge + 1;
        branches.delete(picked);
      end
      for (int port = cmpl_valid[`OOE_CMPL_ALU0] ? 1 : 0; port < `OOE_NUM_CMPL; port++) begin
        if ((waiting.size() != 0) && ($urandom_range(0, 3) < ((busy == 0) ? 1 : 3))) begin
          picked = $urandom_range(0, waiting.size() - 1);
          cmpl_valid[port] = 1'b1;
          cmpl_rob[port*IDX_W+:IDX_W] = op_of[waiting[picked]].idx;
          stream_done_edge[waiting[picked]] = stream_edge + 1;
          waiting.delete(picked);
        end
      end
      foreach (written[i]) waiting.push_back(written[i]);

      // ALLOCATE THE NEXT GROUP
      group_size = (busy == 2) ? $urandom_range(0, 1) : $urandom_range(0, 4);
      if (branch >= 0) group_size = 0;
      if (group_size > total - allocated) group_size = total - allocated;
      if (group_size > int'(rob_free_count)) group_size = int'(rob_free_count);
      for (int slot = 0; slot < group_size; slot++) begin
        group_op[slot].seq = seq;
        group_op[slot].idx = IDX_W'((int'(tail) + slot) % ROB_DEPTH);
        group_op[slot].pc = {$urandom(), $urandom()};
        group_op[slot].pc[1:0] = 2'b00;
        group_op[slot].insn = $urandom();
        group_op[slot].rd = 5'($urandom_range(0, 31));
        group_op[slot].dst_valid = ($urandom_range(0, 3) != 0);
        group_op[slot].dst = 8'($urandom_range(1, 159));
        group_op[slot].stale = 8'($urandom_range(0, 159));
        group_done[slot] = ($urandom_range(0, 2) == 0);
        group_op[slot].control = kills && !group_done[slot] && ($urandom_range(0, 3) == 0);
        op_of[seq] = group_op[slot];
        stream_traced.push_back(group_op[slot]);
        stream_committed.push_back(group_op[slot]);
        seq++;
      end
      tail = IDX_W'((int'(tail) + group_size) % ROB_DEPTH);
      rob_alloc_count = 3'(group_size);
      allocated += group_size;
      step();
      cycle++;
    end
    rob_write_valid = '0;
    rob_alloc_count = '0;
    cmpl_valid = '0;
    kill_valid = 1'b0;
    for (int wait_cycle = 0; wait_cycle < 20; wait_cycle++) begin
      if (stream_committed.size() == 0) break;
      step();
    end
    step(2);
    stream_on = 1'b0;
    traced_total = stream_traced.size();
    check({name, " all committed"}, 64'(stream_committed.size()), 64'd0);
    check({name, " traced count"}, 64'(traces.size()), 64'(traced_total));
    for (int op = 0; (op < traced_total) && (op < traces.size()); op++) begin
      check({name, " trace pc"}, traces[op].pc, stream_traced[op].pc);
      check({name, " trace insn"}, 64'(traces[op].insn), 64'(stream_traced[op].insn));
      check({name, " trace rd valid"}, 64'(traces[op].rd_valid),
            64'(stream_traced[op].dst_valid && (stream_traced[op].rd != 5'd0)));
      if (stream_traced[op].dst_valid && (stream_traced[op].rd != 5'd0)) begin
        check({name, " trace rd value"}, traces[op].rd_value,
              64'h5A00 + 64'(stream_traced[op].dst));
      end
      check({name, " trace no trap"}, 64'(traces[op].trap), 64'd0);
    end
    check({name, " free count"}, 64'(rob_free_count), 64'(ROB_DEPTH));
    check({name, " redirect count"}, 64'(redirects.size()), 64'(expected_redirects.size()));
    for (int i = 0; (i < redirects.size()) && (i < expected_redirects.size()); i++) begin
      check({name, " redirect reason"}, 64'(redirects[i].reason),
            64'(expected_redirects[i].reason));
      check({name, " redirect pc"}, redirects[i].pc, expected_redirects[i].pc);
    end
    redirects.delete();
    if (kills) begin
      $display("%s: %0d ops retired, %0d killed by %0d kills (depth 0: %0d, 1-4: %0d, 5-16: %0d, 17+: %0d)",
               name, traced_total, killed_ops, kill_count, depth_count[0], depth_count[1],
               depth_count[2], depth_count[3]);
      $display("%s: %0d kills left the tail in the head window, %0d retired beside a kill, %0d killed rows rewritten in the head window",
               name, kills_in_window, stream_kills_beside_retire, rewrites_in_window);
      check({name, " kills reach the head window"}, 64'(kills_in_window > 0), 64'd1);
      check({name, " kills beside retirement"}, 64'(stream_kills_beside_retire > 0), 64'd1);
      check({name, " killed rows rewritten in the head window"}, 64'(rewrites_in_window > 0), 64'd1);
    end
    traces.delete();
  endtask

  initial begin
    #2_000_000;
    $display("FAIL timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
