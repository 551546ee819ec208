// Formal wrapper of the data cache miss status holding registers.
`include "ooe_defs.vh"

module ooe_dcache_mshr_formal #(
    parameter NUM_MSHRS = 4,
    parameter LINE_W    = 3  // narrow lines so that allocations collide
) (
    input wire                                   clk,
    input wire                                   alloc_in,
    input wire [                     LINE_W-1:0] alloc_line_in,
    input wire                                   load_in,
    input wire                                   install_in,
    input wire [                            3:0] install_id_in,
    input wire                                   release_in,
    input wire [                            3:0] release_id_in,
    input wire                                   merge_in,
    input wire [                            3:0] merge_id_in,
    input wire [              `OOE_DC_WBB_DEPTH-1:0] wbb_busy_in,
    input wire [`OOE_DC_WBB_DEPTH*LINE_W-1:0]     wbb_lines_in,
    input wire                                   arready_in,
    input wire                                   rvalid_in,
    input wire [              `OOE_AXI_ID_W-1:0] rid_in,
    input wire [                            1:0] rresp_in
);

  localparam WBB = `OOE_DC_WBB_DEPTH;
  localparam ID_W = `OOE_AXI_ID_W;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_FILLED = 3'd3;
  localparam [2:0] ST_INSTALL = 3'd4;

  integer entry;
  integer other;

  // ---------------------------------------------------------------------------
  // RESET AND FREE INPUTS
  // ---------------------------------------------------------------------------
  wire                  rst_n;
  wire                  checking;
  wire                  alloc_raw;
  wire [    LINE_W-1:0] alloc_line;
  wire                  load_raw;
  wire                  install_start;
  wire [           3:0] install_id;
  wire                  release_valid;
  wire [           3:0] release_id;
  wire                  merge_valid;
  wire [           3:0] merge_id;
  wire [       WBB-1:0] wbb_busy;
  wire [WBB*LINE_W-1:0] wbb_lines;
  wire                  m_axi_arready;
  wire                  m_axi_rvalid;
  wire [      ID_W-1:0] m_axi_rid;
  wire [           1:0] m_axi_rresp;

