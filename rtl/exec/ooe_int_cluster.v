// Integer cluster: three ALUs, the branch unit, multiplier and divider.
`include "ooe_defs.vh"

module ooe_int_cluster #(
    parameter NUM_TAGS = 16
) (
    input wire clk,
    input wire rst_n,

    // EXECUTE STAGE, ports P0 to P4
    input wire [                4:0] ex_valid,
    input wire [                4:0] ex_issued,   // before this cycle's kill, loads data only
    input wire [   5*`OOE_MOP_W-1:0] ex_mop,
    input wire [5*`OOE_BRMASK_W-1:0] ex_br_mask,
    input wire [    5*`OOE_XLEN-1:0] ex_src1,
    input wire [    5*`OOE_XLEN-1:0] ex_src2,
    input wire [     5*NUM_TAGS-1:0] ex_vector,

    // TAG BROADCAST
    input wire [NUM_TAGS-1:0] tag_clear,
    input wire [NUM_TAGS-1:0] tag_misspeculate,
    /* verilator lint_off UNUSEDSIGNAL */
    // Read by the bound checker only.
    input wire [NUM_TAGS-1:0] tag_owned,
    /* verilator lint_on UNUSEDSIGNAL */

    // RECOVERY
    input wire                     flush_valid,
    input wire                     kill_valid,
    input wire [`OOE_BRMASK_W-1:0] kill_mask,
    input wire [`OOE_BRMASK_W-1:0] resolve_mask,

    // RESULT BUSES ALU0, ALU1, ALU2, MUL/DIV
    output wire [              3:0] wb_valid,
    output wire [              3:0] wb_forward,  // before this cycle's kill, for the bypass
    output wire [4*`OOE_PREG_W-1:0] wb_preg,
    output wire [  4*`OOE_XLEN-1:0] wb_data,

    // COMPLETION ALU0, ALU1, ALU2, MUL/DIV
    output wire [                 3:0] cmpl_valid,
    output wire [4*`OOE_ROB_IDX_W-1:0] cmpl_rob,
    output wire [                 3:0] cmpl_exc,
    output wire [  4*`OOE_CAUSE_W-1:0] cmpl_cause,
    output wire [     4*`OOE_XLEN-1:0] cmpl_tval,

    // DIVIDER
    input  wire                   div_select_valid,
    output wire                   div_inhibit,
    output wire                   div_announce_valid,
    output wire [`OOE_PREG_W-1:0] div_announce_preg,

    // CSR ACCESS, execute stage of ALU0
    output wire                       csr_req_valid,
    output wire [`OOE_CSR_ADDR_W-1:0] csr_req_addr,
    output wire [    `OOE_FUNC_W-1:0] csr_req_func,
    output wire [      `OOE_XLEN-1:0] csr_req_wdata,
    input  wire [      `OOE_XLEN-1:0] csr_resp_rdata,
    input  wire                       csr_resp_illegal,

    // PREDICTION TABLE, dispatch stage
    input wire                     bru_write_valid,
    input wire [  `OOE_CKPT_W-1:0] bru_write_ckpt,
    input wire [    `OOE_XLEN-1:0] bru_write_npc,
    input wire [`OOE_NUM_CKPT-1:0] branch_verified,
    input wire [`OOE_NUM_CKPT-1:0] branch_reissued,

    // BRANCH KILL AND RESOLVE BROADCAST, registered
    output wire                      brk_kill_valid,
    output wire [ `OOE_BRMASK_W-1:0] brk_kill_mask,
    output wire [   `OOE_CKPT_W-1:0] brk_kill_ckpt,
    output wire [`OOE_ROB_IDX_W-1:0] brk_kill_rob,
    output wire [     `OOE_XLEN-1:0] brk_redirect_pc,
    output wire [ `OOE_BRMASK_W-1:0] brk_resolve_mask,
    output wire                      branch_fire_pending,

    // BRANCH TRAINING
    output wire                 m_branch_valid,
    output wire [`OOE_XLEN-1:0] m_branch_pc,
    output wire                 m_branch_taken,
    output wire [`OOE_XLEN-1:0] m_branch_target,
    output wire                 m_branch_mispredict,
    output wire [          1:0] m_branch_kind
);

  localparam NUM_ALU = 3;
  localparam PORT_MUL = 1;
  localparam PORT_DIV = 4;
  localparam BUS_MULDIV = 3;

  // PORT SLICES
  wire [`OOE_MOP_W-1:0] mop[0:4];
  wire [`OOE_BRMASK_W-1:0] br_mask[0:4];
  wire [`OOE_XLEN-1:0] src1[0:4];
  wire [`OOE_XLEN-1:0] src2[0:4];
  wire [NUM_TAGS-1:0] vector[0:4];

  genvar port;
  generate
    for (port = 0; port < 5; port = port + 1) begin : g_port
      assign mop[port] = ex_mop[port*`OOE_MOP_W+:`OOE_MOP_W];
      assign br_mask[port] = ex_br_mask[port*`OOE_BRMASK_W+:`OOE_BRMASK_W];
      assign src1[port] = ex_src1[port*`OOE_XLEN+:`OOE_XLEN];
      assign src2[port] = ex_src2[port*`OOE_XLEN+:`OOE_XLEN];
      assign vector[port] = ex_vector[port*NUM_TAGS+:NUM_TAGS];
    end
  endgenerate

  // ALU0 OP CLASS
  wire [`OOE_OPC_W-1:0] opc0 = mop[0][`OOE_MOP_OPC_MSB:`OOE_MOP_OPC_LSB];
  wire [`OOE_FUNC_W-1:0] func0 = mop[0][`OOE_MOP_FUNC_MSB:`OOE_MOP_FUNC_LSB];
  wire is_control0 = (opc0 == `OOE_OPC_BRANCH) || (opc0 == `OOE_OPC_JAL) || (opc0 == `OOE_OPC_JALR);
  wire is_csr0 = (opc0 == `OOE_OPC_CSR);

  // BRANCH UNIT
  wire [`OOE_XLEN-1:0] branch_link;
  wire branch_misaligned;
  wire [`OOE_XLEN-1:0] branch_target;

  ooe_branch_unit u_branch (
      .clk                (clk),
      .rst_n              (rst_n),
      .ex_valid           (ex_valid[0] && is_control0),
      .ex_mop             (mop[0]),
      .ex_src1            (src1[0]),
      .ex_src2            (src2[0]),
      .ex_link            (branch_link),
      .ex_misaligned      (branch_misaligned),
      .ex_target          (branch_target),
      .ex_br_mask         (br_mask[0]),
      .flush_valid        (flush_valid),
      .kill_valid         (kill_valid),
      .kill_mask          (kill_mask),
      .resolve_mask       (resolve_mask),
      .bru_write_valid    (bru_write_valid),
      .bru_write_ckpt     (bru_write_ckpt),
      .bru_write_npc      (bru_write_npc),
      .branch_verified    (branch_verified),
      .branch_reissued    (branch_reissued),
      .brk_kill_valid     (brk_kill_valid),
      .brk_kill_mask      (brk_kill_mask),
      .brk_kill_ckpt      (brk_kill_ckpt),
      .brk_kill_rob       (brk_kill_rob),
      .brk_redirect_pc    (brk_redirect_pc),
      .brk_resolve_mask   (brk_resolve_mask),
      .fire_pending       (branch_fire_pending),
      .m_branch_valid     (m_branch_valid),
      .m_branch_pc        (m_branch_pc),
      .m_branch_taken     (m_branch_taken),
      .m_branch_target    (m_branch_target),
      .m_branch_mispredict(m_branch_mispredict),
      .m_branch_kind      (m_branch_kind)
  );

  // CSR REQUEST, ALU0 execute stage
  wire csr_immediate = (func0 == `OOE_CSR_RWI) || (func0 == `OOE_CSR_RSI) ||
                       (func0 == `OOE_CSR_RCI);
  wire [`OOE_AREG_W-1:0] csr_zimm = mop[0][`OOE_MOP_SRC1_LSB+:`OOE_AREG_W];

  assign csr_req_valid = ex_valid[0] && is_csr0;
  assign csr_req_addr  = mop[0][`OOE_MOP_IMM_LSB+:`OOE_CSR_ADDR_W];
  assign csr_req_func  = func0;
  assign csr_req_wdata = csr_immediate ? {{(`OOE_XLEN - `OOE_AREG_W) {1'b0}}, csr_zimm} : src1[0];

  // ALUS AND WRITEBACK REGISTERS
  reg [NUM_ALU-1:0] alu_valid_reg;
  reg [NUM_ALU-1:0] alu_write_reg;
  reg [`OOE_BRMASK_W-1:0] alu_mask_reg[0:NUM_ALU-1];
  reg [`OOE_PREG_W-1:0] alu_preg_reg[0:NUM_ALU-1];
  reg [`OOE_ROB_IDX_W-1:0] alu_rob_reg[0:NUM_ALU-1];
  reg [`OOE_XLEN-1:0] alu_data_reg[0:NUM_ALU-1];
  reg [NUM_TAGS-1:0] alu_vector_reg[0:NUM_ALU-1];
  wire [NUM_ALU-1:0] alu_live;

  // exception state exists on ALU0 only
  reg alu0_exc_reg;
  reg [`OOE_CAUSE_W-1:0] alu0_cause_reg;
  reg [`OOE_XLEN-1:0] alu0_tval_reg;

  wire alu0_exc = (is_control0 && branch_misaligned) || (is_csr0 && csr_resp_illegal);

  genvar alu;
  generate
    for (alu = 0; alu < NUM_ALU; alu = alu + 1) begin : g_alu
      // ALU1 and ALU2 sit on ports P2 and P3, after the multiplier
      localparam integer PORT = (alu == 0) ? 0 : alu + 1;
      wire [`OOE_XLEN-1:0] alu_result;
      wire [`OOE_XLEN-1:0] ex_data;
      wire ex_exc;

      ooe_alu u_alu (
          .mop   (mop[PORT]),
          .src1  (src1[PORT]),
          .src2  (src2[PORT]),
          .result(alu_result)
      );

      if (alu == 0) begin : g_alu0
        assign ex_data = is_control0 ? branch_link : (is_csr0 ? csr_resp_rdata : alu_result);
        assign ex_exc  = alu0_exc;
      end else begin : g_alun
        assign ex_data = alu_result;
        assign ex_exc  = 1'b0;
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          alu_valid_reg[alu] <= 1'b0;
          alu_mask_reg[alu]  <= {`OOE_BRMASK_W{1'b0}};
        end else begin
          alu_valid_reg[alu] <= ex_valid[PORT];
          if (ex_issued[PORT]) alu_mask_reg[alu] <= br_mask[PORT] & ~resolve_mask;
        end
      end

      always @(posedge clk) begin
        if (ex_issued[PORT]) begin
          alu_write_reg[alu] <= mop[PORT][`OOE_MOP_DST_VALID] && !ex_exc;
          alu_preg_reg[alu] <= mop[PORT][`OOE_MOP_DST_MSB:`OOE_MOP_DST_LSB];
          alu_rob_reg[alu] <= mop[PORT][`OOE_MOP_ROB_MSB:`OOE_MOP_ROB_LSB];
          alu_data_reg[alu] <= ex_data;
          alu_vector_reg[alu] <= vector[PORT];
        end
      end

      assign alu_live[alu] = alu_valid_reg[alu] && !flush_valid &&
                             !(kill_valid && |(alu_mask_reg[alu] & kill_mask)) &&
                             !(|(alu_vector_reg[alu] & tag_misspeculate));

      assign wb_valid[alu] = alu_live[alu] && alu_write_reg[alu];
      assign wb_forward[alu] = alu_valid_reg[alu] && alu_write_reg[alu];
      assign wb_preg[alu*`OOE_PREG_W+:`OOE_PREG_W] = alu_preg_reg[alu];
      assign wb_data[alu*`OOE_XLEN+:`OOE_XLEN] = alu_data_reg[alu];
      assign cmpl_valid[alu] = alu_live[alu];
      assign cmpl_rob[alu*`OOE_ROB_IDX_W+:`OOE_ROB_IDX_W] = alu_rob_reg[alu];
    end
  endgenerate

  always @(posedge clk) begin
    if (ex_issued[0]) begin
      alu0_exc_reg   <= alu0_exc;
      alu0_cause_reg <= is_csr0 ? `OOE_EXC_ILLEGAL : `OOE_EXC_INSN_MISALIGNED;
      alu0_tval_reg  <= is_control0 ? branch_target : {`OOE_XLEN{1'b0}};
    end
  end

  assign cmpl_exc[NUM_ALU-1:0] = {2'b00, alu0_exc_reg};
  assign cmpl_cause[NUM_ALU*`OOE_CAUSE_W-1:0] = {{(2 * `OOE_CAUSE_W) {1'b0}}, alu0_cause_reg};
  assign cmpl_tval[NUM_ALU*`OOE_XLEN-1:0] = {{(2 * `OOE_XLEN) {1'b0}}, alu0_tval_reg};

  // MULTIPLIER
  wire mul_out_valid;
  wire mul_out_present;
  wire mul_out_dst_valid;
  wire [`OOE_PREG_W-1:0] mul_out_preg;
  wire [`OOE_ROB_IDX_W-1:0] mul_out_rob;
  /* verilator lint_off UNUSEDSIGNAL */
  // The multiplier's mask is read by the bound checker.
  wire [`OOE_BRMASK_W-1:0] mul_out_mask;
  wire [`OOE_XLEN-1:0] mul_out_data;
  /* verilator lint_on UNUSEDSIGNAL */

  ooe_multiplier #(
      .NUM_TAGS(NUM_TAGS)
  ) u_multiplier (
      .clk             (clk),
      .rst_n           (rst_n),
      .ex_valid        (ex_valid[PORT_MUL]),
      .ex_issued       (ex_issued[PORT_MUL]),
      .ex_mop          (mop[PORT_MUL]),
      .ex_br_mask      (br_mask[PORT_MUL]),
      .ex_src1         (src1[PORT_MUL]),
      .ex_src2         (src2[PORT_MUL]),
      .ex_vector       (vector[PORT_MUL]),
      .tag_clear       (tag_clear),
      .tag_misspeculate(tag_misspeculate),
      .flush_valid     (flush_valid),
      .kill_valid      (kill_valid),
      .kill_mask       (kill_mask),
      .resolve_mask    (resolve_mask),
      .out_valid       (mul_out_valid),
      .out_present     (mul_out_present),
      .out_dst_valid   (mul_out_dst_valid),
      .out_dst_preg    (mul_out_preg),
      .out_rob         (mul_out_rob),
      .out_br_mask     (mul_out_mask),
      .out_data        (mul_out_data)
  );

  // DIVIDER
  wire divider_ex_valid = ex_valid[PORT_DIV] && mop[PORT_DIV][`OOE_MOP_DST_VALID];
  wire divider_inhibit;
  wire div_out_valid;
  wire div_out_present;
  wire div_out_dst_valid;
  wire [`OOE_PREG_W-1:0] div_out_preg;
  wire [`OOE_ROB_IDX_W-1:0] div_out_rob;
  wire [`OOE_XLEN-1:0] div_out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker.
  wire [`OOE_BRMASK_W-1:0] div_out_mask;
  wire div_busy;
  wire div_abandon;
  /* verilator lint_on UNUSEDSIGNAL */

  ooe_divider #(
      .NUM_TAGS(NUM_TAGS)
  ) u_divider (
      .clk             (clk),
      .rst_n           (rst_n),
      .select_valid    (div_select_valid),
      .ex_valid        (divider_ex_valid),
      .ex_mop          (mop[PORT_DIV]),
      .ex_br_mask      (br_mask[PORT_DIV]),
      .ex_src1         (src1[PORT_DIV]),
      .ex_src2         (src2[PORT_DIV]),
      .ex_vector       (vector[PORT_DIV]),
      .tag_clear       (tag_clear),
      .tag_misspeculate(tag_misspeculate),
      .flush_valid     (flush_valid),
      .kill_valid      (kill_valid),
      .kill_mask       (kill_mask),
      .resolve_mask    (resolve_mask),
      .mul_ex_valid    (ex_valid[PORT_MUL]),
      .inhibit         (divider_inhibit),
      .announce_valid  (div_announce_valid),
      .announce_preg   (div_announce_preg),
      .out_valid       (div_out_valid),
      .out_present     (div_out_present),
      .out_dst_valid   (div_out_dst_valid),
      .out_dst_preg    (div_out_preg),
      .out_rob         (div_out_rob),
      .out_br_mask     (div_out_mask),
      .out_data        (div_out_data),
      .busy            (div_busy),
      .abandon         (div_abandon)
  );

  // DIVIDES WITHOUT A DESTINATION
  // A divide to x0 gets no select report from the issue queue, so another divide can be
  // selected right behind it. It skips the divider and completes from a small queue when the
  // port is free, and div_inhibit is held while the queue is in use. The inhibit comes from
  // the queue's valid bits alone, because ex_valid[4] settles too late to feed IQ1's select in
  // the same cycle. Three divides selected in a row can then reach the queue before the
  // inhibit rises, so it has three entries.
  localparam SKIP_DEPTH = 3;
  localparam SKIP_COUNT_W = 2;

  wire skip_enter = ex_valid[PORT_DIV] && !mop[PORT_DIV][`OOE_MOP_DST_VALID];
  reg [SKIP_DEPTH-1:0] skip_valid_reg;
  reg [SKIP_DEPTH-1:0] skip_valid_next;
  reg [`OOE_ROB_IDX_W-1:0] skip_rob_reg[0:SKIP_DEPTH-1];
  reg [`OOE_ROB_IDX_W-1:0] skip_rob_next[0:SKIP_DEPTH-1];
  reg [`OOE_BRMASK_W-1:0] skip_mask_reg[0:SKIP_DEPTH-1];
  reg [`OOE_BRMASK_W-1:0] skip_mask_next[0:SKIP_DEPTH-1];
  reg [NUM_TAGS-1:0] skip_vector_reg[0:SKIP_DEPTH-1];
  reg [NUM_TAGS-1:0] skip_vector_next[0:SKIP_DEPTH-1];
  reg [SKIP_COUNT_W-1:0] skip_kept;
  wire [SKIP_DEPTH-1:0] skip_live;
  wire skip_take;
  wire [`OOE_ROB_IDX_W-1:0] enter_rob = mop[PORT_DIV][`OOE_MOP_ROB_MSB:`OOE_MOP_ROB_LSB];
  wire [`OOE_BRMASK_W-1:0] enter_mask = br_mask[PORT_DIV] & ~resolve_mask;

  genvar entry;
  generate
    for (entry = 0; entry < SKIP_DEPTH; entry = entry + 1) begin : g_skip_live
      assign skip_live[entry] = skip_valid_reg[entry] && !flush_valid &&
                                !(kill_valid && |(skip_mask_reg[entry] & kill_mask)) &&
                                !(|(skip_vector_reg[entry] & tag_misspeculate));
    end
  endgenerate

  assign skip_take = skip_live[0] && !mul_out_valid && !div_out_valid;

  // surviving entries move to the head in order, the new one goes behind them
  integer source;
  always @(*) begin
    skip_valid_next = {SKIP_DEPTH{1'b0}};
    skip_kept = {SKIP_COUNT_W{1'b0}};
    for (source = 0; source < SKIP_DEPTH; source = source + 1) begin
      skip_rob_next[source] = skip_rob_reg[source];
      skip_mask_next[source] = skip_mask_reg[source] & ~resolve_mask;
      skip_vector_next[source] = skip_vector_reg[source] & ~tag_clear;
    end
    for (source = 0; source < SKIP_DEPTH; source = source + 1) begin
      if (skip_live[source] && !((source == 0) && skip_take)) begin
        skip_valid_next[skip_kept] = 1'b1;
        skip_rob_next[skip_kept] = skip_rob_reg[source];
        skip_mask_next[skip_kept] = skip_mask_reg[source] & ~resolve_mask;
        skip_vector_next[skip_kept] = skip_vector_reg[source] & ~tag_clear;
        skip_kept = skip_kept + 1'b1;
      end
    end
    if (skip_enter) begin
      skip_valid_next[skip_kept] = 1'b1;
      skip_rob_next[skip_kept] = enter_rob;
      skip_mask_next[skip_kept] = enter_mask;
      skip_vector_next[skip_kept] = vector[PORT_DIV];
    end
  end

  integer slot;
  always @(posedge clk) begin
    if (!rst_n) begin
      skip_valid_reg <= {SKIP_DEPTH{1'b0}};
      for (slot = 0; slot < SKIP_DEPTH; slot = slot + 1) begin
        skip_mask_reg[slot] <= {`OOE_BRMASK_W{1'b0}};
      end
    end else begin
      skip_valid_reg <= skip_valid_next;
      if (skip_enter || (|skip_valid_reg)) begin
        for (slot = 0; slot < SKIP_DEPTH; slot = slot + 1) begin
          skip_mask_reg[slot] <= skip_mask_next[slot];
        end
      end
    end
  end

  // queue payload loads only while an entry is taken
  always @(posedge clk) begin
    if (skip_enter || (|skip_valid_reg)) begin
      for (slot = 0; slot < SKIP_DEPTH; slot = slot + 1) begin
        skip_rob_reg[slot]    <= skip_rob_next[slot];
        skip_vector_reg[slot] <= skip_vector_next[slot];
      end
    end
  end

  assign div_inhibit = divider_inhibit || (|skip_valid_reg);

  // MUL/DIV BUS, the multiplier always has the slot
  // The bus is steered by the held results, never by this cycle's squash. The
  // divider plans its slot around every multiply, so a squashed multiply leaves
  // the slot empty rather than to the divider.
  assign wb_valid[BUS_MULDIV] = mul_out_valid ? mul_out_dst_valid :
                                (div_out_valid && div_out_dst_valid);
  assign wb_forward[BUS_MULDIV] = mul_out_present ? mul_out_dst_valid :
                                  (div_out_present && div_out_dst_valid);
  assign wb_preg[BUS_MULDIV*`OOE_PREG_W+:`OOE_PREG_W] = mul_out_present ? mul_out_preg :
                                                        div_out_preg;
  assign wb_data[BUS_MULDIV*`OOE_XLEN+:`OOE_XLEN] = mul_out_present ? mul_out_data : div_out_data;
  assign cmpl_valid[BUS_MULDIV] = mul_out_valid || div_out_valid || skip_take;
  assign cmpl_rob[BUS_MULDIV*`OOE_ROB_IDX_W+:`OOE_ROB_IDX_W] = mul_out_valid ? mul_out_rob :
                                                               div_out_valid ? div_out_rob :
                                                               skip_rob_reg[0];
  assign cmpl_exc[BUS_MULDIV] = 1'b0;
  assign cmpl_cause[BUS_MULDIV*`OOE_CAUSE_W+:`OOE_CAUSE_W] = {`OOE_CAUSE_W{1'b0}};
  assign cmpl_tval[BUS_MULDIV*`OOE_XLEN+:`OOE_XLEN] = {`OOE_XLEN{1'b0}};

endmodule
