`include "ooe_defs.vh"

// Port rules of ooe_core, bound to the core instance.
module ooe_tb_checkers (
    input logic                              clk,
    input logic                              rst_n,
    input logic [`OOE_WIDTH-1:0]             s_dispatch_valid,
    input logic [`OOE_WIDTH-1:0]             s_dispatch_ready,
    input logic                              m_redirect_valid,
    input logic [`OOE_RDR_W-1:0]             m_redirect_reason,
    input logic                              m_branch_valid,
    input logic                              m_branch_taken,
    input logic [1:0]                        m_branch_kind,
    input logic                              m_axi_arvalid,
    input logic                              m_axi_arready,
    input logic [`OOE_AXI_ID_W-1:0]          m_axi_arid,
    input logic [`OOE_AXI_ADDR_W-1:0]        m_axi_araddr,
    input logic [7:0]                        m_axi_arlen,
    input logic [2:0]                        m_axi_arsize,
    input logic [1:0]                        m_axi_arburst,
    input logic                              m_axi_rvalid,
    input logic                              m_axi_rready,
    input logic [`OOE_AXI_ID_W-1:0]          m_axi_rid,
    input logic [`OOE_AXI_DATA_W-1:0]        m_axi_rdata,
    input logic [1:0]                        m_axi_rresp,
    input logic                              m_axi_rlast,
    input logic                              m_axi_awvalid,
    input logic                              m_axi_awready,
    input logic [`OOE_AXI_ID_W-1:0]          m_axi_awid,
    input logic [`OOE_AXI_ADDR_W-1:0]        m_axi_awaddr,
    input logic [7:0]                        m_axi_awlen,
    input logic [2:0]                        m_axi_awsize,
    input logic [1:0]                        m_axi_awburst,
    input logic                              m_axi_wvalid,
    input logic                              m_axi_wready,
    input logic [`OOE_AXI_DATA_W-1:0]        m_axi_wdata,
    input logic [`OOE_AXI_STRB_W-1:0]        m_axi_wstrb,
    input logic                              m_axi_wlast,
    input logic                              m_axi_bvalid,
    input logic                              m_axi_bready,
    input logic [`OOE_AXI_ID_W-1:0]          m_axi_bid,
    input logic [1:0]                        m_axi_bresp,
    input logic                              irq_external,
    input logic                              irq_timer,
    input logic                              irq_software,
    input logic [63:0]                       mtime,
    input logic [`OOE_WIDTH-1:0]             m_trace_valid,
    input logic [`OOE_WIDTH-1:0]             m_trace_trap_valid,
    input logic [`OOE_WIDTH-1:0]             m_trace_mem_valid,
    input logic [`OOE_WIDTH-1:0]             m_trace_mem_write,
    input logic [`OOE_WIDTH*64-1:0]          m_trace_mem_addr,
    input logic [`OOE_WIDTH*2-1:0]           m_trace_mem_size,
    input logic                              sleep
);

  function automatic bit is_prefix(logic [`OOE_WIDTH-1:0] bits);
    return ((bits + 1) & bits) == 0;
  endfunction

  // Index of the highest set bit plus one
  function automatic int count_prefix(logic [`OOE_WIDTH-1:0] bits);
    int n = 0;
    for (int i = 0; i < `OOE_WIDTH; i++) if (bits[i]) n = i + 1;
    return n;
  endfunction

  // DISPATCH
  dispatch_ready_prefix: assert property (@(posedge clk) disable iff (!rst_n)
      is_prefix(s_dispatch_ready))
    else $error("dispatch ready %b is not a prefix", s_dispatch_ready);
  dispatch_valid_prefix: assert property (@(posedge clk) disable iff (!rst_n)
      is_prefix(s_dispatch_valid))
    else $error("dispatch valid %b is not a prefix", s_dispatch_valid);

  // TRACE
  trace_valid_prefix: assert property (@(posedge clk) disable iff (!rst_n)
      is_prefix(m_trace_valid))
    else $error("trace valid %b is not a prefix", m_trace_valid);
  trace_trap_last: assert property (@(posedge clk) disable iff (!rst_n)
      (m_trace_trap_valid & m_trace_valid) == 0 ||
      (m_trace_trap_valid & m_trace_valid) == (1 << (count_prefix(m_trace_valid) - 1)))
    else $error("trace trap %b is not the last valid slot of %b", m_trace_trap_valid,
                m_trace_valid);
  trace_trap_alone: assert property (@(posedge clk) disable iff (!rst_n)
      (m_trace_trap_valid & m_trace_valid) != 0 |-> m_trace_valid == `OOE_WIDTH'(1))
    else $error("trace trap %b is not alone in slot 0 of %b", m_trace_trap_valid, m_trace_valid);

  // REDIRECT AND BRANCH PORTS
  redirect_reason_known: assert property (@(posedge clk) disable iff (!rst_n)
      m_redirect_valid |-> m_redirect_reason <= `OOE_RDR_WAKE)
    else $error("redirect reason %0d is not defined", m_redirect_reason);
  branch_kind_known: assert property (@(posedge clk) disable iff (!rst_n)
      m_branch_valid |-> m_branch_kind <= 2'd2)
    else $error("branch kind %0d is not defined", m_branch_kind);
  branch_jump_taken: assert property (@(posedge clk) disable iff (!rst_n)
      m_branch_valid && m_branch_kind != 2'd0 |-> m_branch_taken)
    else $error("jump of kind %0d reported not taken", m_branch_kind);

  // AXI HANDSHAKES, master side
  ar_stable: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_arid) &&
      $stable(m_axi_araddr))
    else $error("arvalid dropped or payload changed before arready");
  aw_stable: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awid) &&
      $stable(m_axi_awaddr))
    else $error("awvalid dropped or payload changed before awready");
  w_stable: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata) &&
      $stable(m_axi_wlast))
    else $error("wvalid dropped or payload changed before wready");
  ar_burst_stable: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> $stable(m_axi_arlen) && $stable(m_axi_arsize) &&
      $stable(m_axi_arburst))
    else $error("arlen, arsize or arburst changed before arready");
  aw_burst_stable: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> $stable(m_axi_awlen) && $stable(m_axi_awsize) &&
      $stable(m_axi_awburst))
    else $error("awlen, awsize or awburst changed before awready");
  w_strobe_stable: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> $stable(m_axi_wstrb))
    else $error("wstrb changed before wready");

  // AXI HANDSHAKES, slave side, which checks the L2 model itself
  r_stable: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid)
    else $error("rvalid dropped before rready");
  b_stable: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid)
    else $error("bvalid dropped before bready");
  r_payload_stable: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && !m_axi_rready |=> $stable(m_axi_rid) && $stable(m_axi_rdata) &&
      $stable(m_axi_rresp) && $stable(m_axi_rlast))
    else $error("read beat changed before rready");
  b_payload_stable: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && !m_axi_bready |=> $stable(m_axi_bid) && $stable(m_axi_bresp))
    else $error("write response changed before bready");

  // SLEEP
  // The engine takes no op and starts no AXI transfer while its clock is
  // stopped, because WFI waits for the data cache to go idle first.
  sleep_no_dispatch: assert property (@(posedge clk) disable iff (!rst_n)
      sleep |-> s_dispatch_ready == 0)
    else $error("dispatch ready %b while asleep", s_dispatch_ready);
  sleep_no_axi_request: assert property (@(posedge clk) disable iff (!rst_n)
      sleep |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid)
    else $error("AXI request while asleep: ar %b aw %b w %b", m_axi_arvalid, m_axi_awvalid,
                m_axi_wvalid);

  // OUTSTANDING TRANSACTIONS
  // A write is outstanding from its address or its last data beat, whichever
  // comes first, to its response. A burst that ends at an edge frees its ID
  // for an address accepted at the same edge, as the L2 model does.
  localparam int IDS = 1 << `OOE_AXI_ID_W;

  logic [IDS-1:0] read_busy_reg;
  logic [IDS-1:0] write_busy_reg;
  logic [IDS-1:0] read_done;
  logic [IDS-1:0] write_done;
  logic [IDS-1:0] read_held;  // still outstanding after this edge's responses
  logic [IDS-1:0] write_held;
  int             reads_outstanding_reg;
  int             write_addresses_reg;  // accepted addresses without a response
  int             write_bursts_reg;  // complete data bursts without a response

  assign read_done  = (m_axi_rvalid && m_axi_rready && m_axi_rlast) ? IDS'(1) << m_axi_rid : '0;
  assign write_done = (m_axi_bvalid && m_axi_bready) ? IDS'(1) << m_axi_bid : '0;
  assign read_held  = read_busy_reg & ~read_done;
  assign write_held = write_busy_reg & ~write_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_busy_reg <= '0;
      write_busy_reg <= '0;
      reads_outstanding_reg <= 0;
      write_addresses_reg <= 0;
      write_bursts_reg <= 0;
    end else begin
      read_busy_reg <= read_held |
          ((m_axi_arvalid && m_axi_arready) ? IDS'(1) << m_axi_arid : '0);
      write_busy_reg <= write_held |
          ((m_axi_awvalid && m_axi_awready) ? IDS'(1) << m_axi_awid : '0);
      reads_outstanding_reg <= reads_outstanding_reg + int'(m_axi_arvalid && m_axi_arready) -
          int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      write_addresses_reg <= write_addresses_reg + int'(m_axi_awvalid && m_axi_awready) -
          int'(m_axi_bvalid && m_axi_bready);
      write_bursts_reg <= write_bursts_reg + int'(m_axi_wvalid && m_axi_wready && m_axi_wlast) -
          int'(m_axi_bvalid && m_axi_bready);
    end
  end

  read_id_unique: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && m_axi_arready |-> !read_held[m_axi_arid])
    else $error("read ID %0d accepted while a read with that ID is outstanding", m_axi_arid);
  write_id_unique: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && m_axi_awready |-> !write_held[m_axi_awid])
    else $error("write ID %0d accepted while a write with that ID is outstanding", m_axi_awid);

  // The data cache is idle before the clock stops, so nothing may be in flight
  // in any cycle with sleep high.
  sleep_no_axi_outstanding: assert property (@(posedge clk) disable iff (!rst_n)
      sleep |-> reads_outstanding_reg == 0 && write_addresses_reg == 0 && write_bursts_reg == 0)
    else $error("AXI transaction outstanding while asleep: %0d reads, %0d write addresses and %0d write bursts without a response",
                reads_outstanding_reg, write_addresses_reg, write_bursts_reg);

  // INTERRUPT INPUTS
  // A line is a level that the source holds until software clears it there,
  // so it may only fall after a retired store to the mailbox or to mtimecmp,
  // or in reset. mtime never runs backwards outside reset.
  logic [2:0] lines;
  logic [2:0] lines_last_reg = 3'b0;
  logic [2:0] cleared_reg = 3'b0;  // a clearing store retired since the line rose
  logic       rst_n_last_reg = 1'b0;
  logic [63:0] mtime_last_reg = '0;

  assign lines = {irq_external, irq_timer, irq_software};

  function automatic bit clearing_store();
    for (int i = 0; i < `OOE_WIDTH; i++) begin
      if (m_trace_valid[i] && !m_trace_trap_valid[i] && m_trace_mem_valid[i] &&
          m_trace_mem_write[i] && m_trace_mem_size[2*i+:2] == 2'd3 &&
          (m_trace_mem_addr[64*i+:64] == ooe_tb_pkg::MAILBOX_ADDR ||
           m_trace_mem_addr[64*i+:64] == ooe_tb_pkg::MTIMECMP_ADDR))
        return 1;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    for (int i = 0; i < 3; i++) begin
      if (rst_n && rst_n_last_reg && lines_last_reg[i] && !lines[i] && !cleared_reg[i])
        ooe_tb_pkg::tb_error($sformatf("interrupt line %0d (0 MSI, 1 MTI, 2 MEI) fell with no clearing store since it rose", i));
    end
    if (rst_n && rst_n_last_reg && mtime < mtime_last_reg)
      ooe_tb_pkg::tb_error($sformatf("mtime ran back from %0d to %0d", mtime_last_reg, mtime));
    // A line held high through reset counts as risen in reset.
    for (int i = 0; i < 3; i++) begin
      if (clearing_store()) cleared_reg[i] <= 1'b1;
      else if (lines[i] && (!lines_last_reg[i] || !rst_n)) cleared_reg[i] <= 1'b0;
      else if (!rst_n) cleared_reg[i] <= 1'b1;
    end
    lines_last_reg <= lines;
    rst_n_last_reg <= rst_n;
    mtime_last_reg <= mtime;
  end

  // QUIET IN RESET
  // From the second cycle of reset every flop is cleared, so the outputs must
  // be low. In the first cycle the transfer outputs are gated by rst_n and
  // must already be low, while sleep is still allowed to show its old value.
  // The first-cycle check counts as a test error instead of stopping, so that
  // the rest of the run still checks.
  function automatic bit outputs_quiet();
    return s_dispatch_ready == 0 && !m_redirect_valid && !m_branch_valid && m_trace_valid == 0 &&
           !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready;
  endfunction

  logic in_reset_reg = 1'b0;

  always @(posedge clk) in_reset_reg <= !rst_n;

  reset_quiet: assert property (@(posedge clk) !rst_n && in_reset_reg |-> outputs_quiet() && !sleep)
    else $error("an output is active in the second or a later cycle of reset");

  always @(posedge clk) begin
    if (!rst_n && !in_reset_reg && !outputs_quiet())
      ooe_tb_pkg::tb_error($sformatf(
          "first reset cycle: dispatch_ready %b redirect %b branch %b trace %b ar %b aw %b w %b r %b b %b sleep %b",
          s_dispatch_ready, m_redirect_valid, m_branch_valid, m_trace_valid, m_axi_arvalid,
          m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready, sleep));
  end