`ifdef FORMAL
  reg [1:0] cycle_reg = 2'd0;

  always @(posedge clk) begin
    if (cycle_reg != 2'd3) begin
      cycle_reg <= cycle_reg + 2'd1;
    end
  end

  assign rst_n         = cycle_reg != 2'd0;
  assign checking      = cycle_reg != 2'd0;
  assign alloc_raw     = alloc_in;
  assign alloc_line    = alloc_line_in;
  assign load_raw      = load_in;
  assign install_start = install_in;
  assign install_id    = install_id_in;
  assign release_valid = release_in;
  assign release_id    = release_id_in;
  assign merge_valid   = merge_in;
  assign merge_id      = merge_id_in;
  assign wbb_busy      = wbb_busy_in;
  assign wbb_lines     = wbb_lines_in;
  assign m_axi_arready = arready_in;
  assign m_axi_rvalid  = rvalid_in;
  assign m_axi_rid     = rid_in;
  assign m_axi_rresp   = rresp_in;
`else
  // random stimulus for the simulation run
  reg [           3:0] cycle_reg = 4'd0;
  reg                  alloc_sim;
  reg [    LINE_W-1:0] alloc_line_sim;
  reg                  load_sim;
  reg                  install_sim;
  reg [           3:0] install_id_sim;
  reg                  release_sim;
  reg [           3:0] release_id_sim;
  reg                  merge_sim;
  reg [           3:0] merge_id_sim;
  reg [       WBB-1:0] wbb_busy_sim;
  reg [WBB*LINE_W-1:0] wbb_lines_sim;
  reg                  arready_sim;
  reg                  rvalid_sim;
  reg [      ID_W-1:0] rid_sim;
  reg [           1:0] rresp_sim;

  always @(posedge clk) begin
    if (cycle_reg != 4'd15) begin
      cycle_reg <= cycle_reg + 4'd1;
    end
  end

  assign rst_n    = cycle_reg > 4'd2;
  assign checking = cycle_reg > 4'd3;

  always @(negedge clk) begin
    alloc_sim      = $urandom % 2 == 0;
    alloc_line_sim = LINE_W'($urandom);
    load_sim       = $urandom % 2 == 0;
    install_sim    = $urandom % 2 == 0;
    install_id_sim = 4'($urandom % NUM_MSHRS);
    release_sim    = $urandom % 2 == 0;
    release_id_sim = 4'($urandom % NUM_MSHRS);
    merge_sim      = $urandom % 4 == 0;
    merge_id_sim   = 4'($urandom % NUM_MSHRS);
    wbb_busy_sim   = WBB'($urandom % 4 == 0 ? $urandom : 0);
    wbb_lines_sim  = (WBB * LINE_W)'($urandom);
    arready_sim    = $urandom % 2 == 0;
    rvalid_sim     = $urandom % 2 == 0;
    rid_sim        = ID_W'($urandom % NUM_MSHRS);
    rresp_sim      = $urandom % 16 == 0 ? 2'b10 : 2'b00;
  end

  assign alloc_raw     = alloc_sim;
  assign alloc_line    = alloc_line_sim;
  assign load_raw      = load_sim;
  assign install_start = install_sim;
  assign install_id    = install_id_sim;
  assign release_valid = release_sim;
  assign release_id    = release_id_sim;
  assign merge_valid   = merge_sim;
  assign merge_id      = merge_id_sim;
  assign wbb_busy      = wbb_busy_sim;
  assign wbb_lines     = wbb_lines_sim;
  assign m_axi_arready = arready_sim;
  assign m_axi_rvalid  = rvalid_sim;
  assign m_axi_rid     = rid_sim;
  assign m_axi_rresp   = rresp_sim;
`endif

  // ---------------------------------------------------------------------------
  // LEGAL INPUTS
  // ---------------------------------------------------------------------------
  wire [         NUM_MSHRS-1:0] busy;
  wire [  NUM_MSHRS*LINE_W-1:0] lines;
  wire                          free_any;
  wire [                   3:0] free_id;
  reg                           line_present;
  wire                          alloc_valid;

  // The controller allocates only on a miss in every busy MSHR.
  always @* begin
    line_present = 1'b0;
    for (entry = 0; entry < NUM_MSHRS; entry = entry + 1) begin
      if (busy[entry] && lines[entry*LINE_W+:LINE_W] == alloc_line) begin
        line_present = 1'b1;
      end
    end
  end

  assign alloc_valid = alloc_raw && free_any && !line_present;

  // ---------------------------------------------------------------------------
  // UNIT
  // ---------------------------------------------------------------------------
  wire [                    NUM_MSHRS-1:0] filled;
  wire                                     load_match;
  wire [                              3:0] load_match_id;
  wire                                     load_match_open;
  wire                                     store_match;
  wire [                              3:0] store_match_id;
  wire                                     store_match_open;
  wire [                       LINE_W-1:0] install_line;
  wire [         `OOE_DC_LINE_BYTES*8-1:0] install_data;
  wire                                     install_dirty;
  wire                                     install_error;
  wire                                     store_bytes_any;
  wire                                     m_axi_arvalid;
  wire [                         ID_W-1:0] m_axi_arid;
  wire [              `OOE_AXI_ADDR_W-1:0] m_axi_araddr;
  wire                                     m_axi_rready;

  ooe_dcache_mshr #(
      .NUM_MSHRS(NUM_MSHRS),
      .LINE_W   (LINE_W)
  ) u_mshr (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (alloc_valid),
      .alloc_line      (alloc_line),
      .alloc_chunk     (2'd0),
      .alloc_store     (!load_raw),
      .alloc_word      (3'd0),
      .alloc_data      ({`OOE_XLEN{1'b0}}),
      .alloc_mask      (8'hff),
      .free_any        (free_any),
      .free_id         (free_id),
      .load_line       (alloc_line),
      .load_match      (load_match),
      .load_match_id   (load_match_id),
      .load_match_open (load_match_open),
      .store_line      (alloc_line),
      .store_match     (store_match),
      .store_match_id  (store_match_id),
      .store_match_open(store_match_open),
      .merge_valid     (merge_valid),
      .merge_id        (merge_id),
      .merge_word      (3'd0),
      .merge_data      ({`OOE_XLEN{1'b0}}),
      .merge_mask      (8'h01),
      .filled          (filled),
      .install_start   (install_start),
      .install_id      (install_id),
      .install_line    (install_line),
      .install_data    (install_data),
      .install_dirty   (install_dirty),
      .install_error   (install_error),
      .release_valid   (release_valid),
      .release_id      (release_id),
      .wbb_busy        (wbb_busy),
      .wbb_lines       (wbb_lines),
      .busy            (busy),
      .lines           (lines),
      .store_bytes_any (store_bytes_any),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     ({`OOE_AXI_DATA_W{1'b0}}),
      .m_axi_rresp     (m_axi_rresp)
  );

  // ---------------------------------------------------------------------------
  // SHADOW STATE
  // ---------------------------------------------------------------------------
  // beats taken by each MSHR since its allocation
  reg [NUM_MSHRS*3-1:0] beats_reg;
  reg [NUM_MSHRS*3-1:0] beats_next;
  reg [  NUM_MSHRS-1:0] busy_reg;
  reg [  NUM_MSHRS-1:0] state_filled;

  always @* begin
    beats_next = beats_reg;
    for (entry = 0; entry < NUM_MSHRS; entry = entry + 1) begin
      state_filled[entry] = (u_mshr.state_reg[entry] == ST_FILLED) ||
          (u_mshr.state_reg[entry] == ST_INSTALL);
      if (alloc_valid && !busy[entry] && free_id == entry[3:0]) begin
        beats_next[entry*3+:3] = 3'd0;
      end else if (u_mshr.beat_here[entry] && beats_reg[entry*3+:3] != 3'd7) begin
        beats_next[entry*3+:3] = beats_reg[entry*3+:3] + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beats_reg <= {NUM_MSHRS * 3{1'b0}};
      busy_reg  <= {NUM_MSHRS{1'b0}};
    end else begin
      beats_reg <= beats_next;
      busy_reg  <= busy;
    end
  end

  // last cycle's beat count, to judge a release
  reg [NUM_MSHRS*3-1:0] beats_past_reg;
  reg [  NUM_MSHRS-1:0] install_past_reg;

  always @(posedge clk) begin
    beats_past_reg <= beats_reg;
    for (entry = 0; entry < NUM_MSHRS; entry = entry + 1) begin
      install_past_reg[entry] <= u_mshr.state_reg[entry] == ST_INSTALL;
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  reg ok_unique_lines;
  reg ok_filled_beats;
  reg ok_free_after_fill;
  reg ok_beats_bounded;

  always @* begin
    ok_unique_lines    = 1'b1;
    ok_filled_beats    = 1'b1;
    ok_free_after_fill = 1'b1;
    ok_beats_bounded   = 1'b1;
    for (entry = 0; entry < NUM_MSHRS; entry = entry + 1) begin
      for (other = entry + 1; other < NUM_MSHRS; other = other + 1) begin
        if (busy[entry] && busy[other] &&
            lines[entry*LINE_W+:LINE_W] == lines[other*LINE_W+:LINE_W]) begin
          ok_unique_lines = 1'b0;
        end
      end
      if (state_filled[entry] && beats_reg[entry*3+:3] != 3'd4) begin
        ok_filled_beats = 1'b0;
      end
      if (busy_reg[entry] && !busy[entry] &&
          !(install_past_reg[entry] && beats_past_reg[entry*3+:3] == 3'd4)) begin
        ok_free_after_fill = 1'b0;
      end
      if (busy[entry] && beats_reg[entry*3+:3] > 3'd4) begin
        ok_beats_bounded = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always @(posedge clk) begin
    if (checking) begin
      assert (ok_unique_lines);
      assert (ok_filled_beats);
      assert (ok_free_after_fill);
      assert (ok_beats_bounded);
    end
  end
`else
  a_unique_lines :
  assert property (@(posedge clk) disable iff (!checking) ok_unique_lines);
  a_filled_beats :
  assert property (@(posedge clk) disable iff (!checking) ok_filled_beats);
  a_free_after_fill :
  assert property (@(posedge clk) disable iff (!checking) ok_free_after_fill);
  a_beats_bounded :
  assert property (@(posedge clk) disable iff (!checking) ok_beats_bounded);
`endif

endmodule
