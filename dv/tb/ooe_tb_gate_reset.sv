`include "ooe_defs.vh"

// Reset of the engine netlist from an all-X state, run in Icarus.
module ooe_tb_gate_reset;

  localparam CHECK_CYCLES = 16;  // idle cycles checked after reset

  reg                                 clk;
  reg                                 rst_n;

  // ENGINE PORTS
  reg  [             `OOE_WIDTH-1:0]  dispatch_valid;
  reg  [`OOE_WIDTH*`OOE_DOP_W-1:0]    dispatch_op;
  wire [             `OOE_WIDTH-1:0]  dispatch_ready;
  wire                                redirect_valid;
  wire [              `OOE_XLEN-1:0]  redirect_pc;
  wire [             `OOE_RDR_W-1:0]  redirect_reason;
  wire                                branch_valid;
  wire [              `OOE_XLEN-1:0]  branch_pc;
  wire                                branch_taken;
  wire [              `OOE_XLEN-1:0]  branch_target;
  wire                                branch_mispredict;
  wire [                        1:0]  branch_kind;
  wire                                axi_arvalid;
  reg                                 axi_arready;
  wire [          `OOE_AXI_ID_W-1:0]  axi_arid;
  wire [        `OOE_AXI_ADDR_W-1:0]  axi_araddr;
  wire [                        7:0]  axi_arlen;
  wire [                        2:0]  axi_arsize;
  wire [                        1:0]  axi_arburst;
  reg                                 axi_rvalid;
  wire                                axi_rready;
  reg  [          `OOE_AXI_ID_W-1:0]  axi_rid;
  reg  [        `OOE_AXI_DATA_W-1:0]  axi_rdata;
  reg  [                        1:0]  axi_rresp;
  reg                                 axi_rlast;
  wire                                axi_awvalid;
  reg                                 axi_awready;
  wire [          `OOE_AXI_ID_W-1:0]  axi_awid;
  wire [        `OOE_AXI_ADDR_W-1:0]  axi_awaddr;
  wire [                        7:0]  axi_awlen;
  wire [                        2:0]  axi_awsize;
  wire [                        1:0]  axi_awburst;
  wire                                axi_wvalid;
  reg                                 axi_wready;
  wire [        `OOE_AXI_DATA_W-1:0]  axi_wdata;
  wire [        `OOE_AXI_STRB_W-1:0]  axi_wstrb;
  wire                                axi_wlast;
  reg                                 axi_bvalid;
  wire                                axi_bready;
  reg  [          `OOE_AXI_ID_W-1:0]  axi_bid;
  reg  [                        1:0]  axi_bresp;
  wire [             `OOE_WIDTH-1:0]  trace_valid;
  wire [  `OOE_WIDTH*`OOE_XLEN-1:0]   trace_pc;
  wire [  `OOE_WIDTH*`OOE_ILEN-1:0]   trace_insn;
  wire [           `OOE_WIDTH*2-1:0]  trace_priv;
  wire [             `OOE_WIDTH-1:0]  trace_rd_valid;
  wire [ `OOE_WIDTH*`OOE_AREG_W-1:0]  trace_rd;
  wire [  `OOE_WIDTH*`OOE_XLEN-1:0]   trace_rd_value;
  wire [             `OOE_WIDTH-1:0]  trace_mem_valid;
  wire [             `OOE_WIDTH-1:0]  trace_mem_write;
  wire [  `OOE_WIDTH*`OOE_XLEN-1:0]   trace_mem_addr;
  wire [           `OOE_WIDTH*2-1:0]  trace_mem_size;
  wire [  `OOE_WIDTH*`OOE_XLEN-1:0]   trace_mem_wdata;
  wire [             `OOE_WIDTH-1:0]  trace_trap_valid;
  wire [             `OOE_WIDTH-1:0]  trace_trap_interrupt;
  wire [`OOE_WIDTH*`OOE_CAUSE_W-1:0]  trace_trap_cause;
  wire [  `OOE_WIDTH*`OOE_XLEN-1:0]   trace_trap_tval;
  wire                                sleep;

  ooe_core u_core (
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
      .irq_external          (1'b0),
      .irq_timer             (1'b0),
      .irq_software          (1'b0),
      .mtime                 ({`OOE_XLEN{1'b0}}),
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

  // CONTROL OUTPUTS
  wire [`OOE_WIDTH*2+8-1:0] control = {
    dispatch_ready,
    redirect_valid,
    branch_valid,
    trace_valid,
    axi_arvalid,
    axi_awvalid,
    axi_wvalid,
    axi_rready,
    axi_bready,
    sleep
  };

  integer errors;
  integer cycle;

  // Reports every control output that is not 0 or 1.
  task check_control;
    input integer after_reset;
    begin
      if (^control === 1'bx) begin
        errors = errors + 1;
        $display("gate_reset: cycle %0d after reset, control outputs not known:", after_reset);
        if (^dispatch_ready === 1'bx) $display("  s_dispatch_ready = %b", dispatch_ready);
        if (^redirect_valid === 1'bx) $display("  m_redirect_valid = %b", redirect_valid);
        if (^branch_valid === 1'bx) $display("  m_branch_valid = %b", branch_valid);
        if (^trace_valid === 1'bx) $display("  m_trace_valid = %b", trace_valid);
        if (^axi_arvalid === 1'bx) $display("  m_axi_arvalid = %b", axi_arvalid);
        if (^axi_awvalid === 1'bx) $display("  m_axi_awvalid = %b", axi_awvalid);
        if (^axi_wvalid === 1'bx) $display("  m_axi_wvalid = %b", axi_wvalid);
        if (^axi_rready === 1'bx) $display("  m_axi_rready = %b", axi_rready);
        if (^axi_bready === 1'bx) $display("  m_axi_bready = %b", axi_bready);
        if (^sleep === 1'bx) $display("  sleep = %b", sleep);
      end
    end
  endtask

  // Data outputs are reported once, but do not decide the result.
  task report_data;
    begin
      if (^redirect_pc === 1'bx) $display("gate_reset: data output m_redirect_pc not known");
      if (^redirect_reason === 1'bx) $display("gate_reset: data output m_redirect_reason not known");
      if (^branch_pc === 1'bx) $display("gate_reset: data output m_branch_pc not known");
      if (^branch_taken === 1'bx) $display("gate_reset: data output m_branch_taken not known");
      if (^branch_target === 1'bx) $display("gate_reset: data output m_branch_target not known");
      if (^branch_mispredict === 1'bx) $display("gate_reset: data output m_branch_mispredict not known");
      if (^branch_kind === 1'bx) $display("gate_reset: data output m_branch_kind not known");
      if (^axi_arid === 1'bx) $display("gate_reset: data output m_axi_arid not known");
      if (^axi_araddr === 1'bx) $display("gate_reset: data output m_axi_araddr not known");
      if (^axi_arlen === 1'bx) $display("gate_reset: data output m_axi_arlen not known");
      if (^axi_arsize === 1'bx) $display("gate_reset: data output m_axi_arsize not known");
      if (^axi_arburst === 1'bx) $display("gate_reset: data output m_axi_arburst not known");
      if (^axi_awid === 1'bx) $display("gate_reset: data output m_axi_awid not known");
      if (^axi_awaddr === 1'bx) $display("gate_reset: data output m_axi_awaddr not known");
      if (^axi_awlen === 1'bx) $display("gate_reset: data output m_axi_awlen not known");
      if (^axi_awsize === 1'bx) $display("gate_reset: data output m_axi_awsize not known");
      if (^axi_awburst === 1'bx) $display("gate_reset: data output m_axi_awburst not known");
      if (^axi_wdata === 1'bx) $display("gate_reset: data output m_axi_wdata not known");
      if (^axi_wstrb === 1'bx) $display("gate_reset: data output m_axi_wstrb not known");
      if (^axi_wlast === 1'bx) $display("gate_reset: data output m_axi_wlast not known");
      if (^trace_pc === 1'bx) $display("gate_reset: data output m_trace_pc not known");
      if (^trace_insn === 1'bx) $display("gate_reset: data output m_trace_insn not known");
      if (^trace_priv === 1'bx) $display("gate_reset: data output m_trace_priv not known");
      if (^trace_rd_valid === 1'bx) $display("gate_reset: data output m_trace_rd_valid not known");
      if (^trace_rd === 1'bx) $display("gate_reset: data output m_trace_rd not known");
      if (^trace_rd_value === 1'bx) $display("gate_reset: data output m_trace_rd_value not known");
      if (^trace_mem_valid === 1'bx) $display("gate_reset: data output m_trace_mem_valid not known");
      if (^trace_mem_write === 1'bx) $display("gate_reset: data output m_trace_mem_write not known");
      if (^trace_mem_addr === 1'bx) $display("gate_reset: data output m_trace_mem_addr not known");
      if (^trace_mem_size === 1'bx) $display("gate_reset: data output m_trace_mem_size not known");
      if (^trace_mem_wdata === 1'bx) $display("gate_reset: data output m_trace_mem_wdata not known");
      if (^trace_trap_valid === 1'bx) $display("gate_reset: data output m_trace_trap_valid not known");
      if (^trace_trap_interrupt === 1'bx) $display("gate_reset: data output m_trace_trap_interrupt not known");
      if (^trace_trap_cause === 1'bx) $display("gate_reset: data output m_trace_trap_cause not known");
      if (^trace_trap_tval === 1'bx) $display("gate_reset: data output m_trace_trap_tval not known");
    end
  endtask

  always #5 clk = !clk;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    errors = 0;
    dispatch_valid = {`OOE_WIDTH{1'b0}};
    dispatch_op = {(`OOE_WIDTH * `OOE_DOP_W) {1'b0}};
    axi_arready = 1'b0;
    axi_rvalid = 1'b0;
    axi_rid = {`OOE_AXI_ID_W{1'b0}};
    axi_rdata = {`OOE_AXI_DATA_W{1'b0}};
    axi_rresp = 2'b00;
    axi_rlast = 1'b0;
    axi_awready = 1'b0;
    axi_wready = 1'b0;
    axi_bvalid = 1'b0;
    axi_bid = {`OOE_AXI_ID_W{1'b0}};
    axi_bresp = 2'b00;

    // One rising edge with rst_n low is the reset that the interface allows.
    @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_control(cycle);
      if (cycle == 0) report_data;
      @(posedge clk);
    end

    if (errors == 0) $display("gate_reset: every control output known in %0d cycles after reset", CHECK_CYCLES);
    $display("gate_reset: %0d passed, %0d failed", errors == 0, errors != 0);
    $finish;
  end

endmodule
