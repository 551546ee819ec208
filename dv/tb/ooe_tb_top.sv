`include "ooe_defs.vh"

module ooe_tb_top #(
    parameter int ROB_DEPTH = 128,
    parameter int INT_IQ_DEPTH = 24,
    parameter int MEM_IQ_DEPTH = 20,
    parameter int NUM_TAGS = 16,
    parameter int NUM_MSHRS = 8
);
  import ooe_tb_pkg::*;

  // CLOCK AND RESET
  logic clk = 0;
  logic rst_n = 0;
  always #5 clk = ~clk;

  // CORE PORTS
  logic [`OOE_WIDTH-1:0]             dispatch_valid;
  logic [`OOE_WIDTH*`OOE_DOP_W-1:0]  dispatch_op;
  logic [`OOE_WIDTH-1:0]             dispatch_ready;
  logic                              redirect_valid;
  logic [63:0]                       redirect_pc;
  logic [`OOE_RDR_W-1:0]             redirect_reason;
  logic                              branch_valid;
  logic [63:0]                       branch_pc;
  logic                              branch_taken;
  logic [63:0]                       branch_target;
  logic                              branch_mispredict;
  logic [1:0]                        branch_kind;
  logic                              axi_arvalid;
  logic                              axi_arready;
  logic [`OOE_AXI_ID_W-1:0]          axi_arid;
  logic [`OOE_AXI_ADDR_W-1:0]        axi_araddr;
  logic [7:0]                        axi_arlen;
  logic [2:0]                        axi_arsize;
  logic [1:0]                        axi_arburst;
  logic                              axi_rvalid;
  logic                              axi_rready;
  logic [`OOE_AXI_ID_W-1:0]          axi_rid;
  logic [`OOE_AXI_DATA_W-1:0]        axi_rdata;
  logic [1:0]                        axi_rresp;
  logic                              axi_rlast;
  logic                              axi_awvalid;
  logic                              axi_awready;
  logic [`OOE_AXI_ID_W-1:0]          axi_awid;
  logic [`OOE_AXI_ADDR_W-1:0]        axi_awaddr;
  logic [7:0]                        axi_awlen;
  logic [2:0]                        axi_awsize;
  logic [1:0]                        axi_awburst;
  logic                              axi_wvalid;
  logic                              axi_wready;
  logic [`OOE_AXI_DATA_W-1:0]        axi_wdata;
  logic [`OOE_AXI_STRB_W-1:0]        axi_wstrb;
  logic                              axi_wlast;
  logic                              axi_bvalid;
  logic                              axi_bready;
  logic [`OOE_AXI_ID_W-1:0]          axi_bid;
  logic [1:0]                        axi_bresp;
  logic                              irq_external;
  logic                              irq_timer;
  logic                              irq_software;
  logic [63:0]                       mtime;
  logic [`OOE_WIDTH-1:0]             trace_valid;
  logic [`OOE_WIDTH*64-1:0]          trace_pc;
  logic [`OOE_WIDTH*32-1:0]          trace_insn;
  logic [`OOE_WIDTH*2-1:0]           trace_priv;
  logic [`OOE_WIDTH-1:0]             trace_rd_valid;
  logic [`OOE_WIDTH*5-1:0]           trace_rd;
  logic [`OOE_WIDTH*64-1:0]          trace_rd_value;
  logic [`OOE_WIDTH-1:0]             trace_mem_valid;
  logic [`OOE_WIDTH-1:0]             trace_mem_write;
  logic [`OOE_WIDTH*64-1:0]          trace_mem_addr;
  logic [`OOE_WIDTH*2-1:0]           trace_mem_size;
  logic [`OOE_WIDTH*64-1:0]          trace_mem_wdata;
  logic [`OOE_WIDTH-1:0]             trace_trap_valid;
  logic [`OOE_WIDTH-1:0]             trace_trap_interrupt;
  logic [`OOE_WIDTH*5-1:0]           trace_trap_cause;
  logic [`OOE_WIDTH*64-1:0]          trace_trap_tval;
  logic                              sleep;

  // ENGINE
  // OOE_NETLIST builds the testbench around a flat netlist of ooe_core, which
  // has no parameters and no inner hierarchy. Every statement that reaches
  // inside u_core is left out of that build. The port checks, the ISA model
  // and the commit trace stay on.
`ifndef OOE_NETLIST
  ooe_core #(
      .ROB_DEPTH   (ROB_DEPTH),
      .INT_IQ_DEPTH(INT_IQ_DEPTH),
      .MEM_IQ_DEPTH(MEM_IQ_DEPTH),
      .NUM_TAGS    (NUM_TAGS),
      .NUM_MSHRS   (NUM_MSHRS)
  ) u_core (
`else
  ooe_core u_core (
`endif
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_dispatch_valid      (dispatch_valid),
      .s_dispatch_op         (dispatch_op),
      .s_dispatch_ready      (dispatch_ready),
      .m_redirect_valid      (redirect_valid),
      .m_redirect_pc         (redirect_pc),
      .m_redirect_reason     (redirect_reason),
      .m_branch_valid        (branch_valid),
      .m_branch_pc           (branch_pc),
      .m_branch_taken        (branch_taken),
      .m_branch_target       (branch_target),
      .m_branch_mispredict   (branch_mispredict),
      .m_branch_kind         (branch_kind),
      .m_axi_arvalid         (axi_arvalid),
      .m_axi_arready         (axi_arready),
      .m_axi_arid            (axi_arid),
      .m_axi_araddr          (axi_araddr),
      .m_axi_arlen           (axi_arlen),
      .m_axi_arsize          (axi_arsize),
      .m_axi_arburst         (axi_arburst),
      .m_axi_rvalid          (axi_rvalid),
      .m_axi_rready          (axi_rready),
      .m_axi_rid             (axi_rid),
      .m_axi_rdata           (axi_rdata),
      .m_axi_rresp           (axi_rresp),
      .m_axi_rlast           (axi_rlast),
      .m_axi_awvalid         (axi_awvalid),
      .m_axi_awready         (axi_awready),
      .m_axi_awid            (axi_awid),
      .m_axi_awaddr          (axi_awaddr),
      .m_axi_awlen           (axi_awlen),
      .m_axi_awsize          (axi_awsize),
      .m_axi_awburst         (axi_awburst),
      .m_axi_wvalid          (axi_wvalid),
      .m_axi_wready          (axi_wready),
      .m_axi_wdata           (axi_wdata),
      .m_axi_wstrb           (axi_wstrb),
      .m_axi_wlast           (axi_wlast),
      .m_axi_bvalid          (axi_bvalid),
      .m_axi_bready          (axi_bready),
      .m_axi_bid             (axi_bid),
      .m_axi_bresp           (axi_bresp),
      .irq_external          (irq_external),
      .irq_timer             (irq_timer),
      .irq_software          (irq_software),
      .mtime                 (mtime),
      .m_trace_valid         (trace_valid),
      .m_trace_pc            (trace_pc),
      .m_trace_insn          (trace_insn),
      .m_trace_priv          (trace_priv),
      .m_trace_rd_valid      (trace_rd_valid),
      .m_trace_rd            (trace_rd),
      .m_trace_rd_value      (trace_rd_value),
      .m_trace_mem_valid     (trace_mem_valid),
      .m_trace_mem_write     (trace_mem_write),
      .m_trace_mem_addr      (trace_mem_addr),
      .m_trace_mem_size      (trace_mem_size),
      .m_trace_mem_wdata     (trace_mem_wdata),
      .m_trace_trap_valid    (trace_trap_valid),
      .m_trace_trap_interrupt(trace_trap_interrupt),
      .m_trace_trap_cause    (trace_trap_cause),
      .m_trace_trap_tval     (trace_trap_tval),
      .sleep                 (sleep)
  );

  // BUS-FUNCTIONAL MODELS
  ooe_tb_frontend u_frontend (
      .clk              (clk),
      .rst_n            (rst_n),
      .m_dispatch_valid (dispatch_valid),
      .m_dispatch_op    (dispatch_op),
      .m_dispatch_ready (dispatch_ready),
      .s_redirect_valid (redirect_valid),
      .s_redirect_pc    (redirect_pc),
      .s_redirect_reason(redirect_reason),
      .s_branch_valid   (branch_valid),
      .s_branch_pc      (branch_pc),
      .s_branch_taken   (branch_taken),
      .s_branch_target  (branch_target),
      .s_branch_kind    (branch_kind)
  );

  ooe_tb_axi_l2 #(
      .NUM_MSHRS(NUM_MSHRS)
  ) u_l2 (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_arvalid(axi_arvalid),
      .s_axi_arready(axi_arready),
      .s_axi_arid   (axi_arid),
      .s_axi_araddr (axi_araddr),
      .s_axi_arlen  (axi_arlen),
      .s_axi_arsize (axi_arsize),
      .s_axi_arburst(axi_arburst),
      .s_axi_rvalid (axi_rvalid),
      .s_axi_rready (axi_rready),
      .s_axi_rid    (axi_rid),
      .s_axi_rdata  (axi_rdata),
      .s_axi_rresp  (axi_rresp),
      .s_axi_rlast  (axi_rlast),
      .s_axi_awvalid(axi_awvalid),
      .s_axi_awready(axi_awready),
      .s_axi_awid   (axi_awid),
      .s_axi_awaddr (axi_awaddr),
      .s_axi_awlen  (axi_awlen),
      .s_axi_awsize (axi_awsize),
      .s_axi_awburst(axi_awburst),
      .s_axi_wvalid (axi_wvalid),
      .s_axi_wready (axi_wready),
      .s_axi_wdata  (axi_wdata),
      .s_axi_wstrb  (axi_wstrb),
      .s_axi_wlast  (axi_wlast),
      .s_axi_bvalid (axi_bvalid),
      .s_axi_bready (axi_bready),
      .s_axi_bid    (axi_bid),
      .s_axi_bresp  (axi_bresp)
  );

  ooe_tb_irq u_irq (
      .clk          (clk),
      .rst_n        (rst_n),
      .sleep        (sleep),
      .irq_external (irq_external),
      .irq_timer    (irq_timer),
      .irq_software (irq_software),
      .mtime        (mtime)
  );

  ooe_tb_isa_model u_model ();

  ooe_tb_branch_monitor u_branch_monitor (
      .clk              (clk),
      .rst_n            (rst_n),
      .dispatch_valid   (dispatch_valid),
      .dispatch_ready   (dispatch_ready),
      .dispatch_op      (dispatch_op),
      .redirect_valid   (redirect_valid),
      .redirect_pc      (redirect_pc),
      .redirect_reason  (redirect_reason),
      .branch_valid     (branch_valid),
      .branch_pc        (branch_pc),
      .branch_taken     (branch_taken),
      .branch_target    (branch_target),
      .branch_mispredict(branch_mispredict),
      .branch_kind      (branch_kind)
  );

  // ---------------------------------------------------------------------------
  // VIQ MONITORS, one pair on each slice
  // ---------------------------------------------------------------------------
