`include "ooe_defs.vh"

module ooe_cover_dcache #(
    parameter int NUM_MSHRS = 8,
    parameter int WBB_DEPTH = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_MSHRS-1:0] mshr_busy,
    input logic [WBB_DEPTH-1:0] wbb_busy,
    input logic                 m_axi_rvalid,
    input logic                 m_axi_rready,
    input logic [          1:0] m_axi_rresp,
    input logic                 m_axi_bvalid,
    input logic                 m_axi_bready,
    input logic [          1:0] m_axi_bresp,
    input logic                 write_error_event,
    input logic                 fill_error_event
);

  logic rst_n_before;
  logic traffic_before;
  always_ff @(posedge clk) begin
    rst_n_before   <= rst_n;
    traffic_before <= mshr_busy != '0 || wbb_busy != '0;
  end

  dcache_fill_error_on_store :
  cover property (@(posedge clk) disable iff (!rst_n) fill_error_event);

  dcache_read_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready && m_axi_rresp != 2'b00);

  dcache_write_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && m_axi_bready && m_axi_bresp != 2'b00 && write_error_event);

  dcache_mshrs_full :
  cover property (@(posedge clk) disable iff (!rst_n) mshr_busy == '1);

  dcache_writeback_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) wbb_busy == '1);

  dcache_reset_with_traffic :
  cover property (@(posedge clk) rst_n_before && !rst_n && traffic_before);

endmodule

bind ooe_dcache ooe_cover_dcache #(
    .NUM_MSHRS(NUM_MSHRS),
    .WBB_DEPTH(`OOE_DC_WBB_DEPTH)
) u_cover_dcache (
    .clk              (clk),
    .rst_n            (rst_n),
    .mshr_busy        (mshr_busy),
    .wbb_busy         (wbb_busy),
    .m_axi_rvalid     (m_axi_rvalid),
    .m_axi_rready     (m_axi_rready),
    .m_axi_rresp      (m_axi_rresp),
    .m_axi_bvalid     (m_axi_bvalid),
    .m_axi_bready     (m_axi_bready),
    .m_axi_bresp      (m_axi_bresp),
    .write_error_event(write_error_event),
    .fill_error_event (fill_error_event)
);
