// Non-blocking write-back L1 data cache with an AXI4 master port.
`include "ooe_defs.vh"

module ooe_dcache #(
    parameter NUM_MSHRS    = 8,
    parameter LEAD_RESERVE = 1   // MSHRs a lead fill leaves free for loads
) (
    input wire clk,
    input wire rst_n,

    // LOAD PORT, request in the address stage, response in DC2
    input  wire                        load_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the whole doubleword is returned, so the byte offset is not used
    input  wire [    `OOE_PADDR_W-1:0] load_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        load_no_fill,      // a miss retries without an MSHR
    output wire                        load_dc1_hit,
    output wire                        load_resp_valid,
    output wire [`OOE_DC_STATUS_W-1:0] load_resp_status,
    output wire [       `OOE_XLEN-1:0] load_resp_data,
    output wire [                 3:0] load_resp_mshr,

    // LEAD FILL, a line fill with no data returned
    input wire                                   lead_valid,
    input wire [`OOE_PADDR_W-1:`OOE_DC_OFFSET_W] lead_line,

    // STORE PORT, committed stores, one 64-bit word with byte mask
    input  wire                    store_valid,
    output wire                    store_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // stores arrive as a doubleword with a byte mask
    input  wire [`OOE_PADDR_W-1:0] store_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [   `OOE_XLEN-1:0] store_data,
    input  wire [             7:0] store_mask,

    // EVENTS
    output wire       fill_valid,
    output wire [3:0] fill_mshr,
    output wire       fill_error,
    output wire       mshr_free,
    output wire       starve,

    // MAINTENANCE AND STATUS
    input  wire clean_req,
    output wire clean_done,
    output wire busy,               // an MSHR, writeback, buffered store, job or clean
    output wire idle,               // not busy, and no request in DC1 or the lead register
    output wire write_error_event,
    output wire fill_error_event,

    // AXI4 MASTER
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [  `OOE_AXI_ID_W-1:0] m_axi_arid,
    output wire [`OOE_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    input  wire [  `OOE_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`OOE_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    /* verilator lint_off UNUSEDSIGNAL */
    // the beat count ends a fill, and the bound checker holds rlast to it
    input  wire                       m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [  `OOE_AXI_ID_W-1:0] m_axi_awid,
    output wire [`OOE_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    output wire [`OOE_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`OOE_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    input  wire [  `OOE_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp
);

  localparam LINE_W = `OOE_PADDR_W - `OOE_DC_OFFSET_W;
  localparam ROW_W = `OOE_DC_INDEX_W + 2;
  localparam WORD_W = `OOE_PADDR_W - 3;

  // AG STAGE, array read with the request
  wire [          ROW_W-1:0] load_row = load_addr[`OOE_DC_OFFSET_W+`OOE_DC_INDEX_W-1:4];
  wire                       load_bank = load_addr[3];
  wire [`OOE_DC_INDEX_W-1:0] load_set = load_addr[`OOE_DC_OFFSET_W+:`OOE_DC_INDEX_W];

  // LEAD FILL REQUEST
  // The newest request replaces an unsent one. It reads the load copy of the
  // tags in a cycle with no load and no tag write, and uses no data array cycle.
  wire                       tag_ram_write;
  reg                        lead_pending_reg;
  reg  [         LINE_W-1:0] lead_line_reg;
  wire                       lead_go = lead_pending_reg && !load_valid && !tag_ram_write;

  always @(posedge clk) begin
    if (!rst_n) begin
      lead_pending_reg <= 1'b0;
    end else if (lead_valid || lead_go) begin
      lead_pending_reg <= lead_valid;
    end
  end

  always @(posedge clk) begin
    if (lead_valid) begin
      lead_line_reg <= lead_line;
    end
  end

  wire [`OOE_DC_INDEX_W-1:0] lead_set = lead_line_reg[`OOE_DC_INDEX_W-1:0];
  wire [`OOE_DC_INDEX_W-1:0] tag_read_set = load_valid ? load_set : lead_set;

  // DC1 STAGE
  reg                        dc1_valid_reg;
  reg                        dc1_lead_reg;
  reg  [   `OOE_PADDR_W-1:3] dc1_addr_reg;
  reg                        dc1_no_fill_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dc1_valid_reg <= 1'b0;
      dc1_lead_reg  <= 1'b0;
    end else begin
      dc1_valid_reg <= load_valid;
      dc1_lead_reg  <= lead_go;
    end
  end

  always @(posedge clk) begin
    if (load_valid) begin
      dc1_addr_reg    <= load_addr[`OOE_PADDR_W-1:3];
      dc1_no_fill_reg <= load_no_fill;
    end else if (lead_go) begin
      dc1_addr_reg    <= {lead_line_reg, {(`OOE_DC_OFFSET_W - 3) {1'b0}}};
      dc1_no_fill_reg <= 1'b1;
    end
  end

  wire [`OOE_DC_INDEX_W-1:0] dc1_set = dc1_addr_reg[`OOE_DC_OFFSET_W+:`OOE_DC_INDEX_W];
  wire [`OOE_DC_TAG_W-1:0] dc1_tag = dc1_addr_reg[`OOE_PADDR_W-1-:`OOE_DC_TAG_W];
  wire [LINE_W-1:0] dc1_line = dc1_addr_reg[`OOE_PADDR_W-1:`OOE_DC_OFFSET_W];
  wire [WORD_W-1:0] dc1_word = dc1_addr_reg[`OOE_PADDR_W-1:3];
  wire dc1_bank = dc1_addr_reg[3];

  wire [`OOE_DC_WAYS*`OOE_DC_TAG_W-1:0] load_tags;
  wire [`OOE_DC_WAYS-1:0] load_tag_valid;
  wire [`OOE_DC_WAYS*2*`OOE_XLEN-1:0] array_read_data;

  // TAG COMPARE AND WAY SELECT
  reg [`OOE_DC_WAYS-1:0] dc1_hit_ways;
  reg [2:0] dc1_hit_way;
  reg [`OOE_XLEN-1:0] dc1_hit_data;
  integer way;

  always @(*) begin
    dc1_hit_ways = {`OOE_DC_WAYS{1'b0}};
    dc1_hit_way  = 3'd0;
    dc1_hit_data = {`OOE_XLEN{1'b0}};
    for (way = 0; way < `OOE_DC_WAYS; way = way + 1) begin
      dc1_hit_ways[way] = load_tag_valid[way] &&
          load_tags[way*`OOE_DC_TAG_W+:`OOE_DC_TAG_W] == dc1_tag;
      if (dc1_hit_ways[way]) begin
        dc1_hit_way  = dc1_hit_way | way[2:0];
        dc1_hit_data = dc1_hit_data | array_read_data[(way*2+dc1_bank)*`OOE_XLEN+:`OOE_XLEN];
      end
    end
  end

  // HAZARDS
  wire                                   pending_store_valid;
  wire    [                  WORD_W-1:0] pending_store_word;
  wire    [       `OOE_DC_WBB_DEPTH-1:0] wbb_busy;
  wire    [`OOE_DC_WBB_DEPTH*LINE_W-1:0] wbb_lines;
  wire                                   mshr_load_match;
  wire    [                         3:0] mshr_load_match_id;
  wire                                   mshr_load_match_open;
  wire                                   mshr_free_any;
  wire    [                         3:0] mshr_free_id;

  reg                                    dc1_wbb_match;
  integer                                entry;

  always @(*) begin
    dc1_wbb_match = 1'b0;
    for (entry = 0; entry < `OOE_DC_WBB_DEPTH; entry = entry + 1) begin
      if (wbb_busy[entry] && wbb_lines[entry*LINE_W+:LINE_W] == dc1_line) begin
        dc1_wbb_match = 1'b1;
      end
    end
  end

  wire dc1_store_conflict = pending_store_valid && pending_store_word == dc1_word;
  wire dc1_hit = |dc1_hit_ways;

  // LOAD OUTCOME
  reg [`OOE_DC_STATUS_W-1:0] dc1_status;
  reg [3:0] dc1_mshr;
  reg dc1_alloc;

  always @(*) begin
    dc1_status = `OOE_DC_RETRY;
    dc1_mshr   = mshr_free_id;
    dc1_alloc  = 1'b0;
    if (dc1_hit) begin
      dc1_status = dc1_store_conflict ? `OOE_DC_RETRY : `OOE_DC_HIT;
    end else if (dc1_store_conflict || dc1_wbb_match) begin
      dc1_status = `OOE_DC_RETRY;
    end else if (mshr_load_match) begin
      dc1_status = mshr_load_match_open ? `OOE_DC_MISS : `OOE_DC_RETRY;
      dc1_mshr   = mshr_load_match_id;
    end else if (dc1_no_fill_reg) begin
      dc1_status = `OOE_DC_RETRY;
    end else if (mshr_free_any) begin
      dc1_status = `OOE_DC_MISS;
      dc1_alloc  = dc1_valid_reg;
    end else begin
      dc1_status = `OOE_DC_FULL;
    end
  end

  assign load_dc1_hit = dc1_valid_reg && dc1_hit && !dc1_store_conflict;

  // DC2 STAGE
  reg                        dc2_valid_reg;
  reg [`OOE_DC_STATUS_W-1:0] dc2_status_reg;
  reg [                 3:0] dc2_mshr_reg;
  reg [       `OOE_XLEN-1:0] dc2_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dc2_valid_reg <= 1'b0;
    end else begin
      dc2_valid_reg <= dc1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (dc1_valid_reg) begin
      dc2_status_reg <= dc1_status;
      dc2_mshr_reg   <= dc1_mshr;
      dc2_data_reg   <= dc1_hit_data;
    end
  end

  assign load_resp_valid  = dc2_valid_reg;
  assign load_resp_status = dc2_status_reg;
  assign load_resp_data   = dc2_data_reg;
  assign load_resp_mshr   = dc2_mshr_reg;

  // A lead allocates only on a line that is nowhere in the cache and only
  // while more than LEAD_RESERVE MSHRs are idle.
  wire    [NUM_MSHRS-1:0] mshr_busy;
  wire                    lead_room;
  wire                    lead_alloc;
  reg     [          4:0] mshr_idle_count;
  integer                 mshr_index;

  always @(*) begin
    mshr_idle_count = 5'd0;
    for (mshr_index = 0; mshr_index < NUM_MSHRS; mshr_index = mshr_index + 1) begin
      mshr_idle_count = mshr_idle_count + {4'd0, !mshr_busy[mshr_index]};
    end
  end

  assign lead_room = mshr_idle_count > LEAD_RESERVE;
  assign lead_alloc = dc1_lead_reg && !dc1_hit && !dc1_store_conflict && !dc1_wbb_match &&
      !mshr_load_match && lead_room;

  // TAGS
  wire [           `OOE_DC_INDEX_W-1:0] job_set;
  wire [           `OOE_DC_INDEX_W-1:0] job_read_set;
  wire [`OOE_DC_WAYS*`OOE_DC_TAG_W-1:0] job_tags;
  wire                                  job_tags_ready;
  wire [              `OOE_DC_WAYS-1:0] job_valid;
  wire [              `OOE_DC_WAYS-1:0] job_dirty;
  wire                                  tag_write_enable;
  wire [           `OOE_DC_INDEX_W-1:0] tag_write_set;
  wire [                           2:0] tag_write_way;
  wire                                  tag_write_tag_enable;
  wire [             `OOE_DC_TAG_W-1:0] tag_write_tag;
  wire                                  tag_write_valid;
  wire                                  tag_write_dirty;

  assign tag_ram_write = tag_write_enable && tag_write_tag_enable;

  ooe_dcache_tags u_tags (
      .clk             (clk),
      .rst_n           (rst_n),
      .load_read       (load_valid || lead_go),
      .load_read_set   (tag_read_set),
      .load_set        (dc1_set),
      .load_tags       (load_tags),
      .load_valid      (load_tag_valid),
      .job_read_set    (job_read_set),
      .job_set         (job_set),
      .job_tags        (job_tags),
      .job_tags_ready  (job_tags_ready),
      .job_valid       (job_valid),
      .job_dirty       (job_dirty),
      .write_enable    (tag_write_enable),
      .write_set       (tag_write_set),
      .write_way       (tag_write_way),
      .write_tag_enable(tag_write_tag_enable),
      .write_tag       (tag_write_tag),
      .write_valid     (tag_write_valid),
      .write_dirty     (tag_write_dirty)
  );

  // PLRU
  wire [                2:0] victim_way;
  wire                       touch_valid;
  wire [`OOE_DC_INDEX_W-1:0] touch_set;
  wire [                2:0] touch_way;

  ooe_dcache_plru u_plru (
      .clk            (clk),
      .rst_n          (rst_n),
      .victim_set     (job_set),
      .victim_way     (victim_way),
      .hit_touch_valid(load_dc1_hit),
      .hit_touch_set  (dc1_set),
      .hit_touch_way  (dc1_hit_way),
      .job_touch_valid(touch_valid),
      .job_touch_set  (touch_set),
      .job_touch_way  (touch_way)
  );

  // DATA ARRAY
  wire                   array_access;
  wire                   array_write;
  wire [            2:0] array_way;
  wire [            1:0] array_bank_enable;
  wire [      ROW_W-1:0] array_row;
  wire [2*`OOE_XLEN-1:0] array_write_data;

  ooe_dcache_data #(
      .ROW_W(ROW_W)
  ) u_data (
      .clk            (clk),
      .load_read      (load_valid),
      .load_row       (load_row),
      .load_bank      (load_bank),
      .job_access     (array_access),
      .job_write      (array_write),
      .job_way        (array_way),
      .job_bank_enable(array_bank_enable),
      .job_row        (array_row),
      .job_write_data (array_write_data),
      .read_data      (array_read_data)
  );

  // MSHRS
  wire [           NUM_MSHRS-1:0] mshr_filled;
  wire                            mshr_store_bytes_any;
  wire [              LINE_W-1:0] mshr_store_line;
  wire                            mshr_store_match;
  wire [                     3:0] mshr_store_match_id;
  wire                            mshr_store_match_open;
  wire                            mshr_merge_valid;
  wire                            mshr_store_alloc;
  wire [                     2:0] mshr_store_word;
  wire [           `OOE_XLEN-1:0] mshr_store_data;
  wire [                     7:0] mshr_store_mask;
  wire                            mshr_install_start;
  wire [                     3:0] mshr_install_id;
  wire [              LINE_W-1:0] mshr_install_line;
  wire [`OOE_DC_LINE_BYTES*8-1:0] mshr_install_data;
  wire                            mshr_install_dirty;
  wire                            mshr_install_error;
  wire                            mshr_release_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // read only by the bound checker
  wire [    NUM_MSHRS*LINE_W-1:0] mshr_lines;
  /* verilator lint_on UNUSEDSIGNAL */

  // The store job allocates only in a cycle without a load in DC1, so the
  // two requests never meet.
  wire                            mshr_alloc_valid = dc1_alloc || lead_alloc || mshr_store_alloc;

  ooe_dcache_mshr #(
      .NUM_MSHRS(NUM_MSHRS),
      .LINE_W   (LINE_W)
  ) u_mshr (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (mshr_alloc_valid),
      .alloc_line      (mshr_store_alloc ? mshr_store_line : dc1_line),
      .alloc_chunk     (mshr_store_alloc ? mshr_store_word[2:1] : dc1_addr_reg[5:4]),
      .alloc_store     (mshr_store_alloc),
      .alloc_word      (mshr_store_word),
      .alloc_data      (mshr_store_data),
      .alloc_mask      (mshr_store_mask),
      .free_any        (mshr_free_any),
      .free_id         (mshr_free_id),
      .load_line       (dc1_line),
      .load_match      (mshr_load_match),
      .load_match_id   (mshr_load_match_id),
      .load_match_open (mshr_load_match_open),
      .store_line      (mshr_store_line),
      .store_match     (mshr_store_match),
      .store_match_id  (mshr_store_match_id),
      .store_match_open(mshr_store_match_open),
      .merge_valid     (mshr_merge_valid),
      .merge_id        (mshr_store_match_id),
      .merge_word      (mshr_store_word),
      .merge_data      (mshr_store_data),
      .merge_mask      (mshr_store_mask),
      .filled          (mshr_filled),
      .install_start   (mshr_install_start),
      .install_id      (mshr_install_id),
      .install_line    (mshr_install_line),
      .install_data    (mshr_install_data),
      .install_dirty   (mshr_install_dirty),
      .install_error   (mshr_install_error),
      .release_valid   (mshr_release_valid),
      .release_id      (mshr_install_id),
      .wbb_busy        (wbb_busy),
      .wbb_lines       (wbb_lines),
      .busy            (mshr_busy),
      .lines           (mshr_lines),
      .store_bytes_any (mshr_store_bytes_any),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp)
  );

  assign m_axi_arlen   = 8'd3;
  assign m_axi_arsize  = 3'd4;
  assign m_axi_arburst = `OOE_AXI_BURST_WRAP;
  assign mshr_free     = mshr_free_any;

  // WRITEBACK BUFFER
  wire                       wbb_free_any;
  wire [                1:0] wbb_free_id;
  wire                       wbb_alloc_valid;
  wire [         LINE_W-1:0] wbb_alloc_line;
  wire                       wbb_capture_valid;
  wire [                1:0] wbb_capture_id;
  wire [                1:0] wbb_capture_chunk;
  wire [`OOE_AXI_DATA_W-1:0] wbb_capture_data;
  wire                       wbb_capture_last;

  ooe_dcache_writeback #(
      .LINE_W(LINE_W)
  ) u_writeback (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid      (wbb_alloc_valid),
      .alloc_line       (wbb_alloc_line),
      .free_any         (wbb_free_any),
      .free_id          (wbb_free_id),
      .capture_valid    (wbb_capture_valid),
      .capture_id       (wbb_capture_id),
      .capture_chunk    (wbb_capture_chunk),
      .capture_data     (wbb_capture_data),
      .capture_last     (wbb_capture_last),
      .busy             (wbb_busy),
      .lines            (wbb_lines),
      .write_error_event(write_error_event),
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
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp)
  );

  assign m_axi_awlen   = 8'd3;
  assign m_axi_awsize  = 3'd4;
  assign m_axi_awburst = `OOE_AXI_BURST_INCR;
  assign m_axi_wstrb   = {`OOE_AXI_STRB_W{1'b1}};

  // JOB SEQUENCER
  wire clean_active;
  wire job_idle;

  ooe_dcache_ctrl #(
      .NUM_MSHRS(NUM_MSHRS),
      .LINE_W   (LINE_W),
      .ROW_W    (ROW_W)
  ) u_ctrl (
      .clk                  (clk),
      .rst_n                (rst_n),
      .array_busy           (load_valid),
      .dc1_busy             (dc1_valid_reg || dc1_lead_reg),
      .store_valid          (store_valid),
      .store_ready          (store_ready),
      .store_addr           (store_addr[`OOE_PADDR_W-1:3]),
      .store_data           (store_data),
      .store_mask           (store_mask),
      .pending_store_valid  (pending_store_valid),
      .pending_store_word   (pending_store_word),
      .job_set              (job_set),
      .job_read_set         (job_read_set),
      .job_tags             (job_tags),
      .job_tags_ready       (job_tags_ready),
      .job_valid            (job_valid),
      .job_dirty            (job_dirty),
      .tag_write_enable     (tag_write_enable),
      .tag_write_set        (tag_write_set),
      .tag_write_way        (tag_write_way),
      .tag_write_tag_enable (tag_write_tag_enable),
      .tag_write_tag        (tag_write_tag),
      .tag_write_valid      (tag_write_valid),
      .tag_write_dirty      (tag_write_dirty),
      .victim_way           (victim_way),
      .touch_valid          (touch_valid),
      .touch_set            (touch_set),
      .touch_way            (touch_way),
      .array_access         (array_access),
      .array_write          (array_write),
      .array_way            (array_way),
      .array_bank_enable    (array_bank_enable),
      .array_row            (array_row),
      .array_write_data     (array_write_data),
      .array_read_data      (array_read_data),
      .mshr_filled          (mshr_filled),
      .mshr_free_any        (mshr_free_any),
      .mshr_store_bytes_any (mshr_store_bytes_any),
      .mshr_store_line      (mshr_store_line),
      .mshr_store_match     (mshr_store_match),
      .mshr_store_match_open(mshr_store_match_open),
      .mshr_merge_valid     (mshr_merge_valid),
      .mshr_alloc_valid     (mshr_store_alloc),
      .mshr_store_word      (mshr_store_word),
      .mshr_store_data      (mshr_store_data),
      .mshr_store_mask      (mshr_store_mask),
      .mshr_install_start   (mshr_install_start),
      .mshr_install_id      (mshr_install_id),
      .mshr_install_line    (mshr_install_line),
      .mshr_install_data    (mshr_install_data),
      .mshr_install_dirty   (mshr_install_dirty),
      .mshr_install_error   (mshr_install_error),
      .mshr_release_valid   (mshr_release_valid),
      .wbb_free_any         (wbb_free_any),
      .wbb_free_id          (wbb_free_id),
      .wbb_busy             (wbb_busy),
      .wbb_lines            (wbb_lines),
      .wbb_alloc_valid      (wbb_alloc_valid),
      .wbb_alloc_line       (wbb_alloc_line),
      .wbb_capture_valid    (wbb_capture_valid),
      .wbb_capture_id       (wbb_capture_id),
      .wbb_capture_chunk    (wbb_capture_chunk),
      .wbb_capture_data     (wbb_capture_data),
      .wbb_capture_last     (wbb_capture_last),
      .fill_valid           (fill_valid),
      .fill_mshr            (fill_mshr),
      .fill_error           (fill_error),
      .fill_error_event     (fill_error_event),
      .starve               (starve),
      .clean_req            (clean_req),
      .clean_done           (clean_done),
      .clean_active         (clean_active),
      .job_idle             (job_idle)
  );

  // STATUS
  // A request in DC1 can allocate an MSHR at the coming edge, and a held lead
  // fill can do so two edges later, so neither leaves the cache idle. Both
  // terms come from flops to keep the sleep and WFI decisions short.
  assign busy = (|mshr_busy) || (|wbb_busy) || pending_store_valid || !job_idle || clean_active;
  assign idle = !busy && !dc1_valid_reg && !dc1_lead_reg && !lead_pending_reg;

endmodule
