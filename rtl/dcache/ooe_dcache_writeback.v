// Writeback buffer of dirty victims and the AXI write channels.
`include "ooe_defs.vh"

module ooe_dcache_writeback #(
    parameter LINE_W = `OOE_PADDR_W - `OOE_DC_OFFSET_W
) (
    input wire clk,
    input wire rst_n,

    // ALLOCATION AND LINE CAPTURE
    input  wire                       alloc_valid,
    input  wire [         LINE_W-1:0] alloc_line,
    output wire                       free_any,
    output wire [                1:0] free_id,
    input  wire                       capture_valid,
    input  wire [                1:0] capture_id,
    input  wire [                1:0] capture_chunk,
    input  wire [`OOE_AXI_DATA_W-1:0] capture_data,
    input  wire                       capture_last,

    // STATUS
    output wire [       `OOE_DC_WBB_DEPTH-1:0] busy,
    output wire [`OOE_DC_WBB_DEPTH*LINE_W-1:0] lines,
    output wire                                write_error_event,

    // AXI4 WRITE CHANNELS
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [  `OOE_AXI_ID_W-1:0] m_axi_awid,
    output wire [`OOE_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    output wire [`OOE_AXI_DATA_W-1:0] m_axi_wdata,
    output wire                       m_axi_wlast,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    input  wire [  `OOE_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp
);

  localparam DEPTH = `OOE_DC_WBB_DEPTH;
  localparam LINE_BITS = `OOE_DC_LINE_BYTES * 8;
  localparam BEATS = LINE_BITS / `OOE_AXI_DATA_W;

  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_CAPTURE = 2'd1;  // victim being read from the arrays
  localparam [1:0] ST_SEND = 2'd2;  // waiting for its turn on the write channels
  localparam [1:0] ST_RESPONSE = 2'd3;  // burst sent, waiting for the write response

  reg [                1:0] state_reg       [0:DEPTH-1];
  reg [         LINE_W-1:0] line_reg        [0:DEPTH-1];

  // burst in progress
  reg                       active_reg;
  reg [                1:0] active_id_reg;
  reg                       aw_done_reg;
  reg [                1:0] w_beat_reg;
  reg                       w_done_reg;

  reg                       awvalid_reg;
  reg [`OOE_AXI_ADDR_W-1:0] awaddr_reg;
  reg                       wvalid_reg;
  reg [`OOE_AXI_DATA_W-1:0] wdata_reg;
  reg                       wlast_reg;
  reg                       bready_reg;
  reg                       write_error_reg;

  // FREE ENTRY AND NEXT BURST
  reg                       free_any_c;
  reg [                1:0] free_id_c;
  reg                       send_any_c;
  reg [                1:0] send_id_c;
  reg                       send_after_c;
  reg [                1:0] send_after_id_c;
  reg [          DEPTH-1:0] busy_c;


  always @(*) begin : p_lookup
    integer i;
    free_any_c      = 1'b0;
    free_id_c       = 2'd0;
    send_any_c      = 1'b0;
    send_id_c       = 2'd0;
    send_after_c    = 1'b0;
    send_after_id_c = 2'd0;
    busy_c          = {DEPTH{1'b0}};
    for (i = DEPTH - 1; i >= 0; i = i - 1) begin
      busy_c[i] = state_reg[i] != ST_FREE;
      if (!busy_c[i]) begin
        free_any_c = 1'b1;
        free_id_c  = i[1:0];
      end
      if (state_reg[i] == ST_SEND) begin
        send_any_c = 1'b1;
        send_id_c  = i[1:0];
        if (i[1:0] > active_id_reg) begin
          send_after_c    = 1'b1;
          send_after_id_c = i[1:0];
        end
      end
    end

    // round robin from the last burst
    if (send_after_c) begin
      send_id_c = send_after_id_c;
    end
  end

  assign free_any = free_any_c;
  assign free_id  = free_id_c;
  assign busy     = busy_c;

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_lines
      assign lines[entry*LINE_W+:LINE_W] = line_reg[entry];
    end
  endgenerate

  // BURST SEQUENCING
  // One burst at a time on AW and W keeps the write data in address order.
  wire start_burst = !active_reg && send_any_c;
  wire aw_fire = awvalid_reg && m_axi_awready;
  wire w_fire = wvalid_reg && m_axi_wready;
  wire aw_finished = aw_done_reg || aw_fire;
  wire w_finished = w_done_reg || (w_fire && wlast_reg);
  wire burst_end = active_reg && aw_finished && w_finished;
  wire b_fire = m_axi_bvalid && bready_reg;

  // next beat to present, or none
  wire w_load = active_reg && !w_done_reg && !(wvalid_reg && wlast_reg) && (!wvalid_reg || w_fire);
  wire [DEPTH*LINE_BITS-1:0] buffer_data;
  wire [LINE_BITS-1:0] active_data = buffer_data[active_id_reg*LINE_BITS+:LINE_BITS];

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg    <= 1'b0;
      active_id_reg <= 2'd0;
      aw_done_reg   <= 1'b0;
      w_done_reg    <= 1'b0;
      w_beat_reg    <= 2'd0;
      awvalid_reg   <= 1'b0;
      awaddr_reg    <= {`OOE_AXI_ADDR_W{1'b0}};
      wvalid_reg    <= 1'b0;
      wdata_reg     <= {`OOE_AXI_DATA_W{1'b0}};
      wlast_reg     <= 1'b0;
    end else begin
      if (start_burst) begin
        active_reg    <= 1'b1;
        active_id_reg <= send_id_c;
        aw_done_reg   <= 1'b0;
        w_done_reg    <= 1'b0;
        w_beat_reg    <= 2'd0;
        awvalid_reg   <= 1'b1;
        awaddr_reg    <= {line_reg[send_id_c], {`OOE_DC_OFFSET_W{1'b0}}};
      end else begin
        if (aw_fire) begin
          awvalid_reg <= 1'b0;
          aw_done_reg <= 1'b1;
        end
        if (w_fire && wlast_reg) begin
          w_done_reg <= 1'b1;
        end
        if (burst_end) begin
          active_reg <= 1'b0;
        end
      end

      if (w_load) begin
        wvalid_reg <= 1'b1;
        wdata_reg  <= active_data[w_beat_reg*`OOE_AXI_DATA_W+:`OOE_AXI_DATA_W];
        wlast_reg  <= w_beat_reg == 2'd3;
        w_beat_reg <= w_beat_reg + 2'd1;
      end else if (w_fire) begin
        wvalid_reg <= 1'b0;
        wlast_reg  <= 1'b0;
      end
    end
  end

  assign m_axi_awvalid = awvalid_reg;
  assign m_axi_awid    = {{(`OOE_AXI_ID_W - 2) {1'b0}}, active_id_reg};
  assign m_axi_awaddr  = awaddr_reg;
  assign m_axi_wvalid  = wvalid_reg;
  assign m_axi_wdata   = wdata_reg;
  assign m_axi_wlast   = wlast_reg;

  // WRITE RESPONSE
  always @(posedge clk) begin
    if (!rst_n) begin
      bready_reg      <= 1'b0;
      write_error_reg <= 1'b0;
    end else begin
      bready_reg      <= 1'b1;
      write_error_reg <= b_fire && m_axi_bresp != `OOE_AXI_RESP_OKAY;
    end
  end

  assign m_axi_bready      = bready_reg;
  assign write_error_event = write_error_reg;

  // ENTRY STATE
  always @(posedge clk) begin : p_entry_state
    integer i;
    if (!rst_n) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        state_reg[i] <= ST_FREE;
      end
    end else begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        case (state_reg[i])
          ST_FREE: begin
            if (alloc_valid && free_id_c == i[1:0]) begin
              state_reg[i] <= ST_CAPTURE;
            end
          end
          ST_CAPTURE: begin
            if (capture_valid && capture_last && capture_id == i[1:0]) begin
              state_reg[i] <= ST_SEND;
            end
          end
          ST_SEND: begin
            if (start_burst && send_id_c == i[1:0]) begin
              state_reg[i] <= ST_RESPONSE;
            end
          end
          default: begin
            // The response can only come after the whole burst has been sent.
            if (b_fire && m_axi_bid == i[`OOE_AXI_ID_W-1:0] && !(active_reg && active_id_reg == i[1:0])) begin
              state_reg[i] <= ST_FREE;
            end
          end
        endcase
      end
    end
  end

  // ENTRY LINE ADDRESS
  always @(posedge clk) begin : p_entry_line
    integer i;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (alloc_valid && !busy_c[i] && free_id_c == i[1:0]) begin
        line_reg[i] <= alloc_line;
      end
    end
  end

  // LINE BUFFERS
  // One register per entry and beat, each with its own enable, so the victim
  // data never reaches synthesis as a memory.
  genvar beat;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_buffer
      for (beat = 0; beat < BEATS; beat = beat + 1) begin : g_beat
        wire capture_here = capture_valid && capture_id == entry && capture_chunk == beat;
        reg [`OOE_AXI_DATA_W-1:0] data_reg;

        always @(posedge clk) begin
          if (capture_here) begin
            data_reg <= capture_data;
          end
        end

        assign buffer_data[(entry*BEATS+beat)*`OOE_AXI_DATA_W+:`OOE_AXI_DATA_W] = data_reg;
      end
    end
  endgenerate

endmodule
