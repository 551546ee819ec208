`include "ooe_defs.vh"

// Port rules of ooe_core, bound to the core instance.
module ooe_tb_checkers (
    input logic                              clk,
    input logic                              rst_n,
    input logic [`OOE_WIDTH-1:0]             s_dispatch_valid,
    input logic [`OOE_WIDTH-1:0]             s_dispatch_ready,
    input logic                              m_redirect_valid,
    input logic                              m_branch_valid,
    input logic                              m_axi_arvalid,
    input logic                              m_axi_arready,
    input logic [`OOE_AXI_ID_W-1:0]          m_axi_arid,
    input logic [`OOE_AXI_ADDR_W-1:0]        m_axi_araddr,
    input logic                              m_axi_rvalid,
    input logic                              m_axi_rready,
    input logic                              m_axi_awvalid,
    input logic                              m_axi_awready,
    input logic [`OOE_AXI_ID_W-1:0]          m_axi_awid,
    input logic [`OOE_AXI_ADDR_W-1:0]        m_axi_awaddr,
    input logic                              m_axi_wvalid,
    input logic                              m_axi_wready,
    input logic [`OOE_AXI_DATA_W-1:0]        m_axi_wdata,
    input logic                              m_axi_wlast,
    input logic                              m_axi_bvalid,
    input logic                              m_axi_bready,
    input logic [`OOE_WIDTH-1:0]             m_trace_valid,
    input logic [`OOE_WIDTH-1:0]             m_trace_trap_valid,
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

  // AXI HANDSHAKES, slave side, which checks the L2 model itself
  r_stable: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid)
    else $error("rvalid dropped before rready");
  b_stable: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid)
    else $error("bvalid dropped before bready");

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
