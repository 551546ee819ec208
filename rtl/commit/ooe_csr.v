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
  reg  [XLEN-1:0] read_value;
  reg             csr_exists;
  reg             counter_blocked;
  wire            privilege_low = ~priv_m_reg & (csr_req_addr[9:8] != 2'b00);
  wire            read_only = (csr_req_addr[11:10] == 2'b11);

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
      `OOE_CSR_MISA:          read_value = MISA_VALUE;
      `OOE_CSR_MIE:           read_value[16:0] = mie_value;
      `OOE_CSR_MTVEC:         read_value = {mtvec_base_reg, 1'b0, mtvec_mode_reg};
      `OOE_CSR_MCOUNTEREN:    read_value[2:0] = mcounteren_reg;
      `OOE_CSR_MCOUNTINHIBIT: read_value[2:0] = {inhibit_ir_reg, 1'b0, inhibit_cy_reg};
      `OOE_CSR_MSCRATCH:      read_value = mscratch_reg;
      `OOE_CSR_MEPC:          read_value = {mepc_reg, 2'b00};
      `OOE_CSR_MCAUSE: begin
        read_value[XLEN-1]           = mcause_int_reg;
        read_value[`OOE_CAUSE_W-1:0] = mcause_code_reg;
      end
      `OOE_CSR_MTVAL:         read_value = mtval_reg;
      `OOE_CSR_MIP:           read_value[16:0] = mip_value;
      `OOE_CSR_MCYCLE:        read_value = mcycle_reg;
      `OOE_CSR_MINSTRET:      read_value = minstret_reg;
      `OOE_CSR_MVENDORID:     read_value = {XLEN{1'b0}};
      `OOE_CSR_MARCHID:       read_value = {XLEN{1'b0}};
      `OOE_CSR_MIMPID:        read_value = {XLEN{1'b0}};
      `OOE_CSR_MHARTID:       read_value = {XLEN{1'b0}};
      `OOE_CSR_MSPECCTL: begin
        read_value[`OOE_SPECCTL_RESERVE_MSB:`OOE_SPECCTL_RESERVE_LSB] = spec_reserve_reg;
        read_value[`OOE_SPECCTL_NO_HIT_SPEC]                          = spec_no_hit_reg;
        read_value[`OOE_SPECCTL_NO_ADDR_PRED]                         = spec_no_addr_reg;
      end
      `OOE_CSR_MOOESTATUS:    read_value[1:0] = mooestatus_reg;
      default:                csr_exists = 1'b0;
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
        inhibit_cy_reg <= write_value[0];
        inhibit_ir_reg <= write_value[2];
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
      end else if (retire_count != 3'd0) begin
        if (!inhibit_ir_reg && !minstret_written_reg) begin
          minstret_reg <= minstret_reg + {61'd0, retire_count};
        end
        minstret_written_reg <= 1'b0;
      end else if (trap_valid) begin
        minstret_written_reg <= 1'b0;
      end
    end
  end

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
