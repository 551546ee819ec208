// Miss status holding registers with their fill buffers and the AXI read channels.
`include "ooe_defs.vh"

module ooe_dcache_mshr #(
    parameter NUM_MSHRS = 8,
    parameter LINE_W    = `OOE_PADDR_W - `OOE_DC_OFFSET_W
) (
    input wire clk,
    input wire rst_n,

    // ALLOCATION, by a load in DC1 or by a committed store
    input  wire                 alloc_valid,
    input  wire [   LINE_W-1:0] alloc_line,
    input  wire [          1:0] alloc_chunk,
    input  wire                 alloc_store,
    input  wire [          2:0] alloc_word,
    input  wire [`OOE_XLEN-1:0] alloc_data,
    input  wire [          7:0] alloc_mask,
    output wire                 free_any,
    output wire [          3:0] free_id,

    // LOOKUP BY THE LOAD PIPE
    input  wire [LINE_W-1:0] load_line,
    output wire              load_match,
    output wire [       3:0] load_match_id,
    output wire              load_match_open,

    // LOOKUP AND MERGE BY THE STORE JOB
    input  wire [   LINE_W-1:0] store_line,
    output wire                 store_match,
    output wire [          3:0] store_match_id,
    output wire                 store_match_open,
    input  wire                 merge_valid,
    input  wire [          3:0] merge_id,
    input  wire [          2:0] merge_word,
    input  wire [`OOE_XLEN-1:0] merge_data,
    input  wire [          7:0] merge_mask,

    // INSTALL
    output wire [           NUM_MSHRS-1:0] filled,
    input  wire                            install_start,
    input  wire [                     3:0] install_id,
    output wire [              LINE_W-1:0] install_line,
    output wire [`OOE_DC_LINE_BYTES*8-1:0] install_data,
    output wire                            install_dirty,
    output wire                            install_error,
    input  wire                            release_valid,
    input  wire [                     3:0] release_id,

    // WRITEBACK HAZARD
    input wire [       `OOE_DC_WBB_DEPTH-1:0] wbb_busy,
    input wire [`OOE_DC_WBB_DEPTH*LINE_W-1:0] wbb_lines,

    // STATUS
    output wire [       NUM_MSHRS-1:0] busy,
    output wire [NUM_MSHRS*LINE_W-1:0] lines,
    output wire                        store_bytes_any,

    // AXI4 READ ADDRESS AND DATA
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [  `OOE_AXI_ID_W-1:0] m_axi_arid,
    output wire [`OOE_AXI_ADDR_W-1:0] m_axi_araddr,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    input  wire [  `OOE_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`OOE_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp
);

  localparam LINE_BITS = `OOE_DC_LINE_BYTES * 8;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_REQUEST = 3'd1;  // waiting to send its read address
  localparam [2:0] ST_READ = 3'd2;  // read address sent, beats arriving
  localparam [2:0] ST_FILLED = 3'd3;  // every beat in, waiting for the arrays
  localparam [2:0] ST_INSTALL = 3'd4;  // being written into the arrays

  reg [                   2:0] state_reg          [0:NUM_MSHRS-1];
  reg [            LINE_W-1:0] line_reg           [0:NUM_MSHRS-1];
  reg [                   1:0] chunk_reg          [0:NUM_MSHRS-1];
  reg [                   1:0] beat_reg           [0:NUM_MSHRS-1];
  reg                          error_reg          [0:NUM_MSHRS-1];
  reg [`OOE_DC_LINE_BYTES-1:0] store_mask_reg     [0:NUM_MSHRS-1];

  reg                          arvalid_reg;
  reg [                   3:0] last_request_reg;
  reg [     `OOE_AXI_ID_W-1:0] arid_reg;
  reg [   `OOE_AXI_ADDR_W-1:0] araddr_reg;
  reg                          rready_reg;

  // FREE ENTRY, MATCHES AND HAZARDS
  reg                          free_any_c;
  reg [                   3:0] free_id_c;
  reg                          load_match_c;
  reg [                   3:0] load_match_id_c;
  reg                          load_match_open_c;
  reg                          store_match_c;
  reg [                   3:0] store_match_id_c;
  reg                          store_match_open_c;
  reg                          store_bytes_any_c;
  reg                          request_any_c;
  reg [                   3:0] request_id_c;
  reg                          request_after_c;
  reg [                   3:0] request_after_id_c;
  reg [         NUM_MSHRS-1:0] busy_c;
  reg [         NUM_MSHRS-1:0] filled_c;
  reg                          hazard;


  always @(*) begin : p_lookup
    integer i;
    integer j;
    free_any_c         = 1'b0;
    free_id_c          = 4'd0;
    load_match_c       = 1'b0;
    load_match_id_c    = 4'd0;
    load_match_open_c  = 1'b0;
    store_match_c      = 1'b0;
    store_match_id_c   = 4'd0;
    store_match_open_c = 1'b0;
    store_bytes_any_c  = 1'b0;
    request_any_c      = 1'b0;
    request_id_c       = 4'd0;
    request_after_c    = 1'b0;
    request_after_id_c = 4'd0;
    busy_c             = {NUM_MSHRS{1'b0}};
    filled_c           = {NUM_MSHRS{1'b0}};
    for (i = NUM_MSHRS - 1; i >= 0; i = i - 1) begin
      busy_c[i]   = state_reg[i] != ST_IDLE;
      filled_c[i] = state_reg[i] == ST_FILLED;
      if (!busy_c[i]) begin
        free_any_c = 1'b1;
        free_id_c  = i[3:0];
      end
      if (busy_c[i] && line_reg[i] == load_line) begin
        load_match_c      = 1'b1;
        load_match_id_c   = i[3:0];
        load_match_open_c = state_reg[i] != ST_INSTALL;
      end
      if (busy_c[i] && line_reg[i] == store_line) begin
        store_match_c      = 1'b1;
        store_match_id_c   = i[3:0];
        store_match_open_c = state_reg[i] != ST_INSTALL;
      end
      if (busy_c[i] && |store_mask_reg[i]) begin
        store_bytes_any_c = 1'b1;
      end

      // A line with a writeback awaiting its response is not read yet.
      hazard = 1'b0;
      for (j = 0; j < `OOE_DC_WBB_DEPTH; j = j + 1) begin
        if (wbb_busy[j] && wbb_lines[j*LINE_W+:LINE_W] == line_reg[i]) begin
          hazard = 1'b1;
        end
      end
      if (state_reg[i] == ST_REQUEST && !hazard) begin
        request_any_c = 1'b1;
        request_id_c  = i[3:0];
        if (i[3:0] > last_request_reg) begin
          request_after_c    = 1'b1;
          request_after_id_c = i[3:0];
        end
      end
    end

    // round robin from the last read sent
    if (request_after_c) begin
      request_id_c = request_after_id_c;
    end
  end

  assign free_any         = free_any_c;
  assign free_id          = free_id_c;
  assign load_match       = load_match_c;
  assign load_match_id    = load_match_id_c;
  assign load_match_open  = load_match_open_c;
  assign store_match      = store_match_c;
  assign store_match_id   = store_match_id_c;
  assign store_match_open = store_match_open_c;
  assign store_bytes_any  = store_bytes_any_c;
  assign busy             = busy_c;
  assign filled           = filled_c;

  genvar entry;
  generate
    for (entry = 0; entry < NUM_MSHRS; entry = entry + 1) begin : g_lines
      assign lines[entry*LINE_W+:LINE_W] = line_reg[entry];
    end
  endgenerate

  // INSTALL READ PORT
  wire [NUM_MSHRS*LINE_BITS-1:0] fill_data;
  reg  [             LINE_W-1:0] install_line_c;
  reg  [          LINE_BITS-1:0] install_data_c;
  reg                            install_dirty_c;
  reg                            install_error_c;
  reg  [             LINE_W-1:0] request_line_c;
  reg  [                    1:0] request_chunk_c;

  always @(*) begin : p_install_read
    integer i;
    install_line_c  = {LINE_W{1'b0}};
    install_data_c  = {LINE_BITS{1'b0}};
    install_dirty_c = 1'b0;
    install_error_c = 1'b0;
    request_line_c  = {LINE_W{1'b0}};
    request_chunk_c = 2'd0;
    for (i = 0; i < NUM_MSHRS; i = i + 1) begin
      if (install_id == i[3:0]) begin
        install_line_c  = line_reg[i];
        install_data_c  = fill_data[i*LINE_BITS+:LINE_BITS];
        install_dirty_c = |store_mask_reg[i];
        install_error_c = error_reg[i];
      end
      if (request_id_c == i[3:0]) begin
        request_line_c  = line_reg[i];
        request_chunk_c = chunk_reg[i];
      end
    end
  end

  assign install_line  = install_line_c;
  assign install_data  = install_data_c;
  assign install_dirty = install_dirty_c;
  assign install_error = install_error_c;

  // READ ADDRESS CHANNEL
  wire ar_load = request_any_c && (!arvalid_reg || m_axi_arready);

  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid_reg      <= 1'b0;
      arid_reg         <= {`OOE_AXI_ID_W{1'b0}};
      araddr_reg       <= {`OOE_AXI_ADDR_W{1'b0}};
      last_request_reg <= 4'd0;
    end else if (ar_load) begin
      arvalid_reg      <= 1'b1;
      last_request_reg <= request_id_c;
      arid_reg         <= {{(`OOE_AXI_ID_W - 4) {1'b0}}, request_id_c};
      araddr_reg       <= {request_line_c, request_chunk_c, 4'b0000};
    end else if (m_axi_arready) begin
      arvalid_reg <= 1'b0;
    end
  end

  assign m_axi_arvalid = arvalid_reg;
  assign m_axi_arid    = arid_reg;
  assign m_axi_araddr  = araddr_reg;

  // READ DATA CHANNEL
  always @(posedge clk) begin
    if (!rst_n) begin
      rready_reg <= 1'b0;
    end else begin
      rready_reg <= 1'b1;
    end
  end

  assign m_axi_rready = rready_reg;

  wire                 beat_valid = m_axi_rvalid && rready_reg;

  // BEAT PLACEMENT
  // Beats of a wrapping burst start at the critical chunk.
  reg  [NUM_MSHRS-1:0] beat_here;
  reg  [          1:0] beat_chunk                              [0:NUM_MSHRS-1];

  always @(*) begin : p_beat_place
    integer i;
    for (i = 0; i < NUM_MSHRS; i = i + 1) begin
      beat_here[i]  = beat_valid && m_axi_rid == i[`OOE_AXI_ID_W-1:0] && state_reg[i] == ST_READ;
      beat_chunk[i] = chunk_reg[i] + beat_reg[i];
    end
  end

  // ENTRY STATE
  always @(posedge clk) begin : p_entry_state
    integer i;
    if (!rst_n) begin
      for (i = 0; i < NUM_MSHRS; i = i + 1) begin
        state_reg[i] <= ST_IDLE;
      end
    end else begin
      for (i = 0; i < NUM_MSHRS; i = i + 1) begin
        case (state_reg[i])
          ST_IDLE: begin
            if (alloc_valid && free_id_c == i[3:0]) begin
              state_reg[i] <= ST_REQUEST;
            end
          end
          ST_REQUEST: begin
            if (ar_load && request_id_c == i[3:0]) begin
              state_reg[i] <= ST_READ;
            end
          end
          ST_READ: begin
            if (beat_here[i] && beat_reg[i] == 2'd3) begin
              state_reg[i] <= ST_FILLED;
            end
          end
          ST_FILLED: begin
            if (install_start && install_id == i[3:0]) begin
              state_reg[i] <= ST_INSTALL;
            end
          end
          default: begin
            if (release_valid && release_id == i[3:0]) begin
              state_reg[i] <= ST_IDLE;
            end
          end
        endcase
      end
    end
  end

  // ENTRY CONTROL FIELDS
  always @(posedge clk) begin : p_entry_control
    integer i;
    if (!rst_n) begin
      for (i = 0; i < NUM_MSHRS; i = i + 1) begin
        beat_reg[i]       <= 2'd0;
        error_reg[i]      <= 1'b0;
        store_mask_reg[i] <= {`OOE_DC_LINE_BYTES{1'b0}};
      end
    end else begin
      for (i = 0; i < NUM_MSHRS; i = i + 1) begin
        if (alloc_valid && !busy_c[i] && free_id_c == i[3:0]) begin
          beat_reg[i]       <= 2'd0;
          error_reg[i]      <= 1'b0;
          store_mask_reg[i] <= {`OOE_DC_LINE_BYTES{1'b0}};
          if (alloc_store) begin
            store_mask_reg[i][alloc_word*8+:8] <= alloc_mask;
          end
        end else begin
          if (beat_here[i]) begin
            beat_reg[i] <= beat_reg[i] + 2'd1;
            if (m_axi_rresp != `OOE_AXI_RESP_OKAY) begin
              error_reg[i] <= 1'b1;
            end
          end
          if (merge_valid && merge_id == i[3:0]) begin
            store_mask_reg[i][merge_word*8+:8] <= store_mask_reg[i][merge_word*8+:8] | merge_mask;
          end
        end
      end
    end
  end

  // LINE ADDRESS AND CRITICAL CHUNK
  always @(posedge clk) begin : p_entry_line
    integer i;
    for (i = 0; i < NUM_MSHRS; i = i + 1) begin
      if (alloc_valid && !busy_c[i] && free_id_c == i[3:0]) begin
        line_reg[i]  <= alloc_line;
        chunk_reg[i] <= alloc_chunk;
      end
    end
  end

  // FILL BUFFERS
  // Each entry holds its line as word registers with byte enables rather than
  // as a row of one array, so synthesis sees enabled flops and no memory with
  // a write port per byte. A byte written by a committed store is never
  // overwritten by a beat, and a merge in the same cycle as a beat lands after it.
  localparam WORD_BYTES = `OOE_XLEN / 8;
  localparam LINE_WORDS = `OOE_DC_LINE_BYTES / WORD_BYTES;
  localparam BEAT_WORDS = `OOE_AXI_DATA_W / `OOE_XLEN;

  genvar word;
  generate
    for (entry = 0; entry < NUM_MSHRS; entry = entry + 1) begin : g_fill
      wire alloc_here = alloc_valid && !busy_c[entry] && free_id_c == entry;
      wire merge_here = merge_valid && merge_id == entry;

      for (word = 0; word < LINE_WORDS; word = word + 1) begin : g_word
        localparam integer WORD_CHUNK = word / BEAT_WORDS;

        wire store_word = alloc_store && alloc_word == word;
        wire beat_word = beat_here[entry] && beat_chunk[entry] == WORD_CHUNK[1:0];
        wire merge_word_here = merge_here && merge_word == word;
        wire [WORD_BYTES-1:0] stored = store_mask_reg[entry][word*WORD_BYTES+:WORD_BYTES];
        wire [`OOE_XLEN-1:0] beat_data = m_axi_rdata[(word%BEAT_WORDS)*`OOE_XLEN+:`OOE_XLEN];
        wire [WORD_BYTES-1:0] beat_write = {WORD_BYTES{beat_word}} & ~stored;
        wire [WORD_BYTES-1:0] merge_write = {WORD_BYTES{merge_word_here}} & merge_mask;
        wire [WORD_BYTES-1:0] byte_write = alloc_here ? ({WORD_BYTES{store_word}} & alloc_mask) : (beat_write | merge_write);
        reg [`OOE_XLEN-1:0] byte_data;
        reg [`OOE_XLEN-1:0] data_reg;

        // BYTE SOURCES
        always @(*) begin : p_byte_data
          integer lane;
          for (lane = 0; lane < WORD_BYTES; lane = lane + 1) begin
            if (alloc_here) begin
              byte_data[lane*8+:8] = alloc_data[lane*8+:8];
            end else if (merge_write[lane]) begin
              byte_data[lane*8+:8] = merge_data[lane*8+:8];
            end else begin
              byte_data[lane*8+:8] = beat_data[lane*8+:8];
            end
          end
        end

        // BYTE-ENABLED WORD
        always @(posedge clk) begin : p_word
          integer lane;
          for (lane = 0; lane < WORD_BYTES; lane = lane + 1) begin
            if (byte_write[lane]) begin
              data_reg[lane*8+:8] <= byte_data[lane*8+:8];
            end
          end
        end

        assign fill_data[(entry*LINE_WORDS+word)*`OOE_XLEN+:`OOE_XLEN] = data_reg;
      end
    end
  endgenerate

endmodule