endmodule

// Commit-time redirects, WFI sleep, and the mip, time and mcycle reads that the ISA model takes from the trace.
module ooe_tb_flush_checker (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     m_redirect_valid,
    input logic [  `OOE_RDR_W-1:0]  m_redirect_reason,
    input logic [  `OOE_WIDTH-1:0]  m_trace_valid,
    input logic [`OOE_WIDTH*32-1:0] m_trace_insn,
    input logic [ `OOE_WIDTH*2-1:0] m_trace_priv,
    input logic [  `OOE_WIDTH-1:0]  m_trace_rd_valid,
    input logic [ `OOE_WIDTH*5-1:0] m_trace_rd,
    input logic [`OOE_WIDTH*64-1:0] m_trace_rd_value,
    input logic [  `OOE_WIDTH-1:0]  m_trace_trap_valid,
    input logic                     irq_external,
    input logic                     irq_timer,
    input logic                     irq_software,
    input logic [             63:0] mtime,
    input logic                     sleep
);
  import ooe_tb_pkg::tb_error;

  localparam int NONE = -1;
  localparam int HISTORY = 4096;  // cycles of interrupt lines and mtime kept
  localparam longint READ_SLACK = 4;  // cycles before the previous retirement
  localparam longint COUNT_SLACK = 4;  // cycles of mcycle around reset and sleep edges

  // STATE
  longint      cycle;
  longint      release_cycle;  // first cycle after the last reset
  longint      last_slot_cycle;
  bit          last_slot_wfi;
  int          pending_reason;  // redirect owed by the youngest retired op
  longint      pending_cycle;
  int          early_reason;  // redirect seen before the op that owes it was traced
  longint      early_cycle;
  bit          sleep_last;
  longint      running;  // cycles with the engine clock running since the last reset
  bit          count_known;  // no write of mcycle or mcountinhibit since the last reset
  logic [2:0]  line_history[HISTORY];
  logic [63:0] mtime_history[HISTORY];
  longint      running_history[HISTORY];

  // COUNTS
  longint      flush_slots;
  longint      flush_redirects;
  longint      sleeps;
  longint      mip_reads;
  longint      time_reads;
  longint      cycle_reads;

  initial begin
    cycle = 0;
    flush_slots = 0;
    flush_redirects = 0;
    sleeps = 0;
    mip_reads = 0;
    time_reads = 0;
    cycle_reads = 0;
    clear();
  end

  function automatic void clear();
    release_cycle = cycle + 1;
    last_slot_cycle = cycle;
    last_slot_wfi = 0;
    pending_reason = NONE;
    early_reason = NONE;
    sleep_last = 0;
    running = 0;
    count_known = 1;
  endfunction

  function automatic string reason_name(int reason);
    case (reason)
      `OOE_RDR_TRAP: return "TRAP";
      `OOE_RDR_MRET: return "MRET";
      `OOE_RDR_FENCE_I: return "FENCE_I";
      `OOE_RDR_SERIAL: return "SERIAL";
      `OOE_RDR_WAKE: return "WAKE";
      default: return $sformatf("reason %0d", reason);
    endcase
  endfunction

  // Reason of the redirect that a retired op or trap owes, or NONE
  function automatic int owed_reason(int slot);
    logic [31:0] insn = m_trace_insn[32*slot+:32];
    logic [2:0] funct3 = insn[14:12];
    if (m_trace_trap_valid[slot]) return `OOE_RDR_TRAP;
    if (insn == 32'h3020_0073) return `OOE_RDR_MRET;
    if (insn == 32'h1050_0073) return `OOE_RDR_WAKE;
    if (insn[6:0] == 7'h0F && funct3 == 3'd1) return `OOE_RDR_FENCE_I;
    if (insn[6:0] == 7'h73 && funct3 != 3'd0 && funct3 != 3'd4 &&
        (funct3[1:0] == 2'd1 || insn[19:15] != 5'd0))
      return `OOE_RDR_SERIAL;
    return NONE;
  endfunction

  function automatic longint read_window_start();
    longint start = last_slot_cycle - READ_SLACK;
    if (start < release_cycle) start = release_cycle;
    if (start < cycle - HISTORY + 1) start = cycle - HISTORY + 1;
    return start;
  endfunction

  // mip bits 3, 7 and 11 follow the lines with no latch, so each must match
  // its line in some cycle between the previous retirement and this one.
  function automatic void check_mip(logic [63:0] value, logic [31:0] insn);
    logic [2:0] bits = {value[11], value[7], value[3]};
    for (int line = 0; line < 3; line++) begin
      bit seen = 0;
      for (longint k = read_window_start(); k <= cycle; k++)
        if (line_history[k%HISTORY][line] == bits[line]) seen = 1;
      if (!seen)
        tb_error($sformatf("mip read %h (insn %h): bit of line %0d is %0d, but the line was not %0d in cycles %0d to %0d",
                           value, insn, line, bits[line], bits[line], read_window_start(), cycle));
    end
    mip_reads++;
  endfunction

  function automatic void check_time(logic [63:0] value, logic [31:0] insn);
    logic [63:0] low = mtime_history[read_window_start()%HISTORY];
    logic [63:0] high = mtime_history[cycle%HISTORY];
    if (value < low || value > high)
      tb_error($sformatf("time read %0d (insn %h) outside the mtime values %0d to %0d of cycles %0d to %0d",
                         value, insn, low, high, read_window_start(), cycle));
    time_reads++;
  endfunction

  // mcycle counts the cycles in which the engine clock runs, so it stands
  // still while sleep is high.
  function automatic void check_cycle(logic [63:0] value, logic [31:0] insn);
    longint low = running_history[read_window_start()%HISTORY] - COUNT_SLACK;
    longint high = running_history[cycle%HISTORY] + COUNT_SLACK;
    if (longint'(value) < low || longint'(value) > high)
      tb_error($sformatf("mcycle read %0d (insn %h) outside %0d to %0d, the cycles awake since reset",
                         value, insn, low, high));
    cycle_reads++;
  endfunction

  always @(posedge clk) begin
    cycle++;
    line_history[cycle%HISTORY] = {irq_external, irq_timer, irq_software};
    mtime_history[cycle%HISTORY] = mtime;
    running_history[cycle%HISTORY] = running;
    if (rst_n && !sleep) running++;
    if (!rst_n) clear();
    else begin
      // RETIRED OPS
      for (int i = 0; i < `OOE_WIDTH; i++) begin
        logic [31:0] insn;
        int reason;
        if (!m_trace_valid[i]) continue;
        insn = m_trace_insn[32*i+:32];
        reason = owed_reason(i);
        if (pending_reason != NONE)
          tb_error($sformatf("op %h traced while the %s redirect of cycle %0d's op is still owed",
                             insn, reason_name(pending_reason), pending_cycle));
        pending_reason = NONE;
        if (!m_trace_trap_valid[i] && insn[6:0] == 7'h73 && insn[14:12] != 3'd0 &&
            m_trace_rd_valid[i] && m_trace_rd[5*i+:5] != 5'd0) begin
          if (insn[31:20] == 12'h344) check_mip(m_trace_rd_value[64*i+:64], insn);
          if (insn[31:20] == 12'hC01) check_time(m_trace_rd_value[64*i+:64], insn);
          if ((insn[31:20] == 12'hC00 || insn[31:20] == 12'hB00) && count_known)
            check_cycle(m_trace_rd_value[64*i+:64], insn);
        end
        if (reason == `OOE_RDR_SERIAL && (insn[31:20] == 12'hB00 || insn[31:20] == 12'h320))
          count_known = 0;
        if (reason != NONE) begin
          flush_slots++;
          if (i + 1 < `OOE_WIDTH && m_trace_valid[i+1])
            tb_error($sformatf("op %h that flushes the engine is followed in its cycle by slot %0d",
                               insn, i + 1));
          if (early_reason == reason) early_reason = NONE;
          else begin
            pending_reason = reason;
            pending_cycle = cycle;
          end
        end
        last_slot_wfi = !m_trace_trap_valid[i] && insn == 32'h1050_0073 &&
            m_trace_priv[2*i+:2] == 2'd3;
        last_slot_cycle = cycle;
      end

      // An early redirect is one cycle ahead of its op's trace at most, since
      // the trace follows retirement by one cycle.
      if (early_reason != NONE && early_cycle < cycle) begin
        tb_error($sformatf("%s redirect in cycle %0d with no retired op or trap that owes it",
                           reason_name(early_reason), early_cycle));
        early_reason = NONE;
      end

      // COMMIT-TIME REDIRECTS
      if (m_redirect_valid && m_redirect_reason != `OOE_RDR_BRANCH &&
          m_redirect_reason != `OOE_RDR_ORDER) begin
        flush_redirects++;
        if (pending_reason == int'(m_redirect_reason)) pending_reason = NONE;
        else if (pending_reason != NONE)
          tb_error($sformatf("%s redirect while a %s redirect is owed", reason_name(
                             m_redirect_reason), reason_name(pending_reason)));
        else begin
          early_reason = int'(m_redirect_reason);
          early_cycle = cycle;
        end
      end

      // SLEEP
      if (sleep && !sleep_last) begin
        sleeps++;
        if (!last_slot_wfi || pending_reason != `OOE_RDR_WAKE)
          tb_error("sleep raised with no machine-mode WFI as the last retired op");
      end
      sleep_last = sleep;
    end
  end

  function automatic void report();
    $display("tb: %0d ops owing a commit-time redirect, %0d such redirects, %0d sleeps, %0d mip, %0d time and %0d mcycle reads checked",
             flush_slots, flush_redirects, sleeps, mip_reads, time_reads, cycle_reads);
  endfunction

endmodule