`ifndef OOE_NETLIST
  bind ooe_viq ooe_viq_removal_monitor #(
      .DEPTH   (DEPTH),
      .NUM_TAGS(NUM_TAGS)
  ) u_removal_monitor (
      .clk             (clk),
      .rst_n           (rst_n),
      .insert_valid    (insert_valid),
      .insert_rows     (insert_rows),
      .insert_vector   (insert_vector),
      .insert_own_valid(insert_own_valid),
      .insert_own_tag  (insert_own_tag),
      .select_rows     (select_rows),
      .row_kill        (row_kill),
      .tag_clear       (tag_clear),
      .remove_rows     (remove_rows),
      .reissue_rows    (reissue_rows)
  );

  bind ooe_viq ooe_viq_recovery_monitor #(
      .DEPTH   (DEPTH),
      .NUM_TAGS(NUM_TAGS)
  ) u_recovery_monitor (
      .clk             (clk),
      .rst_n           (rst_n),
      .insert_valid    (insert_valid),
      .insert_rows     (insert_rows),
      .insert_vector   (insert_vector),
      .select_rows     (select_rows),
      .row_kill        (row_kill),
      .tag_clear       (tag_clear),
      .tag_misspeculate(tag_misspeculate),
      .remove_rows     (remove_rows),
      .reissue_rows    (reissue_rows)
  );

  // corner-case counters for the directed programs
  longint kill_with_misspeculate;
  longint tag_requests_denied;

  initial begin
    kill_with_misspeculate = 0;
    tag_requests_denied    = 0;
  end

  longint irq_with_reissue_pending;

  initial irq_with_reissue_pending = 0;

  always @(posedge clk) begin
    if (rst_n && u_core.u_commit.trap_valid && u_core.u_commit.trap_interrupt &&
        (u_core.u_iq0_viq.u_counters.waiting != '0 || u_core.u_iq1_viq.u_counters.waiting != '0 ||
         u_core.u_mq_viq.u_counters.waiting != '0))
      irq_with_reissue_pending++;
    if (rst_n && u_core.kill_valid && (u_core.tag_misspeculate != '0)) kill_with_misspeculate++;
    if (rst_n) tag_requests_denied += $countones(u_core.tag_request & ~u_core.tag_grant);
  end

  bind ooe_viq ooe_tb_viq_counters #(
      .DEPTH   (DEPTH),
      .NUM_TAGS(NUM_TAGS)
  ) u_counters (
      .clk             (clk),
      .rst_n           (rst_n),
      .insert_valid    (insert_valid),
      .insert_rows     (insert_rows),
      .select_rows     (select_rows),
      .row_kill        (row_kill),
      .remove_rows     (remove_rows),
      .reissue_rows    (reissue_rows),
      .tag_misspeculate(tag_misspeculate)
  );

  // issues and replayed issues, counted from the queues' select rows
  longint viq_issues;
  longint viq_replays;

  initial begin
    viq_issues  = 0;
    viq_replays = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      viq_issues += $countones(u_core.u_iq0.select_rows) + $countones(u_core.u_iq1.select_rows) +
          $countones(u_core.u_mq.select_rows);
      viq_replays += $countones(u_core.u_iq0_viq.reissue_rows) +
          $countones(u_core.u_iq1_viq.reissue_rows) + $countones(u_core.u_mq_viq.reissue_rows);
    end
  end
`endif

  // ordering marks and commit-time ordering flushes
  longint order_marks;
  longint order_flushes;

  initial begin
    order_marks   = 0;
    order_flushes = 0;
  end

  always @(posedge clk) begin
