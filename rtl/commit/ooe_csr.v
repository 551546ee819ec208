// Machine-mode CSR file, privilege, counters and interrupt selection.
`include "ooe_defs.vh"

module ooe_csr (
    input wire clk,
    input wire rst_n,

    // CSR ACCESS from ALU0
    input  wire                       csr_req_valid,
    input  wire [`OOE_CSR_ADDR_W-1:0] csr_req_addr,
    // only the operation bits of funct3 matter once the operand is formed
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `OOE_FUNC_W-1:0] csr_req_func,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [      `OOE_XLEN-1:0] csr_req_wdata,
    input  wire                       csr_req_write,
    output wire [      `OOE_XLEN-1:0] csr_resp_rdata,
    output wire                       csr_resp_illegal,

    // RETIRE EVENTS
    input wire [             2:0] retire_count,
    input wire                    trap_valid,
    input wire                    trap_interrupt,
    input wire [`OOE_CAUSE_W-1:0] trap_cause,
    input wire [   `OOE_XLEN-1:0] trap_tval,
    // ops are 4-byte aligned, so mepc drops the low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   `OOE_XLEN-1:0] trap_pc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                    mret_valid,

    // PLATFORM
    input wire                 irq_external,
    input wire                 irq_timer,
    input wire                 irq_software,
    input wire [`OOE_XLEN-1:0] mtime,
    input wire                 write_error_event,
    input wire                 fill_error_event,

    // COUNTER EVENTS, counts of this cycle
    input wire [2:0] event_issue_count,         // issued ports, the selects of the cycle before
    input wire [7:0] event_reissue_count,
    input wire [5:0] event_misspeculate_count,
    input wire [2:0] event_hit_spec_count,
    input wire [2:0] event_predicted_count,
    input wire [1:0] event_predict_pass_count,
    input wire       event_order_flush,
    input wire [1:0] event_throttle_level,
    input wire       event_miss_stall,

    // STATE TO RETIRE
    output wire [             1:0] priv,
    output wire [   `OOE_XLEN-1:0] trap_base,
    output wire [   `OOE_XLEN-1:0] irq_vector,
    output wire [   `OOE_XLEN-1:0] mepc,
    output wire                    irq_pending,
    output wire [`OOE_CAUSE_W-1:0] irq_cause,
    output wire                    wake_pending,
    output wire [            16:0] wake_mask,
    output wire                    bus_error_pending,
    output wire [             7:0] spec_ctl
);

  localparam XLEN = `OOE_XLEN;
  localparam [XLEN-1:0] MISA_VALUE = {2'b10, 36'd0, 26'h0101101};
  localparam [1:0] UXL_64 = 2'b10;
  localparam [5:0] BIT_MSI = {1'b0, `OOE_IRQ_MSI};
  localparam [5:0] BIT_MTI = {1'b0, `OOE_IRQ_MTI};
  localparam [5:0] BIT_MEI = {1'b0, `OOE_IRQ_MEI};
  localparam [5:0] BIT_LOCAL = {1'b0, `OOE_IRQ_BUS_ERROR};

  // mhpmcounter3 and up, and mhpmevent3 and up
  localparam NUM_HPM = 9;
  localparam HPM_FIRST = 3;
  localparam [4:0] HPM_FIRST_OFFSET = 5'd3;
  localparam [4:0] HPM_BUILT_COUNT = 5'd9;
  localparam INCREMENT_W = 8;
  localparam [6:0] HPM_COUNTER_PAGE = 7'b1011_000;  // 0xB00 to 0xB1F
  localparam [6:0] HPM_EVENT_PAGE = 7'b0011_001;  // 0x320 to 0x33F

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  reg                    priv_m_reg;  // 1 machine, 0 user
  reg                    mstatus_mie_reg;
  reg                    mstatus_mpie_reg;
  reg                    mstatus_mpp_m_reg;  // MPP is 3 when set, else 0
  reg                    mstatus_mprv_reg;
  reg                    mstatus_tw_reg;
  reg                    mie_msie_reg;
  reg                    mie_mtie_reg;
  reg                    mie_meie_reg;
  reg                    mie_local_reg;  // bit 16
  reg [        XLEN-1:2] mtvec_base_reg;
  reg                    mtvec_mode_reg;
  reg [             2:0] mcounteren_reg;
  reg                    inhibit_cy_reg;
  reg                    inhibit_ir_reg;
  reg [        XLEN-1:0] mscratch_reg;
  reg [        XLEN-1:2] mepc_reg;
  reg                    mcause_int_reg;
  reg [`OOE_CAUSE_W-1:0] mcause_code_reg;
  reg [        XLEN-1:0] mtval_reg;
  reg [        XLEN-1:0] mcycle_reg;
  reg [        XLEN-1:0] minstret_reg;
  reg                    minstret_written_reg;
  reg                    spec_no_addr_reg;
  reg                    spec_no_hit_reg;
  reg [             3:0] spec_reserve_reg;
  reg [             1:0] mooestatus_reg;
  reg                    irq_pending_reg;
  reg [`OOE_CAUSE_W-1:0] irq_cause_reg;
  reg [     NUM_HPM-1:0] inhibit_hpm_reg;

  // ---------------------------------------------------------------------------
  // INTERRUPT VECTORS
  // ---------------------------------------------------------------------------
  reg [            16:0] mip_value;
  reg [            16:0] mie_value;

  always @(*) begin
    mip_value                     = 17'd0;
    mip_value[`OOE_IRQ_MSI]       = irq_software;
    mip_value[`OOE_IRQ_MTI]       = irq_timer;
    mip_value[`OOE_IRQ_MEI]       = irq_external;
    mip_value[`OOE_IRQ_BUS_ERROR] = |mooestatus_reg;
    mie_value                     = 17'd0;
    mie_value[`OOE_IRQ_MSI]       = mie_msie_reg;
    mie_value[`OOE_IRQ_MTI]       = mie_mtie_reg;
    mie_value[`OOE_IRQ_MEI]       = mie_meie_reg;
    mie_value[`OOE_IRQ_BUS_ERROR] = mie_local_reg;
  end

  wire [16:0] irq_enabled = mip_value & mie_value;
  wire irq_global = ~priv_m_reg | mstatus_mie_reg;

  // priority MEI, MSI, MTI, local 16
  reg [`OOE_CAUSE_W-1:0] irq_cause_next;

  always @(*) begin
    if (irq_enabled[`OOE_IRQ_MEI]) begin
      irq_cause_next = `OOE_IRQ_MEI;
    end else if (irq_enabled[`OOE_IRQ_MSI]) begin
      irq_cause_next = `OOE_IRQ_MSI;
    end else if (irq_enabled[`OOE_IRQ_MTI]) begin
      irq_cause_next = `OOE_IRQ_MTI;
    end else begin
      irq_cause_next = `OOE_IRQ_BUS_ERROR;
    end
  end

  // ---------------------------------------------------------------------------
  // READ AND ACCESS CHECK
  // ---------------------------------------------------------------------------
  reg [XLEN-1:0] read_value;
  reg csr_exists;
  reg counter_blocked;
  wire privilege_low = ~priv_m_reg & (csr_req_addr[9:8] != 2'b00);
  wire read_only = (csr_req_addr[11:10] == 2'b11);

  // PERFORMANCE COUNTER DECODE
  wire [NUM_HPM*XLEN-1:0] hpm_value;
  wire [4:0] hpm_offset = csr_req_addr[4:0];
  wire [4:0] hpm_index = hpm_offset - HPM_FIRST_OFFSET;
  wire hpm_in_range = (hpm_offset >= HPM_FIRST_OFFSET);
  wire hpm_built = hpm_in_range & (hpm_index < HPM_BUILT_COUNT);
  wire hpm_counter_addr = (csr_req_addr[11:5] == HPM_COUNTER_PAGE) & hpm_in_range;
  wire hpm_event_addr = (csr_req_addr[11:5] == HPM_EVENT_PAGE) & hpm_in_range;
  reg [XLEN-1:0] hpm_read_value;

  integer read_index;

  always @(*) begin
    hpm_read_value = {XLEN{1'b0}};
    for (read_index = 0; read_index < NUM_HPM; read_index = read_index + 1) begin
      if (hpm_index == read_index[4:0]) begin
        hpm_read_value = hpm_value[read_index*XLEN+:XLEN];
      end
    end
  end

  always @(*) begin
    read_value      = {XLEN{1'b0}};
    csr_exists      = 1'b1;
    counter_blocked = 1'b0;
    case (csr_req_addr)
      `OOE_CSR_CYCLE: begin
        read_value      = mcycle_reg;
        counter_blocked = ~priv_m_reg & ~mcounteren_reg[0];
      end
      `OOE_CSR_TIME: begin
        read_value      = mtime;
        counter_blocked = ~priv_m_reg & ~mcounteren_reg[1];
      end
      `OOE_CSR_INSTRET: begin
        read_value      = minstret_reg;
        counter_blocked = ~priv_m_reg & ~mcounteren_reg[2];
      end
      `OOE_CSR_MSTATUS: begin
        read_value[33:32]                                     = UXL_64;
        read_value[`OOE_MSTATUS_TW]                           = mstatus_tw_reg;
        read_value[`OOE_MSTATUS_MPRV]                         = mstatus_mprv_reg;
        read_value[`OOE_MSTATUS_MPP_MSB:`OOE_MSTATUS_MPP_LSB] = {2{mstatus_mpp_m_reg}};
        read_value[`OOE_MSTATUS_MPIE]                         = mstatus_mpie_reg;
        read_value[`OOE_MSTATUS_MIE]                          = mstatus_mie_reg;
      end
      `OOE_CSR_MISA:       read_value = MISA_VALUE;
      `OOE_CSR_MIE:        read_value[16:0] = mie_value;
      `OOE_CSR_MTVEC:      read_value = {mtvec_base_reg, 1'b0, mtvec_mode_reg};
      `OOE_CSR_MCOUNTEREN: read_value[2:0] = mcounteren_reg;
      `OOE_CSR_MCOUNTINHIBIT: begin
        read_value[HPM_FIRST+NUM_HPM-1:HPM_FIRST] = inhibit_hpm_reg;
        read_value[2:0]                           = {inhibit_ir_reg, 1'b0, inhibit_cy_reg};
      end
      `OOE_CSR_MSCRATCH:   read_value = mscratch_reg;
      `OOE_CSR_MEPC:       read_value = {mepc_reg, 2'b00};
      `OOE_CSR_MCAUSE: begin
        read_value[XLEN-1]           = mcause_int_reg;
        read_value[`OOE_CAUSE_W-1:0] = mcause_code_reg;
      end
      `OOE_CSR_MTVAL:      read_value = mtval_reg;
      `OOE_CSR_MIP:        read_value[16:0] = mip_value;
      `OOE_CSR_MCYCLE:     read_value = mcycle_reg;
      `OOE_CSR_MINSTRET:   read_value = minstret_reg;
      `OOE_CSR_MVENDORID:  read_value = {XLEN{1'b0}};
      `OOE_CSR_MARCHID:    read_value = {XLEN{1'b0}};
      `OOE_CSR_MIMPID:     read_value = {XLEN{1'b0}};
      `OOE_CSR_MHARTID:    read_value = {XLEN{1'b0}};
      `OOE_CSR_MSPECCTL: begin
        read_value[`OOE_SPECCTL_RESERVE_MSB:`OOE_SPECCTL_RESERVE_LSB] = spec_reserve_reg;
        read_value[`OOE_SPECCTL_NO_HIT_SPEC]                          = spec_no_hit_reg;
        read_value[`OOE_SPECCTL_NO_ADDR_PRED]                         = spec_no_addr_reg;
      end
      `OOE_CSR_MOOESTATUS: read_value[1:0] = mooestatus_reg;
      // Counters past the last event read 0, and each mhpmevent reads its
      // fixed event number, which is its counter number minus 2.
      default: begin
        if (hpm_counter_addr) begin
          read_value = hpm_built ? hpm_read_value : {XLEN{1'b0}};
        end else if (hpm_event_addr) begin
          read_value[4:0] = hpm_built ? hpm_offset - 5'd2 : 5'd0;
        end else begin
          csr_exists = 1'b0;
        end
      end
    endcase
  end

  wire access_illegal = ~csr_exists | privilege_low | counter_blocked | (read_only & csr_req_write);

  assign csr_resp_rdata   = read_value;
  assign csr_resp_illegal = access_illegal;

  // WRITE VALUE
  reg [XLEN-1:0] write_value;

  always @(*) begin
    case (csr_req_func[1:0])
      2'b10:   write_value = read_value | csr_req_wdata;
      2'b11:   write_value = read_value & ~csr_req_wdata;
      default: write_value = csr_req_wdata;
    endcase
  end

  wire write_fire = csr_req_valid & csr_req_write & ~access_illegal;
  wire write_mstatus = write_fire & (csr_req_addr == `OOE_CSR_MSTATUS);
  wire write_mie = write_fire & (csr_req_addr == `OOE_CSR_MIE);
  wire write_mtvec = write_fire & (csr_req_addr == `OOE_CSR_MTVEC);
  wire write_mcounteren = write_fire & (csr_req_addr == `OOE_CSR_MCOUNTEREN);
  wire write_mcountinhibit = write_fire & (csr_req_addr == `OOE_CSR_MCOUNTINHIBIT);
  wire write_mscratch = write_fire & (csr_req_addr == `OOE_CSR_MSCRATCH);
  wire write_mepc = write_fire & (csr_req_addr == `OOE_CSR_MEPC);
  wire write_mcause = write_fire & (csr_req_addr == `OOE_CSR_MCAUSE);
  wire write_mtval = write_fire & (csr_req_addr == `OOE_CSR_MTVAL);
  wire write_mcycle = write_fire & (csr_req_addr == `OOE_CSR_MCYCLE);
  wire write_minstret = write_fire & (csr_req_addr == `OOE_CSR_MINSTRET);
  wire write_mspecctl = write_fire & (csr_req_addr == `OOE_CSR_MSPECCTL);
  wire write_mooestatus = write_fire & (csr_req_addr == `OOE_CSR_MOOESTATUS);
  wire write_hpm_counter = write_fire & hpm_counter_addr & hpm_built;

  // ---------------------------------------------------------------------------
  // PRIVILEGE AND MSTATUS
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      priv_m_reg        <= 1'b1;
      mstatus_mie_reg   <= 1'b0;
      mstatus_mpie_reg  <= 1'b0;
      mstatus_mpp_m_reg <= 1'b0;
      mstatus_mprv_reg  <= 1'b0;
      mstatus_tw_reg    <= 1'b0;
    end else if (trap_valid) begin
      priv_m_reg        <= 1'b1;
      mstatus_mpie_reg  <= mstatus_mie_reg;
      mstatus_mie_reg   <= 1'b0;
      mstatus_mpp_m_reg <= priv_m_reg;
    end else if (mret_valid) begin
      priv_m_reg        <= mstatus_mpp_m_reg;
      mstatus_mie_reg   <= mstatus_mpie_reg;
      mstatus_mpie_reg  <= 1'b1;
      mstatus_mpp_m_reg <= 1'b0;
      if (!mstatus_mpp_m_reg) begin
        mstatus_mprv_reg <= 1'b0;
      end
    end else if (write_mstatus) begin
      mstatus_mie_reg   <= write_value[`OOE_MSTATUS_MIE];
      mstatus_mpie_reg  <= write_value[`OOE_MSTATUS_MPIE];
      mstatus_mpp_m_reg <= &write_value[`OOE_MSTATUS_MPP_MSB:`OOE_MSTATUS_MPP_LSB];
      mstatus_mprv_reg  <= write_value[`OOE_MSTATUS_MPRV];
      mstatus_tw_reg    <= write_value[`OOE_MSTATUS_TW];
    end
  end

  // ---------------------------------------------------------------------------
  // TRAP REGISTERS
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      mepc_reg        <= {(XLEN - 2) {1'b0}};
      mcause_int_reg  <= 1'b0;
      mcause_code_reg <= {`OOE_CAUSE_W{1'b0}};
      mtval_reg       <= {XLEN{1'b0}};
    end else if (trap_valid) begin
      mepc_reg        <= trap_pc[XLEN-1:2];
      mcause_int_reg  <= trap_interrupt;
      mcause_code_reg <= trap_cause;
      mtval_reg       <= trap_tval;
    end else begin
      if (write_mepc) begin
        mepc_reg <= write_value[XLEN-1:2];
      end
      if (write_mcause) begin
        mcause_int_reg  <= write_value[XLEN-1];
        mcause_code_reg <= write_value[`OOE_CAUSE_W-1:0];
      end
      if (write_mtval) begin
        mtval_reg <= write_value;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MACHINE CONFIGURATION
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      mie_msie_reg     <= 1'b0;
      mie_mtie_reg     <= 1'b0;
      mie_meie_reg     <= 1'b0;
      mie_local_reg    <= 1'b0;
      mtvec_base_reg   <= {(XLEN - 2) {1'b0}};
      mtvec_mode_reg   <= 1'b0;
      mcounteren_reg   <= 3'd0;
      inhibit_cy_reg   <= 1'b0;
      inhibit_ir_reg   <= 1'b0;
      inhibit_hpm_reg  <= {NUM_HPM{1'b0}};
      mscratch_reg     <= {XLEN{1'b0}};
      spec_no_addr_reg <= 1'b0;
      spec_no_hit_reg  <= 1'b0;
      spec_reserve_reg <= 4'd2;
    end else begin
      if (write_mie) begin
        mie_msie_reg  <= write_value[BIT_MSI];
        mie_mtie_reg  <= write_value[BIT_MTI];
        mie_meie_reg  <= write_value[BIT_MEI];
        mie_local_reg <= write_value[BIT_LOCAL];
      end
      if (write_mtvec) begin
        mtvec_base_reg <= write_value[XLEN-1:2];
        mtvec_mode_reg <= write_value[0];
      end
      if (write_mcounteren) begin
        mcounteren_reg <= write_value[2:0];
      end
      if (write_mcountinhibit) begin
        inhibit_cy_reg  <= write_value[0];
        inhibit_ir_reg  <= write_value[2];
        inhibit_hpm_reg <= write_value[HPM_FIRST+NUM_HPM-1:HPM_FIRST];
      end
      if (write_mscratch) begin
        mscratch_reg <= write_value;
      end
      if (write_mspecctl) begin
        spec_no_addr_reg <= write_value[`OOE_SPECCTL_NO_ADDR_PRED];
        spec_no_hit_reg  <= write_value[`OOE_SPECCTL_NO_HIT_SPEC];
        spec_reserve_reg <= write_value[`OOE_SPECCTL_RESERVE_MSB:`OOE_SPECCTL_RESERVE_LSB];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // COUNTERS
  // ---------------------------------------------------------------------------
  // minstret adds the retire count of the previous cycle, so the queues' head
  // check stays off the adder. A CSR op reads at the head after at least two
  // cycles there with nothing retiring, by which time the count has landed.
  reg [2:0] retire_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      retire_count_reg <= 3'd0;
    end else if ((retire_count != 3'd0) || (retire_count_reg != 3'd0)) begin
      retire_count_reg <= retire_count;
    end
  end

  // The op that writes minstret retires after its write, and that retirement
  // is not counted, so the next op sees exactly the written value.
  always @(posedge clk) begin
    if (!rst_n) begin
      mcycle_reg           <= {XLEN{1'b0}};
      minstret_reg         <= {XLEN{1'b0}};
      minstret_written_reg <= 1'b0;
    end else begin
      if (write_mcycle) begin
        mcycle_reg <= write_value;
      end else if (!inhibit_cy_reg) begin
        mcycle_reg <= mcycle_reg + 64'd1;
      end
      if (write_minstret) begin
        minstret_reg         <= write_value;
        minstret_written_reg <= 1'b1;
      end else if (retire_count_reg != 3'd0) begin
        if (!inhibit_ir_reg && !minstret_written_reg) begin
          minstret_reg <= minstret_reg + {61'd0, retire_count_reg};
        end
        minstret_written_reg <= 1'b0;
      end else if (trap_valid) begin
        minstret_written_reg <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // EVENT STAGE
  // ---------------------------------------------------------------------------
  // Event counts are registered before the counter adders, so the popcounts
  // of the reissue rows and tags stay off the adder path. A counter therefore
  // counts an event one cycle after it happens. The issue count is taken from
  // the issue queues' issue registers, a cycle after the select, so it goes
  // to its adder directly.
  reg [7:0] reissue_count_reg;
  reg [5:0] misspeculate_count_reg;
  reg [2:0] hit_spec_count_reg;
  reg [2:0] predicted_count_reg;
  reg [1:0] predict_pass_count_reg;
  reg order_flush_reg;
  reg throttled_reg;
  reg miss_stall_reg;

  wire                   event_any = (event_reissue_count != 8'd0) |
      (event_misspeculate_count != 6'd0) | (event_hit_spec_count != 3'd0) |
      (event_predicted_count != 3'd0) | (event_predict_pass_count != 2'd0) | event_order_flush |
      (event_throttle_level != 2'd0) | event_miss_stall;
  wire                   event_held = (reissue_count_reg != 8'd0) |
      (misspeculate_count_reg != 6'd0) | (hit_spec_count_reg != 3'd0) |
      (predicted_count_reg != 3'd0) | (predict_pass_count_reg != 2'd0) | order_flush_reg |
      throttled_reg | miss_stall_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      reissue_count_reg      <= 8'd0;
      misspeculate_count_reg <= 6'd0;
      hit_spec_count_reg     <= 3'd0;
      predicted_count_reg    <= 3'd0;
      predict_pass_count_reg <= 2'd0;
      order_flush_reg        <= 1'b0;
      throttled_reg          <= 1'b0;
      miss_stall_reg         <= 1'b0;
    end else if (event_any | event_held) begin
      reissue_count_reg      <= event_reissue_count;
      misspeculate_count_reg <= event_misspeculate_count;
      hit_spec_count_reg     <= event_hit_spec_count;
      predicted_count_reg    <= event_predicted_count;
      predict_pass_count_reg <= event_predict_pass_count;
      order_flush_reg        <= event_order_flush;
      throttled_reg          <= event_throttle_level != 2'd0;
      miss_stall_reg         <= event_miss_stall;
    end
  end

  // INCREMENTS, in counter order
  wire [NUM_HPM*INCREMENT_W-1:0] hpm_increment = {
    7'd0,
    miss_stall_reg,
    7'd0,
    throttled_reg,
    7'd0,
    order_flush_reg,
    6'd0,
    predict_pass_count_reg,
    5'd0,
    predicted_count_reg,
    5'd0,
    hit_spec_count_reg,
    2'd0,
    misspeculate_count_reg,
    reissue_count_reg,
    5'd0,
    event_issue_count
  };

  // ---------------------------------------------------------------------------
  // PERFORMANCE COUNTERS
  // ---------------------------------------------------------------------------
  // A software write wins over the increment of its cycle, as for mcycle.
  genvar counter;
  generate
    for (counter = 0; counter < NUM_HPM; counter = counter + 1) begin : g_hpm
      localparam [4:0] INDEX = counter;
      reg [XLEN-1:0] value_reg;
      wire [INCREMENT_W-1:0] increment = hpm_increment[counter*INCREMENT_W+:INCREMENT_W];
      wire write_this = write_hpm_counter & (hpm_index == INDEX);
      wire count_this = ~inhibit_hpm_reg[counter] & (increment != {INCREMENT_W{1'b0}});

      always @(posedge clk) begin
        if (!rst_n) begin
          value_reg <= {XLEN{1'b0}};
        end else if (write_this) begin
          value_reg <= write_value;
        end else if (count_this) begin
          value_reg <= value_reg + {{(XLEN - INCREMENT_W) {1'b0}}, increment};
        end
      end

      assign hpm_value[counter*XLEN+:XLEN] = value_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // ENGINE STATUS AND PENDING INTERRUPT
  // ---------------------------------------------------------------------------
  // A hardware error event in the cycle of a software write wins for its bit.
  always @(posedge clk) begin
    if (!rst_n) begin
      mooestatus_reg  <= 2'b00;
      irq_pending_reg <= 1'b0;
      irq_cause_reg   <= `OOE_IRQ_BUS_ERROR;
    end else begin
      mooestatus_reg  <= (write_mooestatus ? write_value[1:0] : mooestatus_reg) |
          {fill_error_event, write_error_event};
      irq_pending_reg <= irq_global & (|irq_enabled);
      irq_cause_reg <= irq_cause_next;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  wire [XLEN-1:0] vector_offset = {{(XLEN - `OOE_CAUSE_W - 2) {1'b0}}, irq_cause_reg, 2'b00};

  assign priv = priv_m_reg ? `OOE_PRIV_M : `OOE_PRIV_U;
  assign trap_base = {mtvec_base_reg, 2'b00};
  assign irq_vector        = mtvec_mode_reg ? ({mtvec_base_reg, 2'b00} + vector_offset) :
      {mtvec_base_reg, 2'b00};
  assign mepc = {mepc_reg, 2'b00};
  assign irq_pending = irq_pending_reg;
  assign irq_cause = irq_cause_reg;
  assign wake_pending = |irq_enabled;
  assign wake_mask = mie_value;
  assign bus_error_pending = |mooestatus_reg;
  assign spec_ctl = {spec_reserve_reg, 2'b00, spec_no_hit_reg, spec_no_addr_reg};

endmodule
