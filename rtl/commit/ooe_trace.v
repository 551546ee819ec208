// Retire trace port, registered one cycle after retirement.
`include "ooe_defs.vh"

module ooe_trace (
    input wire clk,
    input wire rst_n,

    // RETIRING SLOTS
    input wire [            `OOE_WIDTH-1:0] retire_valid,
    input wire [`OOE_WIDTH*`OOE_ROBE_W-1:0] head_entry,
    input wire [                       1:0] priv,
    input wire                              trap_valid,
    input wire                              trap_interrupt,
    input wire [          `OOE_CAUSE_W-1:0] trap_cause,
    input wire [             `OOE_XLEN-1:0] trap_tval,

    // REGISTER-FILE READS
    output wire [            `OOE_NUM_RF_TRACE-1:0] trace_rf_read_en,
    output wire [`OOE_NUM_RF_TRACE*`OOE_PREG_W-1:0] trace_rf_read_preg,
    input  wire [  `OOE_NUM_RF_TRACE*`OOE_XLEN-1:0] trace_rf_read_data,

    // LOAD AND STORE WINDOWS
    input wire [`OOE_WIDTH*`OOE_PADDR_W-1:0] lq_window_addr,
    input wire [           `OOE_WIDTH*2-1:0] lq_window_size,
    input wire [`OOE_WIDTH*`OOE_PADDR_W-1:0] sq_window_addr,
    input wire [           `OOE_WIDTH*2-1:0] sq_window_size,
    input wire [   `OOE_WIDTH*`OOE_XLEN-1:0] sq_window_data,
    input wire [             `OOE_WIDTH-1:0] sq_window_write,

    // TRACE
    output wire [             `OOE_WIDTH-1:0] m_trace_valid,
    output wire [   `OOE_WIDTH*`OOE_XLEN-1:0] m_trace_pc,
    output wire [   `OOE_WIDTH*`OOE_ILEN-1:0] m_trace_insn,
    output wire [           `OOE_WIDTH*2-1:0] m_trace_priv,
    output wire [             `OOE_WIDTH-1:0] m_trace_rd_valid,
    output wire [ `OOE_WIDTH*`OOE_AREG_W-1:0] m_trace_rd,
    output wire [   `OOE_WIDTH*`OOE_XLEN-1:0] m_trace_rd_value,
    output wire [             `OOE_WIDTH-1:0] m_trace_mem_valid,
    output wire [             `OOE_WIDTH-1:0] m_trace_mem_write,
    output wire [   `OOE_WIDTH*`OOE_XLEN-1:0] m_trace_mem_addr,
    output wire [           `OOE_WIDTH*2-1:0] m_trace_mem_size,
    output wire [   `OOE_WIDTH*`OOE_XLEN-1:0] m_trace_mem_wdata,
    output wire [             `OOE_WIDTH-1:0] m_trace_trap_valid,
    output wire [             `OOE_WIDTH-1:0] m_trace_trap_interrupt,
    output wire [`OOE_WIDTH*`OOE_CAUSE_W-1:0] m_trace_trap_cause,
    output wire [   `OOE_WIDTH*`OOE_XLEN-1:0] m_trace_trap_tval
);

  localparam XLEN = `OOE_XLEN;
  localparam ADDR_PAD = `OOE_XLEN - `OOE_PADDR_W;

  integer slot;

  // ---------------------------------------------------------------------------
  // SLOT FIELDS
  // ---------------------------------------------------------------------------
  reg [`OOE_WIDTH-1:0] slot_valid;
  reg [`OOE_WIDTH-1:0] slot_is_load;
  reg [`OOE_WIDTH-1:0] slot_is_store;
  reg [`OOE_WIDTH-1:0] slot_dst_valid;
  reg [`OOE_WIDTH-1:0] slot_rd_valid;
  reg [`OOE_WIDTH*`OOE_AREG_W-1:0] slot_rd;
  reg [`OOE_WIDTH*`OOE_PREG_W-1:0] slot_dst;
  reg [`OOE_WIDTH-1:0] read_en;

  always @(*) begin
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      slot_valid[slot] = retire_valid[slot] | ((slot == 0) & trap_valid);
      slot_is_load[slot] = retire_valid[slot] & head_entry[slot*`OOE_ROBE_W+`OOE_ROBE_IS_LOAD];
      slot_is_store[slot] = retire_valid[slot] & head_entry[slot*`OOE_ROBE_W+`OOE_ROBE_IS_STORE];
      slot_dst_valid[slot] = head_entry[slot*`OOE_ROBE_W+`OOE_ROBE_DST_VALID];
      slot_rd[slot*`OOE_AREG_W+:`OOE_AREG_W] =
          head_entry[slot*`OOE_ROBE_W+`OOE_ROBE_RD_LSB+:`OOE_AREG_W];
      slot_dst[slot*`OOE_PREG_W+:`OOE_PREG_W] =
          head_entry[slot*`OOE_ROBE_W+`OOE_ROBE_DST_LSB+:`OOE_PREG_W];
      slot_rd_valid[slot] = retire_valid[slot] & slot_dst_valid[slot] &
          (slot_rd[slot*`OOE_AREG_W+:`OOE_AREG_W] != {`OOE_AREG_W{1'b0}});
      read_en[slot] = retire_valid[slot] & slot_dst_valid[slot];
    end
  end

  assign trace_rf_read_en   = read_en;
  assign trace_rf_read_preg = slot_dst;

  // ---------------------------------------------------------------------------
  // MEMORY WINDOWS
  // ---------------------------------------------------------------------------
  // The j-th retiring load of the cycle is the j-th oldest uncommitted load,
  // and likewise for stores.
  reg [1:0] load_rank;
  reg [1:0] store_rank;
  reg [`OOE_WIDTH-1:0] mem_valid;
  reg [`OOE_WIDTH-1:0] mem_write;
  reg [`OOE_WIDTH*XLEN-1:0] mem_addr;
  reg [`OOE_WIDTH*2-1:0] mem_size;
  reg [`OOE_WIDTH*XLEN-1:0] mem_wdata;

  wire [`OOE_PADDR_W-1:0] lq_addr_of[0:`OOE_WIDTH-1];
  wire [1:0] lq_size_of[0:`OOE_WIDTH-1];
  wire [`OOE_PADDR_W-1:0] sq_addr_of[0:`OOE_WIDTH-1];
  wire [1:0] sq_size_of[0:`OOE_WIDTH-1];
  wire [XLEN-1:0] sq_data_of[0:`OOE_WIDTH-1];

  genvar window;
  generate
    for (window = 0; window < `OOE_WIDTH; window = window + 1) begin : g_window_view
      assign lq_addr_of[window] = lq_window_addr[window*`OOE_PADDR_W+:`OOE_PADDR_W];
      assign lq_size_of[window] = lq_window_size[window*2+:2];
      assign sq_addr_of[window] = sq_window_addr[window*`OOE_PADDR_W+:`OOE_PADDR_W];
      assign sq_size_of[window] = sq_window_size[window*2+:2];
      assign sq_data_of[window] = sq_window_data[window*XLEN+:XLEN];
    end
  endgenerate

  always @(*) begin
    load_rank  = 2'd0;
    store_rank = 2'd0;
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      mem_valid[slot] = 1'b0;
      mem_write[slot] = 1'b0;
      mem_addr[slot*XLEN+:XLEN] = {XLEN{1'b0}};
      mem_size[slot*2+:2] = 2'd0;
      mem_wdata[slot*XLEN+:XLEN] = {XLEN{1'b0}};
      if (slot_is_load[slot]) begin
        mem_valid[slot] = 1'b1;
        mem_addr[slot*XLEN+:XLEN] = {{ADDR_PAD{1'b0}}, lq_addr_of[load_rank]};
        mem_size[slot*2+:2] = lq_size_of[load_rank];
        load_rank = load_rank + 2'd1;
      end else if (slot_is_store[slot]) begin
        // a failed SC reports no access
        mem_valid[slot] = sq_window_write[store_rank];
        mem_write[slot] = sq_window_write[store_rank];
        mem_addr[slot*XLEN+:XLEN] = {{ADDR_PAD{1'b0}}, sq_addr_of[store_rank]};
        mem_size[slot*2+:2] = sq_size_of[store_rank];
        mem_wdata[slot*XLEN+:XLEN] = sq_data_of[store_rank];
        store_rank = store_rank + 2'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TRACE REGISTERS
  // ---------------------------------------------------------------------------
  reg [             `OOE_WIDTH-1:0] valid_reg;
  reg [        `OOE_WIDTH*XLEN-1:0] pc_reg;
  reg [   `OOE_WIDTH*`OOE_ILEN-1:0] insn_reg;
  reg [           `OOE_WIDTH*2-1:0] priv_reg;
  reg [             `OOE_WIDTH-1:0] rd_valid_reg;
  reg [ `OOE_WIDTH*`OOE_AREG_W-1:0] rd_reg;
  reg [        `OOE_WIDTH*XLEN-1:0] rd_value_reg;
  reg [             `OOE_WIDTH-1:0] mem_valid_reg;
  reg [             `OOE_WIDTH-1:0] mem_write_reg;
  reg [        `OOE_WIDTH*XLEN-1:0] mem_addr_reg;
  reg [           `OOE_WIDTH*2-1:0] mem_size_reg;
  reg [        `OOE_WIDTH*XLEN-1:0] mem_wdata_reg;
  reg [             `OOE_WIDTH-1:0] trap_valid_reg;
  reg [             `OOE_WIDTH-1:0] trap_interrupt_reg;
  reg [`OOE_WIDTH*`OOE_CAUSE_W-1:0] trap_cause_reg;
  reg [        `OOE_WIDTH*XLEN-1:0] trap_tval_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg      <= {`OOE_WIDTH{1'b0}};
      trap_valid_reg <= {`OOE_WIDTH{1'b0}};
    end else begin
      valid_reg      <= slot_valid;
      trap_valid_reg <= {{(`OOE_WIDTH - 1) {1'b0}}, trap_valid};
    end
  end

  // payload loads only for a valid slot
  genvar lane;
  generate
    for (lane = 0; lane < `OOE_WIDTH; lane = lane + 1) begin : g_payload
      wire lane_trap = (lane == 0) && trap_valid;

      always @(posedge clk) begin
        if (slot_valid[lane]) begin
          pc_reg[lane*XLEN+:XLEN] <= head_entry[lane*`OOE_ROBE_W+`OOE_ROBE_PC_LSB+:XLEN];
          insn_reg[lane*`OOE_ILEN+:`OOE_ILEN] <=
              head_entry[lane*`OOE_ROBE_W+`OOE_ROBE_INSN_LSB+:`OOE_ILEN];
          priv_reg[lane*2+:2] <= priv;
          rd_valid_reg[lane] <= slot_rd_valid[lane];
          rd_reg[lane*`OOE_AREG_W+:`OOE_AREG_W] <= slot_rd[lane*`OOE_AREG_W+:`OOE_AREG_W];
          rd_value_reg[lane*XLEN+:XLEN] <= slot_rd_valid[lane] ?
              trace_rf_read_data[lane*XLEN+:XLEN] : {XLEN{1'b0}};
          mem_valid_reg[lane] <= mem_valid[lane];
          mem_write_reg[lane] <= mem_write[lane];
          mem_addr_reg[lane*XLEN+:XLEN] <= mem_addr[lane*XLEN+:XLEN];
          mem_size_reg[lane*2+:2] <= mem_size[lane*2+:2];
          mem_wdata_reg[lane*XLEN+:XLEN] <= mem_wdata[lane*XLEN+:XLEN];
          trap_interrupt_reg[lane] <= lane_trap & trap_interrupt;
          trap_cause_reg[lane*`OOE_CAUSE_W+:`OOE_CAUSE_W] <=
              lane_trap ? trap_cause : {`OOE_CAUSE_W{1'b0}};
          trap_tval_reg[lane*XLEN+:XLEN] <= lane_trap ? trap_tval : {XLEN{1'b0}};
        end
      end
    end
  endgenerate

  assign m_trace_valid          = valid_reg;
  assign m_trace_pc             = pc_reg;
  assign m_trace_insn           = insn_reg;
  assign m_trace_priv           = priv_reg;
  assign m_trace_rd_valid       = rd_valid_reg;
  assign m_trace_rd             = rd_reg;
  assign m_trace_rd_value       = rd_value_reg;
  assign m_trace_mem_valid      = mem_valid_reg;
  assign m_trace_mem_write      = mem_write_reg;
  assign m_trace_mem_addr       = mem_addr_reg;
  assign m_trace_mem_size       = mem_size_reg;
  assign m_trace_mem_wdata      = mem_wdata_reg;
  assign m_trace_trap_valid     = trap_valid_reg;
  assign m_trace_trap_interrupt = trap_interrupt_reg;
  assign m_trace_trap_cause     = trap_cause_reg;
  assign m_trace_trap_tval      = trap_tval_reg;

endmodule