`ifndef OOE_NETLIST
    if (rst_n && u_core.order_flush_valid) order_marks++;
`endif
    if (rst_n && redirect_valid && redirect_reason == `OOE_RDR_ORDER) order_flushes++;
  end

`ifndef OOE_NETLIST
  function automatic int viq_monitor_report();
    int errors;
    int worst;
    longint events;
    u_core.u_iq0_viq.u_removal_monitor.report("tb: iq0");
    u_core.u_iq1_viq.u_removal_monitor.report("tb: iq1");
    u_core.u_mq_viq.u_removal_monitor.report("tb: mq");
    u_core.u_iq0_viq.u_recovery_monitor.report("tb: iq0");
    u_core.u_iq1_viq.u_recovery_monitor.report("tb: iq1");
    u_core.u_mq_viq.u_recovery_monitor.report("tb: mq");
    worst = u_core.u_iq0_viq.u_removal_monitor.worst_latency;
    if (u_core.u_iq1_viq.u_removal_monitor.worst_latency > worst)
      worst = u_core.u_iq1_viq.u_removal_monitor.worst_latency;
    if (u_core.u_mq_viq.u_removal_monitor.worst_latency > worst)
      worst = u_core.u_mq_viq.u_removal_monitor.worst_latency;
    // every slice sees the same tag_misspeculate, so one slice counts the events
    events = u_core.u_mq_viq.u_recovery_monitor.events;
    errors = u_core.u_iq0_viq.u_removal_monitor.errors + u_core.u_iq1_viq.u_removal_monitor.errors +
        u_core.u_mq_viq.u_removal_monitor.errors + u_core.u_iq0_viq.u_recovery_monitor.errors +
        u_core.u_iq1_viq.u_recovery_monitor.errors + u_core.u_mq_viq.u_recovery_monitor.errors;
    $display("tb: viq worst removal latency %0d cycles, %0d misspeculate events, %0d monitor errors",
             worst, events, errors);
    $display("tb: %0d issues, %0d replayed issues", viq_issues, viq_replays);
    $display("tb: %0d ordering marks, %0d ordering flushes", order_marks, order_flushes);
    $display("tb: %0d rows invalidated twice, %0d by two different tags, %0d kill cycles with a misspeculate, %0d tag requests denied, %0d interrupts taken with reissued rows waiting",
             u_core.u_iq0_viq.u_counters.twice_invalidated +
             u_core.u_iq1_viq.u_counters.twice_invalidated +
             u_core.u_mq_viq.u_counters.twice_invalidated,
             u_core.u_iq0_viq.u_counters.double_invalidations +
             u_core.u_iq1_viq.u_counters.double_invalidations +
             u_core.u_mq_viq.u_counters.double_invalidations,
             kill_with_misspeculate, tag_requests_denied, irq_with_reissue_pending);
    return errors;
  endfunction
`else
  function automatic int viq_monitor_report();
    $display("tb: netlist build, VIQ monitors and counters left out");
    $display("tb: %0d ordering flushes", order_flushes);
    return 0;
  endfunction
`endif

  bind ooe_core ooe_tb_checkers u_checkers (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_dispatch_valid  (s_dispatch_valid),
      .s_dispatch_ready  (s_dispatch_ready),
      .m_redirect_valid  (m_redirect_valid),
      .m_redirect_reason (m_redirect_reason),
      .m_branch_valid    (m_branch_valid),
      .m_branch_taken    (m_branch_taken),
      .m_branch_kind     (m_branch_kind),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .irq_external      (irq_external),
      .irq_timer         (irq_timer),
      .irq_software      (irq_software),
      .mtime             (mtime),
      .m_trace_valid     (m_trace_valid),
      .m_trace_trap_valid(m_trace_trap_valid),
      .m_trace_mem_valid (m_trace_mem_valid),
      .m_trace_mem_write (m_trace_mem_write),
      .m_trace_mem_addr  (m_trace_mem_addr),
      .m_trace_mem_size  (m_trace_mem_size),
      .sleep             (sleep)
  );

  bind ooe_core ooe_tb_flush_checker u_flush_checker (
      .clk               (clk),
      .rst_n             (rst_n),
      .m_redirect_valid  (m_redirect_valid),
      .m_redirect_reason (m_redirect_reason),
      .m_trace_valid     (m_trace_valid),
      .m_trace_insn      (m_trace_insn),
      .m_trace_priv      (m_trace_priv),
      .m_trace_rd_valid  (m_trace_rd_valid),
      .m_trace_rd        (m_trace_rd),
      .m_trace_rd_value  (m_trace_rd_value),
      .m_trace_trap_valid(m_trace_trap_valid),
      .irq_external      (irq_external),
      .irq_timer         (irq_timer),
      .irq_software      (irq_software),
      .mtime             (mtime),
      .sleep             (sleep)
  );

  // ---------------------------------------------------------------------------
  // DISPATCH BOUND MONITOR AND SPECULATION CORNER COUNTERS
  // ---------------------------------------------------------------------------
`ifndef OOE_NETLIST
  bind ooe_issue_queue ooe_tb_queue_rows #(
      .DEPTH(DEPTH)
  ) u_rows (
      .clk              (clk),
      .rst_n            (rst_n),
      .insert_accept    (insert_accept),
      .insert_row_select(insert_row_select),
      .select_rows      (select_rows),
      .remove_rows      (remove_rows),
      .reissue_rows     (reissue_rows),
      .row_kill         (row_kill),
      .free_count       (free_count),
      .reserve_cap      (reserve_cap),
      .row_pending_tags (row_pending_tags)
  );

  logic                  dispatch_wait_present;
  logic                  dispatch_wait_valid;
  logic [`OOE_DOP_W-1:0] dispatch_wait_op;

  ooe_tb_dispatch_wait u_dispatch_wait (
      .clk            (clk),
      .rst_n          (rst_n),
      .accept_valid   (dispatch_valid & dispatch_ready),
      .accept_op      (dispatch_op),
      .redirect_valid (redirect_valid),
      .kill_valid     (u_core.u_front.u_dispatch.kill_valid),
      .flush_valid    (u_core.u_front.u_dispatch.flush_valid),
      .rob_write_valid(u_core.u_front.u_dispatch.rob_write_valid),
      .rob_write_idx  (u_core.u_front.u_dispatch.rob_write_idx),
      .rob_write_entry(u_core.u_front.u_dispatch.rob_write_entry),
      .iq0_insert     (u_core.u_iq0.insert_accept),
      .iq1_insert     (u_core.u_iq1.insert_accept),
      .mq_insert      (u_core.u_mq.insert_accept),
      .insert_mop     (u_core.u_iq0.insert_mop),
      .present        (dispatch_wait_present),
      .wait_valid     (dispatch_wait_valid),
      .wait_op        (dispatch_wait_op)
  );

  ooe_tb_tag_exhaustion #(
      .ROB_DEPTH(ROB_DEPTH)
  ) u_tag_exhaustion (
      .clk               (clk),
      .rst_n             (rst_n),
      .accept_valid      (dispatch_valid & dispatch_ready),
      .accept_op         (dispatch_op),
      .redirect_valid    (redirect_valid),
      .kill_valid        (u_core.u_front.kill_valid),
      .flush_valid       (u_core.u_front.flush_valid),
      .free_tags         (int'(u_core.u_tag_pool.free_count)),
      .tag_request       (u_core.u_front.tag_request),
      .tag_grant         (u_core.u_front.tag_grant),
      .rob_alloc_count   (u_core.u_front.rob_alloc_count),
      .lq_alloc_count    (u_core.u_front.lq_alloc_count),
      .lq_alloc_predicted(u_core.u_front.lq_alloc_predicted),
      .rob_write_valid   (u_core.u_front.rob_write_valid),
      .insert_mop        (u_core.u_front.insert_mop),
      .mq_insert_valid   (u_core.u_front.mq_insert_valid),
      .insert_own_valid  (u_core.u_front.insert_own_valid),
      .rob_free          (int'(u_core.u_front.rob_free_count)),
      .lq_free           (int'(u_core.u_front.lq_free_count)),
      .mq_free           (int'(u_core.u_front.mq_free_count) - $countones(u_core.u_front.mq_insert_valid))
  );

  bind ooe_load_pipe ooe_tb_load_corners u_load_corners (
      .clk             (clk),
      .rst_n           (rst_n),
      .ex_predicted    (ex_predicted),
      .ex_misaligned   (ex_misaligned),
      .d1_live         (d1_live),
      .d1_predicted    (d1_predicted_reg),
      .d1_lap_valid    (d1_lap_valid_reg),
      .d1_match        (d1_match_reg),
      .d1_lookup       (d1_lookup),
      .search_known    (search_older_known),
      .search_hit      (search_hit),
      .dc1_hit         (dc_load_dc1_hit),
      .dc_mshr_free    (dc_mshr_free)
  );

  bind ooe_load_pipe ooe_tb_load_holds u_load_holds (
      .clk          (clk),
      .rst_n        (rst_n),
      .update_valid (update_valid),
      .update_block (update_block)
  );

  ooe_tb_dispatch_bound_monitor u_dispatch_bound (
      .clk        (clk),
      .rst_n      (rst_n),
      .sleep      (sleep),
      .wait_valid (dispatch_wait_valid),
      .wait_op    (dispatch_wait_op),
      .kill_valid (u_core.u_front.u_dispatch.kill_valid),
      .flush_valid(u_core.u_front.u_dispatch.flush_valid),
      .present    (dispatch_wait_present),
      .iq0_blocked(u_core.u_iq0.u_rows.blocked),
      .iq1_blocked(u_core.u_iq1.u_rows.blocked),
      .mq_blocked (u_core.u_mq.u_rows.blocked),
      .iq0_capped (u_core.u_iq0_viq.u_held_rows.tagged_count + 2 >= u_core.u_iq0.u_rows.cap),
      .iq1_capped (u_core.u_iq1_viq.u_held_rows.tagged_count + 3 >= u_core.u_iq1.u_rows.cap),
      .mq_capped  (u_core.u_mq_viq.u_held_rows.tagged_count + 2 >= u_core.u_mq.u_rows.cap),
      .iq0_at_cap (u_core.u_iq0_viq.u_held_rows.tagged_count >= u_core.u_iq0.u_rows.cap),
      .iq1_at_cap (u_core.u_iq1_viq.u_held_rows.tagged_count >= u_core.u_iq1.u_rows.cap),
      .mq_at_cap  (u_core.u_mq_viq.u_held_rows.tagged_count >= u_core.u_mq.u_rows.cap)
  );

  ooe_tb_perf_account u_perf_account (
      .clk           (clk),
      .rst_n         (rst_n),
      .sleep         (sleep),
      .dispatch_valid(dispatch_valid),
      .dispatch_ready(dispatch_ready),
      .trace_valid   (trace_valid),
      .trace_insn    (trace_insn)
  );
`endif

  longint kill_with_verify;  // kill cycles in which a tag verifies
  longint predicted_load_issues;
  longint line_reads_outstanding;
  longint mshrs_busy_cycles;  // every MSHR holds a line read
  longint misspeculate_mshrs_busy;
  longint order_redirects;

  initial begin
    kill_with_verify = 0;
    predicted_load_issues = 0;
    line_reads_outstanding = 0;
    mshrs_busy_cycles = 0;
    misspeculate_mshrs_busy = 0;
    order_redirects = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) line_reads_outstanding = 0;
    else begin
`ifndef OOE_NETLIST
      if (u_core.u_front.u_dispatch.kill_valid &&
          (u_core.u_mq_viq.tag_clear & ~u_core.u_mq_viq.tag_misspeculate) != '0)
        kill_with_verify++;
      if (u_core.u_mq.issue_valid[0] && u_core.u_mq.issue_mop[`OOE_MOP_PREDICTED])
        predicted_load_issues++;
`endif
      if (line_reads_outstanding >= NUM_MSHRS) begin
        mshrs_busy_cycles++;
`ifndef OOE_NETLIST
        if (u_core.u_mq_viq.tag_misspeculate != '0) misspeculate_mshrs_busy++;
`endif
      end
      if (redirect_valid && redirect_reason == `OOE_RDR_ORDER) order_redirects++;
      if (axi_arvalid && axi_arready) line_reads_outstanding++;
      if (axi_rvalid && axi_rready && axi_rlast) line_reads_outstanding--;
    end
  end

`ifndef OOE_NETLIST
  function automatic int dispatch_bound_report();
    $display("tb: %0d predicted loads issued, %0d kill cycles with a tag verifying, %0d ordering flushes",
             predicted_load_issues, kill_with_verify, order_redirects);
    $display("tb: %0d cycles with every MSHR reading a line, %0d of them with a misspeculate",
             mshrs_busy_cycles, misspeculate_mshrs_busy);
    $display("tb: %0d predicted loads found misaligned, %0d wrong predicted addresses that missed with every MSHR busy",
             u_core.u_lsu.u_load.u_load_pipe.u_load_corners.predicted_misaligned,
             u_core.u_lsu.u_load.u_load_pipe.u_load_corners.mispredict_miss_mshrs_busy);
    $display("tb: iq0 rows: most %0d valid, most %0d issued, %0d cycles full and issued, %0d free-count mismatches",
             u_core.u_iq0.u_rows.most_valid, u_core.u_iq0.u_rows.most_issued,
             u_core.u_iq0.u_rows.blocked_cycles, u_core.u_iq0.u_rows.free_count_mismatches);
    $display("tb: iq1 rows: most %0d valid, most %0d issued, %0d cycles full and issued, %0d free-count mismatches",
             u_core.u_iq1.u_rows.most_valid, u_core.u_iq1.u_rows.most_issued,
             u_core.u_iq1.u_rows.blocked_cycles, u_core.u_iq1.u_rows.free_count_mismatches);
    $display("tb: mq rows: most %0d valid, most %0d issued, %0d cycles full and issued, %0d free-count mismatches",
             u_core.u_mq.u_rows.most_valid, u_core.u_mq.u_rows.most_issued,
             u_core.u_mq.u_rows.blocked_cycles, u_core.u_mq.u_rows.free_count_mismatches);
    $display("tb: issued rows with pending tags: iq0 most %0d (cap %0d, %0d to %0d rows reserved), iq1 most %0d (cap %0d, %0d to %0d reserved), mq most %0d (cap %0d, %0d to %0d reserved)",
             u_core.u_iq0_viq.u_held_rows.most_tagged, u_core.u_iq0.u_rows.cap,
             u_core.u_iq0.u_rows.fewest_reserved, u_core.u_iq0.u_rows.most_reserved,
             u_core.u_iq1_viq.u_held_rows.most_tagged, u_core.u_iq1.u_rows.cap,
             u_core.u_iq1.u_rows.fewest_reserved, u_core.u_iq1.u_rows.most_reserved,
             u_core.u_mq_viq.u_held_rows.most_tagged, u_core.u_mq.u_rows.cap,
             u_core.u_mq.u_rows.fewest_reserved, u_core.u_mq.u_rows.most_reserved);
    $display("tb: held rows, own tags included and not capped: iq0 most %0d, iq1 most %0d, mq most %0d, of which at most %0d, %0d and %0d wait on their own tag alone",
             u_core.u_iq0_viq.u_held_rows.most_held, u_core.u_iq1_viq.u_held_rows.most_held,
             u_core.u_mq_viq.u_held_rows.most_held, u_core.u_iq0_viq.u_held_rows.most_own_only,
             u_core.u_iq1_viq.u_held_rows.most_own_only, u_core.u_mq_viq.u_held_rows.most_own_only);
    if (u_core.u_iq0.u_rows.cap_overruns + u_core.u_iq1.u_rows.cap_overruns + u_core.u_mq.u_rows.cap_overruns != 0)
      $display("ERROR reserve cap: issued rows with pending tags past the cap in %0d iq0, %0d iq1 and %0d mq cycles",
               u_core.u_iq0.u_rows.cap_overruns, u_core.u_iq1.u_rows.cap_overruns,
               u_core.u_mq.u_rows.cap_overruns);
    if (u_core.u_iq0_viq.u_held_rows.pending_mismatches + u_core.u_iq1_viq.u_held_rows.pending_mismatches +
        u_core.u_mq_viq.u_held_rows.pending_mismatches != 0)
      $display("ERROR held rows: pending_rows differs from the shadow in %0d iq0, %0d iq1 and %0d mq cycles",
               u_core.u_iq0_viq.u_held_rows.pending_mismatches,
               u_core.u_iq1_viq.u_held_rows.pending_mismatches,
               u_core.u_mq_viq.u_held_rows.pending_mismatches);
    return u_dispatch_wait.report() + u_dispatch_bound.report() + u_tag_exhaustion.report() +
        int'(u_core.u_iq0_viq.u_held_rows.pending_mismatches +
        u_core.u_iq1_viq.u_held_rows.pending_mismatches + u_core.u_mq_viq.u_held_rows.pending_mismatches != 0) +
        int'(u_core.u_iq0.u_rows.cap_overruns + u_core.u_iq1.u_rows.cap_overruns + u_core.u_mq.u_rows.cap_overruns != 0);
  endfunction
`else
  initial
    if ($test$plusargs("bound_expect") || $test$plusargs("tag_exhaustion_expect"))
      tb_error("+bound_expect_* and +tag_exhaustion_expect need the RTL build, because their monitors reach inside the core");

  function automatic int dispatch_bound_report();
    $display("tb: netlist build, dispatch bound monitor left out");
    $display("tb: %0d cycles with every MSHR reading a line", mshrs_busy_cycles);
    return 0;
  endfunction
`endif

  // OUTPUTS FROM FLOPS
  // With +output_probe every input but rst_n is driven to other values half a
  // cycle before an edge, every output must hold, and the inputs are put back
  // before the edge. The probe values stay legal (dispatch valid a prefix,
  // response IDs in range) so that no bound checker sees a port rule broken.
  localparam int PROBE_PERIOD = 4;  // cycles between probes

  bit     output_probe;
  longint output_probes;
  longint output_probe_failures;

  logic [`OOE_WIDTH-1:0]            probe_dispatch_valid;
  logic [`OOE_WIDTH*`OOE_DOP_W-1:0] probe_dispatch_op;
  logic                             probe_arready;
  logic                             probe_rvalid;
  logic [`OOE_AXI_ID_W-1:0]         probe_rid;
  logic [`OOE_AXI_DATA_W-1:0]       probe_rdata;
  logic [1:0]                       probe_rresp;
  logic                             probe_rlast;
  logic                             probe_awready;
  logic                             probe_wready;
  logic                             probe_bvalid;
  logic [`OOE_AXI_ID_W-1:0]         probe_bid;
  logic [1:0]                       probe_bresp;
  logic [2:0]                       probe_lines;
  logic [63:0]                      probe_mtime;

  wire [`OOE_WIDTH+1+64+`OOE_RDR_W+1+64+1+64+1+2+1+`OOE_AXI_ID_W+`OOE_AXI_ADDR_W+8+3+2+1+1+
        `OOE_AXI_ID_W+`OOE_AXI_ADDR_W+8+3+2+1+`OOE_AXI_DATA_W+`OOE_AXI_STRB_W+1+1-1:0] port_outputs = {
    dispatch_ready, redirect_valid, redirect_pc, redirect_reason, branch_valid, branch_pc,
    branch_taken, branch_target, branch_mispredict, branch_kind, axi_arvalid, axi_arid, axi_araddr,
    axi_arlen, axi_arsize, axi_arburst, axi_rready, axi_awvalid, axi_awid, axi_awaddr, axi_awlen,
    axi_awsize, axi_awburst, axi_wvalid, axi_wdata, axi_wstrb, axi_wlast, axi_bready
  };
  wire [`OOE_WIDTH*(1+64+32+2+1+5+64+1+1+64+2+64+1+1+5+64)+1-1:0] trace_outputs = {
    trace_valid, trace_pc, trace_insn, trace_priv, trace_rd_valid, trace_rd, trace_rd_value,
    trace_mem_valid, trace_mem_write, trace_mem_addr, trace_mem_size, trace_mem_wdata,
    trace_trap_valid, trace_trap_interrupt, trace_trap_cause, trace_trap_tval, sleep
  };

  localparam int PORT_FIELDS = 28;

  function automatic int port_width(int field);
    int widths[PORT_FIELDS] = '{`OOE_WIDTH, 1, 64, `OOE_RDR_W, 1, 64, 1, 64, 1, 2, 1,
                                `OOE_AXI_ID_W, `OOE_AXI_ADDR_W, 8, 3, 2, 1, 1, `OOE_AXI_ID_W,
                                `OOE_AXI_ADDR_W, 8, 3, 2, 1, `OOE_AXI_DATA_W, `OOE_AXI_STRB_W, 1, 1};
    return widths[field];
  endfunction

  function automatic string port_name(int field);
    string names[PORT_FIELDS] = '{"s_dispatch_ready", "m_redirect_valid", "m_redirect_pc",
                                  "m_redirect_reason", "m_branch_valid", "m_branch_pc",
                                  "m_branch_taken", "m_branch_target", "m_branch_mispredict",
                                  "m_branch_kind", "m_axi_arvalid", "m_axi_arid", "m_axi_araddr",
                                  "m_axi_arlen", "m_axi_arsize", "m_axi_arburst", "m_axi_rready",
                                  "m_axi_awvalid", "m_axi_awid", "m_axi_awaddr", "m_axi_awlen",
                                  "m_axi_awsize", "m_axi_awburst", "m_axi_wvalid", "m_axi_wdata",
                                  "m_axi_wstrb", "m_axi_wlast", "m_axi_bready"};
    return names[field];
  endfunction

  // Names the port outputs that differ, from the first field of the concatenation.
  function automatic string moved_ports(logic [$bits(port_outputs)-1:0] changed);
    string moved = "";
    int top = $bits(port_outputs);
    for (int field = 0; field < PORT_FIELDS; field++) begin
      int width = port_width(field);
      logic [$bits(port_outputs)-1:0] mask = ('1 >> ($bits(port_outputs) - width)) << (top - width);
      if ((changed & mask) != 0) moved = {moved, " ", port_name(field)};
      top -= width;
    end
    return moved;
  endfunction

  initial begin
    output_probe = $test$plusargs("output_probe");
    output_probes = 0;
    output_probe_failures = 0;
  end

  function automatic void draw_probe_inputs();
    int count = $urandom % (`OOE_WIDTH + 1);
    probe_dispatch_valid = `OOE_WIDTH'((1 << count) - 1);
    for (int i = 0; i < `OOE_WIDTH * `OOE_DOP_W; i += 32)
      probe_dispatch_op[i+:32] = $urandom;
    probe_arready = ~axi_arready;
    probe_rvalid = ~axi_rvalid;
    probe_rid = `OOE_AXI_ID_W'($urandom % NUM_MSHRS);
    for (int i = 0; i < `OOE_AXI_DATA_W; i += 32) probe_rdata[i+:32] = $urandom;
    probe_rresp = 2'($urandom);
    probe_rlast = ~axi_rlast;
    probe_awready = ~axi_awready;
    probe_wready = ~axi_wready;
    probe_bvalid = ~axi_bvalid;
    probe_bid = `OOE_AXI_ID_W'($urandom % 4);
    probe_bresp = 2'($urandom);
    probe_lines = ~{irq_external, irq_timer, irq_software};
    probe_mtime = {$urandom, $urandom};
  endfunction

  // The inputs as the models drive them, which the second force puts back
  // before the release, so that a variable keeps its own value afterwards.
  logic [`OOE_WIDTH+`OOE_WIDTH*`OOE_DOP_W+1+1+`OOE_AXI_ID_W+`OOE_AXI_DATA_W+2+1+1+1+1+
         `OOE_AXI_ID_W+2+3+64-1:0] held_inputs;

  function automatic void hold_inputs();
    held_inputs = {dispatch_valid, dispatch_op, axi_arready, axi_rvalid, axi_rid, axi_rdata,
                   axi_rresp, axi_rlast, axi_awready, axi_wready, axi_bvalid, axi_bid, axi_bresp,
                   irq_external, irq_timer, irq_software, mtime};
  endfunction

  function automatic void restore_probe_inputs();
    {probe_dispatch_valid, probe_dispatch_op, probe_arready, probe_rvalid, probe_rid, probe_rdata,
     probe_rresp, probe_rlast, probe_awready, probe_wready, probe_bvalid, probe_bid, probe_bresp,
     probe_lines, probe_mtime} = held_inputs;
  endfunction

  task automatic force_probe_inputs();
    force dispatch_valid = probe_dispatch_valid;
    force dispatch_op = probe_dispatch_op;
    force axi_arready = probe_arready;
    force axi_rvalid = probe_rvalid;
    force axi_rid = probe_rid;
    force axi_rdata = probe_rdata;
    force axi_rresp = probe_rresp;
    force axi_rlast = probe_rlast;
    force axi_awready = probe_awready;
    force axi_wready = probe_wready;
    force axi_bvalid = probe_bvalid;
    force axi_bid = probe_bid;
    force axi_bresp = probe_bresp;
    force irq_external = probe_lines[2];
    force irq_timer = probe_lines[1];
    force irq_software = probe_lines[0];
    force mtime = probe_mtime;
  endtask

  task automatic release_probe_inputs();
    release dispatch_valid;
    release dispatch_op;
    release axi_arready;
    release axi_rvalid;
    release axi_rid;
    release axi_rdata;
    release axi_rresp;
    release axi_rlast;
    release axi_awready;
    release axi_wready;
    release axi_bvalid;
    release axi_bid;
    release axi_bresp;
    release irq_external;
    release irq_timer;
    release irq_software;
    release mtime;
  endtask

  always @(negedge clk) begin
    if (output_probe && rst_n && tb_cycle % PROBE_PERIOD == 0) begin
      logic [$bits(port_outputs)-1:0] ports_before;
      logic [$bits(trace_outputs)-1:0] trace_before;
      ports_before = port_outputs;
      trace_before = trace_outputs;
      hold_inputs();
      draw_probe_inputs();
      force_probe_inputs();
      #1;
      if (port_outputs !== ports_before || trace_outputs !== trace_before) begin
        output_probe_failures++;
        if (output_probe_failures <= 4)
          tb_error($sformatf("outputs moved with the inputs between edges:%0s%0s",
                             moved_ports(ports_before ^ port_outputs),
                             trace_outputs === trace_before ? "" : " m_trace_* or sleep"));
      end
      restore_probe_inputs();
      force_probe_inputs();
      #1;
      if (port_outputs !== ports_before || trace_outputs !== trace_before)
        tb_error("an output did not return with the inputs put back");
      release_probe_inputs();
      output_probes++;
    end
  end

  // MEMORY IMAGE AT FENCE.I
  // FENCE.I retires only after every dirty line has been written back, so at
  // its trace slot the L2 image must equal the model's memory on every line
  // that a retired store or a writeback touched. A run with an L2 error is
  // not compared, because the L2 model drops the data of a failed write.
  bit     touched_lines[logic [63:0]];
  longint image_checks;
  longint image_checks_skipped;
  longint image_lines_checked;

  initial begin
    image_checks = 0;
    image_checks_skipped = 0;
    image_lines_checked = 0;
  end

  function automatic void touch_line(logic [63:0] addr);
    if (in_ram(addr, 1)) touched_lines[{addr[63:6], 6'b0}] = 1;
  endfunction

  function automatic void check_memory_image(logic [63:0] pc);
    int mismatches = 0;
    if (l2_read_errors + l2_write_errors != 0) begin
      image_checks_skipped++;
      return;
    end
    foreach (touched_lines[line]) begin
      for (int i = 0; i < 64; i++) begin
        logic [7:0] model_byte = u_model.mem[24'(line - RAM_BASE + 64'(i))];
        logic [7:0] l2_byte = l2_read_byte(line + 64'(i));
        if (model_byte !== l2_byte) begin
          if (mismatches < 4)
            tb_error($sformatf("FENCE.I at pc %h: L2 byte %h is %h, the model holds %h", pc,
                               line + 64'(i), l2_byte, model_byte));
          mismatches++;
        end
      end
      image_lines_checked++;
    end
    image_checks++;
  endfunction

  always @(posedge clk) if (rst_n && axi_awvalid && axi_awready) touch_line({24'b0, axi_awaddr});

  // CORNER EXPECTATIONS
  // +corner_expect_<case> fails a run that never reached that corner of the
  // directed programs, which the ports alone do not show.
`ifndef OOE_NETLIST
  function automatic int corner_report();
    int errors = 0;
    longint double_invalidated = u_core.u_iq0_viq.u_counters.double_invalidations +
        u_core.u_iq1_viq.u_counters.double_invalidations +
        u_core.u_mq_viq.u_counters.double_invalidations;
    if ($test$plusargs("corner_expect_irq_reissue") && irq_with_reissue_pending == 0) begin
      $display("ERROR corner: no interrupt taken with a reissued row waiting, which the test expects");
      errors++;
    end
    if ($test$plusargs("corner_expect_double_invalidate") && double_invalidated == 0) begin
      $display("ERROR corner: no row reissued by two different tags, which the test expects");
      errors++;
    end
    if ($test$plusargs("corner_expect_mispredict_miss_mshrs_busy") &&
        u_core.u_lsu.u_load.u_load_pipe.u_load_corners.mispredict_miss_mshrs_busy == 0) begin
      $display("ERROR corner: no load with a wrong predicted address that missed with every MSHR busy, which the test expects");
      errors++;
    end
    if ($test$plusargs("corner_expect_predicted_misaligned") &&
        u_core.u_lsu.u_load.u_load_pipe.u_load_corners.predicted_misaligned == 0) begin
      $display("ERROR corner: no predicted load found misaligned, which the test expects");
      errors++;
    end
    return errors;
  endfunction
`else
  initial
    if ($test$plusargs("corner_expect"))
      tb_error("+corner_expect_* needs the RTL build, because its counters reach inside the core");

  function automatic int corner_report();
    return 0;
  endfunction
`endif

  // RUN CONTROL
  string       image;
  string       log_name;
  int          log_file;
  int unsigned seed;
  longint      watchdog_limit;
  longint      max_cycles;
  longint      reset_at;  // mid-traffic reset at or after this cycle, 0 for none
  bit          reset_in_sleep;
  int unsigned reset_cycles;
  longint      last_retire_cycle;
  longint      sleep_cycles;
  longint      trace_slots;
  int          resets_done;
  bit          finished;
  logic [63:0] tohost_value;

  // BRANCH PORT AND FIRST CYCLE COVERAGE
  typedef struct packed {
    logic        taken;
    logic [63:0] target;
    logic [1:0]  kind;
    logic        mispredict;
    longint      cycle;
  } branch_report_t;

  localparam int BRANCH_QUEUE_LIMIT = 256;  // reports kept per pc
  localparam longint BRANCH_REPORT_AGE = 200000;

  branch_report_t branch_reports [logic [63:0]][$];
  longint      branch_reports_seen;
  longint      branch_checks;
  logic        rst_n_last;
  int          reset_releases;
  int          first_cycle_presented;
  int          first_cycle_accepted;

  function automatic void open_log();
    if (log_file != 0) $fclose(log_file);
    log_file = $fopen(log_name, "w");
  endfunction

  // Reloads both memory images and restarts the model; the engine, front
  // end, L2 and interrupt source are reset through rst_n.
  function automatic void restart(bit reload);
    if (reload) begin
      load_l2_image(image);
      u_model.load(image);
    end
    l2_error_lines.delete();
    l2_read_errors = 0;
    l2_write_errors = 0;
    u_model.standalone = 0;
    u_model.reset_state(RAM_BASE);
    branch_reports.delete();
    if (reload) touched_lines.delete();
    open_log();
    last_retire_cycle = tb_cycle;
  endfunction

  initial begin
    if (!$value$plusargs("image=%s", image)) begin
      $display("TEST FAILED: no +image");
      $finish;
    end
    if (!$value$plusargs("commit_log=%s", log_name)) log_name = "commits.log";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 20000;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3000000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 5;
    reset_in_sleep = $test$plusargs("reset_in_sleep");
    void'($urandom(seed));
    tb_cycle = 0;
    log_file = 0;
    finished = 0;
    resets_done = 0;
    trace_slots = 0;
    sleep_cycles = 0;
    branch_reports_seen = 0;
    branch_checks = 0;
    rst_n_last = 0;
    reset_releases = 0;
    first_cycle_presented = 0;
    first_cycle_accepted = 0;
    restart(1);
    repeat (reset_cycles) @(posedge clk);
    #1 rst_n = 1;
  end

  // HIT SPECULATION OFF, +no_hit_spec sets mspecctl.NO_HIT_SPEC after every reset
  bit no_hit_spec_arg;
  bit no_hit_spec_done;

  initial begin
    no_hit_spec_arg  = $test$plusargs("no_hit_spec");
    no_hit_spec_done = 0;
  end

`ifndef OOE_NETLIST
  always @(negedge clk) begin
    if (!rst_n) no_hit_spec_done = 0;
    else if (no_hit_spec_arg && !no_hit_spec_done) begin
      u_core.u_commit.u_csr.spec_no_hit_reg = 1'b1;
      no_hit_spec_done = 1;
    end
  end
`else
  initial if ($test$plusargs("no_hit_spec")) tb_error("+no_hit_spec needs the RTL build, because it sets a CSR flop");
`endif

  // ROW RESERVE, +spec_reserve=<n> sets mspecctl.RESERVE after every reset
  // Programs that need another RESERVE use this in place of a CSR write, so
  // that Spike, which has no mspecctl, can still follow them.
  int spec_reserve_arg;
  bit spec_reserve_done;

  initial begin
    if (!$value$plusargs("spec_reserve=%d", spec_reserve_arg)) spec_reserve_arg = -1;
    spec_reserve_done = 0;
  end

`ifndef OOE_NETLIST
  always @(negedge clk) begin
    if (!rst_n) spec_reserve_done = 0;
    else if (spec_reserve_arg >= 0 && !spec_reserve_done) begin
      u_core.u_commit.u_csr.spec_reserve_reg = spec_reserve_arg[3:0];
      spec_reserve_done = 1;
    end
  end
`else
  initial if ($test$plusargs("spec_reserve")) tb_error("+spec_reserve needs the RTL build, because it sets a CSR flop");
`endif

  // PERFORMANCE RECORD
  // Measurement programs store their counter figures to seven words in the
  // fromhost line (ooe_perf in the linker script), and each store is printed.
  localparam logic [63:0] PERF_ADDR = 64'h8000_1048;
  localparam int PERF_WORDS = 7;

  // TRACE CHECK
  function automatic commit_t trace_slot(int i);
    commit_t c;
    c.pc = trace_pc[64*i+:64];
    c.insn = trace_insn[32*i+:32];
    c.priv = trace_priv[2*i+:2];
    c.rd_valid = trace_rd_valid[i];
    c.rd = trace_rd[5*i+:5];
    c.rd_value = trace_rd_value[64*i+:64];
    c.mem_valid = trace_mem_valid[i];
    c.mem_write = trace_mem_write[i];
    c.mem_addr = trace_mem_addr[64*i+:64];
    c.mem_size = trace_mem_size[2*i+:2];
    c.mem_wdata = trace_mem_wdata[64*i+:64];
    c.trap_valid = trace_trap_valid[i];
    c.trap_interrupt = trace_trap_interrupt[i];
    c.trap_cause = trace_trap_cause[5*i+:5];
    c.trap_tval = trace_trap_tval[64*i+:64];
    return c;
  endfunction

  // Reports may come from wrong paths, so each retired control op only needs
  // one matching report for its pc. Unmatched reports age out.
  function automatic void record_branch();
    branch_report_t report;
    report.taken = branch_taken;
    report.target = branch_target;
    report.kind = branch_kind;
    report.mispredict = branch_mispredict;
    report.cycle = tb_cycle;
    branch_reports[branch_pc].push_back(report);
    if (branch_reports[branch_pc].size() > BRANCH_QUEUE_LIMIT)
      void'(branch_reports[branch_pc].pop_front());
    branch_reports_seen++;
  endfunction

  // want_mispredict is the bit the report must carry, or -1 for either
  function automatic void check_branch(logic [63:0] pc, bit taken, logic [63:0] target,
                                       logic [1:0] kind, int want_mispredict);
    int found = -1;
    if (branch_reports.exists(pc)) begin
      while (branch_reports[pc].size() != 0 &&
             branch_reports[pc][0].cycle + BRANCH_REPORT_AGE < tb_cycle)
        void'(branch_reports[pc].pop_front());
      foreach (branch_reports[pc][i]) begin
        if (branch_reports[pc][i].taken == taken && branch_reports[pc][i].target == target &&
            branch_reports[pc][i].kind == kind &&
            (want_mispredict < 0 || int'(branch_reports[pc][i].mispredict) == want_mispredict)) begin
          found = i;
          break;
        end
      end
    end
    if (found < 0) begin
      tb_error($sformatf("control op at pc %h retired (kind %0d taken %0d target %h mispredict %0d) with no matching m_branch report (%0d other reports for this pc)",
                         pc, kind, taken, target, want_mispredict,
                         branch_reports.exists(pc) ? branch_reports[pc].size() : 0));
      return;
    end
    branch_reports[pc].delete(found);
    branch_checks++;
  endfunction

  always @(posedge clk) begin
    commit_t tr;
    commit_t expected;
    bit is_control;
    bit control_taken;
    logic [63:0] control_target;
    logic [1:0] control_kind;
    int want_mispredict;
    tb_cycle++;

    // first cycle after reset
    if (rst_n && !rst_n_last) begin
      reset_releases++;
      if (dispatch_valid != 0) first_cycle_presented++;
      if ((dispatch_valid & dispatch_ready) != 0) first_cycle_accepted++;
    end
    rst_n_last = rst_n;

    if (rst_n && !finished && branch_valid) record_branch();
    if (rst_n && !finished) begin
      for (int i = 0; i < `OOE_WIDTH; i++) begin
        if (!trace_valid[i] || finished) continue;
        tr = trace_slot(i);
        trace_slots++;
        last_retire_cycle = tb_cycle;
        is_control = !tr.trap_valid &&
                     u_model.control_outcome(control_taken, control_target, control_kind);
        expected = u_model.step(1, tr);
        u_model.check_slot(tr, expected);
        if (is_control && !expected.trap_valid) begin
          want_mispredict = u_branch_monitor.retire_control(
              tr.pc, control_taken ? control_target : tr.pc + 64'd4);
          check_branch(tr.pc, control_taken, control_target, control_kind, want_mispredict);
        end else if (!tr.trap_valid) u_branch_monitor.retire_other(tr.pc);
        if (!tr.trap_valid && tr.mem_valid && tr.mem_write) touch_line(tr.mem_addr);
        if (!tr.trap_valid && tr.insn[6:0] == 7'h0F && tr.insn[14:12] == 3'd1)
          check_memory_image(tr.pc);
        if (!tr.trap_valid) begin
          // A failed SC is logged without memory, as Spike does.
          if (u_model.last_is_sc && !tr.mem_write) tr.mem_valid = 0;
          $fdisplay(log_file, "%s", commit_line(tr, u_model.last_is_sc));
          if (tr.mem_valid && tr.mem_write && tr.mem_size == 2'd3 &&
              (tr.mem_addr == MAILBOX_ADDR || tr.mem_addr == MTIMECMP_ADDR))
            u_irq.mailbox_store(tr.mem_addr, tr.mem_wdata);
          if (tr.mem_valid && tr.mem_write && tr.mem_size == 2'd3 && tr.mem_addr >= PERF_ADDR &&
              tr.mem_addr < PERF_ADDR + 8 * PERF_WORDS)
            $display("tb: perf word %0d = %0d", (tr.mem_addr - PERF_ADDR) >> 3, tr.mem_wdata);
          if (tr.mem_valid && tr.mem_write && tr.mem_addr == TOHOST_ADDR) begin
            finished = 1;
            tohost_value = tr.mem_wdata;
          end
        end
      end
    end

    // end of test
    if (finished) begin
      $fclose(log_file);
      log_file = 0;
      $display("tb: %0d cycles, %0d trace slots, %0d ops dispatched, %0d redirects, %0d AXI reads, %0d AXI writes, %0d interrupts",
               tb_cycle, trace_slots, u_frontend.ops_sent, u_frontend.redirects, u_l2.read_count,
               u_l2.write_count, u_model.interrupts);
      $display("tb: %0d m_branch reports, %0d retired control ops matched",
               branch_reports_seen, branch_checks);
      $display("tb: first cycle after reset: %0d releases, ops presented after %0d, accepted after %0d",
               reset_releases, first_cycle_presented, first_cycle_accepted);
      $display("tb: memory image checked at %0d FENCE.I (%0d lines), %0d not checked after an L2 error",
               image_checks, image_lines_checked, image_checks_skipped);
      u_core.u_flush_checker.report();
      if (output_probe) begin
        $display("tb: %0d probes of the outputs between edges, %0d with an output moved", output_probes,
                 output_probe_failures);
        if (output_probes == 0) tb_error("+output_probe given, but no probe ran");
      end
      tb_errors += u_branch_monitor.report();
      tb_errors += viq_monitor_report();
      tb_errors += dispatch_bound_report();
      tb_errors += corner_report();
      if (tb_errors != 0) $display("TEST FAILED: %0d errors", tb_errors);
      else if (first_cycle_presented != reset_releases)
        $display("TEST FAILED: the front end presented nothing in a first cycle after reset");
      else if (tohost_value != 1)
        $display("TEST FAILED: tohost %0d (case %0d)", tohost_value, tohost_value >> 1);
      else if (reset_at != 0 && resets_done == 0)
        $display("TEST FAILED: the mid-traffic reset was never applied");
      else if (reset_in_sleep && resets_done == 0)
        $display("TEST FAILED: the engine never slept, so no reset in sleep");
      else $display("TEST PASSED");
      $finish;
    end

    // watchdog
    if (rst_n && sleep) sleep_cycles++;
    else sleep_cycles = 0;
    if (rst_n && tb_cycle - last_retire_cycle > watchdog_limit) begin
      $display("TEST FAILED: watchdog, no trace slot for %0d cycles (cycle %0d, model pc %h)",
               watchdog_limit, tb_cycle, u_model.pc);
      $display("tb: dispatch valid %b ready %b, sleep %0d", dispatch_valid, dispatch_ready, sleep);
      u_l2.dump();
      $finish;
    end
    if (tb_cycle > max_cycles) begin
      $display("TEST FAILED: no tohost write within %0d cycles", max_cycles);
      $finish;
    end
  end

  // RESETS UNDER TRAFFIC
  initial begin
    if (reset_at != 0) begin
      wait (tb_cycle >= reset_at);
      // wait for misses and writebacks to be in flight
      while (!(u_l2.reads.size() != 0 && u_l2.writes_done.size() + u_l2.writes_waiting_data.size() != 0)
             && tb_cycle < reset_at + 200000)
        @(posedge clk);
      $display("tb: reset at cycle %0d with %0d reads and %0d writes outstanding", tb_cycle,
               u_l2.reads.size(), u_l2.writes_done.size() + u_l2.writes_waiting_data.size());
      #1 rst_n = 0;
      restart(1);
      repeat (1 + $urandom % 3) @(posedge clk);
      #1 rst_n = 1;
      resets_done++;
    end
  end

  initial begin
    if (reset_in_sleep) begin
      wait (sleep_cycles >= 100);
      // One cycle of reset is enough. Memory is kept, since the program wrote
      // its state back before sleeping.
      $display("tb: one-cycle reset in WFI sleep at cycle %0d", tb_cycle);
      @(negedge clk);
      rst_n = 0;
      restart(0);
      @(negedge clk);
      rst_n = 1;
      resets_done++;
    end
  end

endmodule

// Counts rows that are reissued by one tag and later by a different one.
module ooe_tb_viq_counters #(
    parameter int DEPTH    = 24,
    parameter int NUM_TAGS = 16
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [           3:0] insert_valid,
    input logic [   4*DEPTH-1:0] insert_rows,
    input logic [     DEPTH-1:0] select_rows,
    input logic [     DEPTH-1:0] row_kill,
    input logic [     DEPTH-1:0] remove_rows,
    input logic [     DEPTH-1:0] reissue_rows,
    input logic [  NUM_TAGS-1:0] tag_misspeculate
);

  logic [NUM_TAGS-1:0] first_tags[DEPTH];
  logic [   DEPTH-1:0] counted;
  logic [   DEPTH-1:0] counted_twice;
  logic [   DEPTH-1:0] waiting;  // reissued, not yet selected again
  longint              double_invalidations;
  longint              twice_invalidated;

  initial begin
    double_invalidations = 0;
    twice_invalidated = 0;
  end

  always @(posedge clk) begin
    for (int r = 0; r < DEPTH; r++) begin
      if (!rst_n || row_kill[r] || remove_rows[r]) begin
        first_tags[r] <= '0;
        counted[r] <= 1'b0;
        counted_twice[r] <= 1'b0;
        waiting[r] <= 1'b0;
      end else if (reissue_rows[r]) begin
        waiting[r] <= 1'b1;
        if (first_tags[r] == '0) first_tags[r] <= tag_misspeculate;
        else begin
          if (!counted_twice[r]) begin
            twice_invalidated++;
            counted_twice[r] <= 1'b1;
          end
          if (((tag_misspeculate & ~first_tags[r]) != '0) && !counted[r]) begin
            double_invalidations++;
            counted[r] <= 1'b1;
          end
        end
      end else if (select_rows[r]) begin
        waiting[r] <= 1'b0;
      end
    end
    for (int s = 0; s < 4; s++) begin
      if (rst_n && insert_valid[s]) begin
        for (int r = 0; r < DEPTH; r++) begin
          if (insert_rows[s*DEPTH+r]) begin
            first_tags[r] <= '0;
            counted[r] <= 1'b0;
            counted_twice[r] <= 1'b0;
            waiting[r] <= 1'b0;
          end
        end
      end
    end
  end

endmodule

// Counts the load-pipe cases of the directed corner programs.
module ooe_tb_load_corners (
    input logic clk,
    input logic rst_n,
    input logic ex_predicted,
    input logic ex_misaligned,
    input logic d1_live,
    input logic d1_predicted,
    input logic d1_lap_valid,
    input logic d1_match,
    input logic d1_lookup,
    input logic search_known,
    input logic search_hit,
    input logic dc1_hit,
    input logic dc_mshr_free
);

  longint predicted_misaligned;
  longint mispredict_miss_mshrs_busy;

  initial begin
    predicted_misaligned = 0;
    mispredict_miss_mshrs_busy = 0;
  end

  always @(posedge clk) begin
    if (rst_n && ex_predicted && ex_misaligned) predicted_misaligned++;
    if (rst_n && d1_live && d1_predicted && d1_lap_valid && !d1_match && d1_lookup && search_known &&
        !search_hit && !dc1_hit && !dc_mshr_free)
      mispredict_miss_mshrs_busy++;
  end

endmodule

// Counts load-queue outcomes that hold a load on an older store.
module ooe_tb_load_holds (
    input logic clk,
    input logic rst_n,
    input logic update_valid,
    input logic update_block
);

  longint holds;

  initial holds = 0;

  always @(posedge clk) if (rst_n && update_valid && update_block) holds++;

  final $display("tb: %0d load-queue outcomes held on an older store", holds);

endmodule
