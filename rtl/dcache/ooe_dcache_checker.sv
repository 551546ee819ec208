// Bound assertions of the data cache: AXI handshakes, line ordering and array use.
`include "ooe_defs.vh"

module ooe_dcache_checker #(
    parameter int NUM_MSHRS = 8,
    parameter int LEAD_RESERVE = 1,
    parameter int LINE_W    = `OOE_PADDR_W - `OOE_DC_OFFSET_W
) (
    input logic clk,
    input logic rst_n,

    // LOAD AND STORE PORTS
    input logic                        load_valid,
    input logic                        dc1_valid,
    input logic                        dc1_no_fill,
    input logic                        dc1_alloc,
    input logic                        lead_go,
    input logic                        dc1_lead,
    input logic                        lead_alloc,
    input logic [          LINE_W-1:0] dc1_line,
    input logic                        load_dc1_hit,
    input logic                        load_resp_valid,
    input logic [`OOE_DC_STATUS_W-1:0] load_resp_status,
    input logic [                 3:0] load_resp_mshr,
    input logic                        store_ready,
    input logic                        fill_valid,
    input logic [                 3:0] fill_mshr,
    input logic                        fill_error,
    input logic                        fill_error_event,

    // AXI
    input logic                       m_axi_arvalid,
    input logic                       m_axi_arready,
    input logic [  `OOE_AXI_ID_W-1:0] m_axi_arid,
    input logic [`OOE_AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [                7:0] m_axi_arlen,
    input logic [                2:0] m_axi_arsize,
    input logic [                1:0] m_axi_arburst,
    input logic                       m_axi_rvalid,
    input logic                       m_axi_rready,
    input logic [  `OOE_AXI_ID_W-1:0] m_axi_rid,
    input logic                       m_axi_rlast,
    input logic                       m_axi_awvalid,
    input logic                       m_axi_awready,
    input logic [  `OOE_AXI_ID_W-1:0] m_axi_awid,
    input logic [`OOE_AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic                       m_axi_wvalid,
    input logic                       m_axi_wready,
    input logic [`OOE_AXI_DATA_W-1:0] m_axi_wdata,
    input logic                       m_axi_wlast,
    input logic                       m_axi_bvalid,
    input logic                       m_axi_bready,

    // STATUS
    input logic idle,

    // INTERNAL STATE
    input logic [               NUM_MSHRS-1:0] mshr_busy,
    input logic [        NUM_MSHRS*LINE_W-1:0] mshr_lines,
    input logic [       `OOE_DC_WBB_DEPTH-1:0] wbb_busy,
    input logic [`OOE_DC_WBB_DEPTH*LINE_W-1:0] wbb_lines,
    input logic                                array_access,
    input logic                                array_write,
    input logic [                         2:0] array_way,
    input logic [                         1:0] array_bank_enable,
    input logic [            `OOE_DC_WAYS-1:0] job_valid,
    input logic                                tag_value_write
);

  // PARAMETERS
  initial begin
    assert (NUM_MSHRS >= 4 && NUM_MSHRS <= 16)
    else $error("NUM_MSHRS must be 4 to 16");
  end

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid &&
      !m_axi_rready && !m_axi_bready && !store_ready && !load_resp_valid && !fill_valid);

  // AXI VALID AND PAYLOAD HELD UNTIL READY
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr}
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wlast}
  ));

  // IDS IN RANGE
  a_arid_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> int'(m_axi_arid) < NUM_MSHRS);

  a_awid_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> int'(m_axi_awid) < `OOE_DC_WBB_DEPTH);

  a_miss_id_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_resp_valid && load_resp_status == `OOE_DC_MISS |-> int'(load_resp_mshr) < NUM_MSHRS);

  a_fill_id_range :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> int'(fill_mshr) < NUM_MSHRS);

  a_fill_error_event :
  assert property (@(posedge clk) disable iff (!rst_n) fill_error_event |-> fill_valid && fill_error);

  // READ BEATS
  logic [1:0] beat_count[16];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 16; i++) beat_count[i] <= 2'd0;
    end else if (m_axi_rvalid && m_axi_rready && int'(m_axi_rid) < NUM_MSHRS) begin
      beat_count[m_axi_rid[3:0]] <= beat_count[m_axi_rid[3:0]] + 2'd1;
    end
  end

  logic final_beat;

  assign final_beat = int'(m_axi_rid) < NUM_MSHRS && beat_count[m_axi_rid[3:0]] == 2'd3;

  a_rid_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready |-> int'(m_axi_rid) < NUM_MSHRS);

  a_rlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready && int'(m_axi_rid) < NUM_MSHRS |-> m_axi_rlast == final_beat);

  // READ IDS
  // An ID is outstanding from its address handshake to its final beat. The
  // slave may take a new address with that ID in the cycle of the final beat.
  logic [15:0] read_outstanding;
  logic        read_retire;

  assign read_retire = m_axi_rvalid && m_axi_rready && final_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_outstanding <= '0;
    end else begin
      if (read_retire) read_outstanding[m_axi_rid[3:0]] <= 1'b0;
      if (m_axi_arvalid && m_axi_arready && int'(m_axi_arid) < NUM_MSHRS) begin
        read_outstanding[m_axi_arid[3:0]] <= 1'b1;
      end
    end
  end

  a_arid_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && m_axi_arready && int'(m_axi_arid) < NUM_MSHRS |->
      !read_outstanding[m_axi_arid[3:0]] || (read_retire && m_axi_rid == m_axi_arid));

  a_rid_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready && int'(m_axi_rid) < NUM_MSHRS |->
      read_outstanding[m_axi_rid[3:0]]);

  // WRITE BEATS
  logic [1:0] w_count;

  always_ff @(posedge clk) begin
    if (!rst_n) w_count <= 2'd0;
    else if (m_axi_wvalid && m_axi_wready) w_count <= w_count + 2'd1;
  end

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> m_axi_wlast == (w_count == 2'd3));

  // WRITES OUTSTANDING, from the address handshake to the response
  logic [2:0] write_outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) write_outstanding <= 3'd0;
    else
      write_outstanding <= write_outstanding + 3'(m_axi_awvalid && m_axi_awready) -
          3'(m_axi_bvalid && m_axi_bready);
  end

  // IDLE
  // The engine clock may stop at the edge after a cycle in which the cache is
  // idle, so an idle cache has no AXI transfer presented or outstanding, and
  // none is presented after that edge. A request in DC1 that takes an MSHR is
  // never idle.
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && read_outstanding == '0 &&
      write_outstanding == 3'd0 && w_count == 2'd0);

  a_idle_stays_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |=> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && mshr_busy == '0 &&
      wbb_busy == '0);

  a_alloc_not_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dc1_alloc || lead_alloc |-> !idle);

  // LINE ORDERING
  // Two outstanding reads never name one line, and no read names a line
  // whose writeback still waits for its response.
  genvar first;
  genvar second;
  generate
    for (first = 0; first < NUM_MSHRS; first++) begin : g_first
      for (second = first + 1; second < NUM_MSHRS; second++) begin : g_second
        a_distinct_lines :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(mshr_busy[first] && mshr_busy[second] &&
              mshr_lines[first*LINE_W+:LINE_W] == mshr_lines[second*LINE_W+:LINE_W]));
      end
    end
  endgenerate

  function automatic logic line_in_mshr(logic [LINE_W-1:0] line);
    for (int i = 0; i < NUM_MSHRS; i++) begin
      if (mshr_busy[i] && mshr_lines[i*LINE_W+:LINE_W] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic writeback_pending(logic [LINE_W-1:0] line);
    for (int i = 0; i < `OOE_DC_WBB_DEPTH; i++) begin
      if (wbb_busy[i] && wbb_lines[i*LINE_W+:LINE_W] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  a_read_after_writeback :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> !writeback_pending(
      m_axi_araddr[`OOE_PADDR_W-1:`OOE_DC_OFFSET_W]
  ));

  // ARRAY USE
  // Jobs take only cycles without a load read, and a fill writes only into
  // a way that no load can hit.
  a_array_free :
  assert property (@(posedge clk) disable iff (!rst_n) array_access |-> !load_valid);

  a_tag_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) tag_value_write |-> !load_valid);

  a_fill_into_invalid_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_access && array_write && array_bank_enable == 2'b11 |-> !job_valid[array_way]);

  // LOAD OUTCOME
  a_dc1_hit_is_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_dc1_hit |=> load_resp_valid && load_resp_status == `OOE_DC_HIT);

  a_response_follows_request :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |=> ##1 load_resp_valid);

  a_no_fill_takes_no_mshr :
  assert property (@(posedge clk) disable iff (!rst_n) dc1_valid && dc1_no_fill |-> !dc1_alloc);

  // LEAD FILLS
  a_lead_read_free :
  assert property (@(posedge clk) disable iff (!rst_n) lead_go |-> !load_valid && !tag_value_write);

  a_lead_alone_in_dc1 :
  assert property (@(posedge clk) disable iff (!rst_n) !(dc1_lead && dc1_valid));

  a_lead_no_response :
  assert property (@(posedge clk) disable iff (!rst_n) dc1_lead |=> !load_resp_valid);

  a_lead_keeps_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) lead_alloc |-> NUM_MSHRS - $countones(
      mshr_busy
  ) > LEAD_RESERVE);

  a_lead_new_line :
  assert property (@(posedge clk) disable iff (!rst_n) lead_alloc |-> !line_in_mshr(dc1_line));

  a_lead_one_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) !(lead_alloc && dc1_alloc));

endmodule

bind ooe_dcache ooe_dcache_checker #(
    .NUM_MSHRS   (NUM_MSHRS),
    .LEAD_RESERVE(LEAD_RESERVE)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .load_valid       (load_valid),
    .dc1_valid        (dc1_valid_reg),
    .dc1_no_fill      (dc1_no_fill_reg),
    .dc1_alloc        (dc1_alloc),
    .lead_go          (lead_go),
    .dc1_lead         (dc1_lead_reg),
    .lead_alloc       (lead_alloc),
    .dc1_line         (dc1_line),
    .load_dc1_hit     (load_dc1_hit),
    .load_resp_valid  (load_resp_valid),
    .load_resp_status (load_resp_status),
    .load_resp_mshr   (load_resp_mshr),
    .store_ready      (store_ready),
    .fill_valid       (fill_valid),
    .fill_mshr        (fill_mshr),
    .fill_error       (fill_error),
    .fill_error_event (fill_error_event),
    .m_axi_arvalid    (m_axi_arvalid),
    .m_axi_arready    (m_axi_arready),
    .m_axi_arid       (m_axi_arid),
    .m_axi_araddr     (m_axi_araddr),
    .m_axi_arlen      (m_axi_arlen),
    .m_axi_arsize     (m_axi_arsize),
    .m_axi_arburst    (m_axi_arburst),
    .m_axi_rvalid     (m_axi_rvalid),
    .m_axi_rready     (m_axi_rready),
    .m_axi_rid        (m_axi_rid),
    .m_axi_rlast      (m_axi_rlast),
    .m_axi_awvalid    (m_axi_awvalid),
    .m_axi_awready    (m_axi_awready),
    .m_axi_awid       (m_axi_awid),
    .m_axi_awaddr     (m_axi_awaddr),
    .m_axi_wvalid     (m_axi_wvalid),
    .m_axi_wready     (m_axi_wready),
    .m_axi_wdata      (m_axi_wdata),
    .m_axi_wlast      (m_axi_wlast),
    .m_axi_bvalid     (m_axi_bvalid),
    .m_axi_bready     (m_axi_bready),
    .idle             (idle),
    .mshr_busy        (mshr_busy),
    .mshr_lines       (mshr_lines),
    .wbb_busy         (wbb_busy),
    .wbb_lines        (wbb_lines),
    .array_access     (array_access),
    .array_write      (array_write),
    .array_way        (array_way),
    .array_bank_enable(array_bank_enable),
    .job_valid        (job_valid),
    .tag_value_write  (tag_write_enable && tag_write_tag_enable)
);
