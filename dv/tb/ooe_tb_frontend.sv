`include "ooe_defs.vh"

module ooe_tb_frontend (
    input  logic                            clk,
    input  logic                            rst_n,
    output logic [`OOE_WIDTH-1:0]           m_dispatch_valid,
    output logic [`OOE_WIDTH*`OOE_DOP_W-1:0] m_dispatch_op,
    input  logic [`OOE_WIDTH-1:0]           m_dispatch_ready,
    input  logic                            s_redirect_valid,
    input  logic [63:0]                     s_redirect_pc,
    input  logic [`OOE_RDR_W-1:0]           s_redirect_reason,
    input  logic                            s_branch_valid,
    input  logic [63:0]                     s_branch_pc,
    input  logic                            s_branch_taken,
    input  logic [63:0]                     s_branch_target,
    input  logic [1:0]                      s_branch_kind
);
  import ooe_tb_pkg::*;

  localparam int QUEUE_DEPTH = 16;
  localparam int BHT_ENTRIES = 256;
  localparam int BTB_ENTRIES = 64;

  // MODES
  int unsigned stall_percent;  // cycles with nothing presented
  int unsigned noisy_percent;  // control ops given a wrong prediction
  int unsigned jalr_miss_percent;  // JALRs predicted to fall through, missing the BTB
  logic [63:0] reset_pc;

  initial begin
    if (!$value$plusargs("fe_stall=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("fe_noisy=%d", noisy_percent)) noisy_percent = 0;
    if (!$value$plusargs("fe_jalr_miss=%d", jalr_miss_percent)) jalr_miss_percent = 0;
    reset_pc = RAM_BASE;
  end

  // PREDICTOR STATE
  logic [1:0]  bht [BHT_ENTRIES];
  logic        btb_valid [BTB_ENTRIES];
  logic [63:0] btb_pc [BTB_ENTRIES];
  logic [63:0] btb_target [BTB_ENTRIES];

  // FETCH STATE
  logic [`OOE_DOP_W-1:0] queue [$];
  logic [63:0] fetch_pc;
  bit          fetch_halted;  // after a fetch fault, until a redirect
  longint      ops_sent;
  longint      redirects;

  // DECODE
  function automatic logic [`OOE_DOP_W-1:0] make_op(
      logic [3:0] opc, logic [5:0] func, bit word, logic [1:0] src1_sel, bit src2_sel,
      logic [4:0] rs1, bit rs1_valid, logic [4:0] rs2, bit rs2_valid, logic [4:0] rd,
      bit rd_valid, logic [31:0] imm, logic [31:0] insn, logic [63:0] pc, logic [63:0] npc,
      bit fetch_fault);
    logic [`OOE_DOP_W-1:0] op = '0;
    op[`OOE_DOP_OPC_MSB:`OOE_DOP_OPC_LSB] = opc;
    op[`OOE_DOP_FUNC_MSB:`OOE_DOP_FUNC_LSB] = func;
    op[`OOE_DOP_WORD] = word;
    op[`OOE_DOP_SRC1_SEL_MSB:`OOE_DOP_SRC1_SEL_LSB] = src1_sel;
    op[`OOE_DOP_SRC2_SEL] = src2_sel;
    op[`OOE_DOP_RS1_MSB:`OOE_DOP_RS1_LSB] = rs1;
    op[`OOE_DOP_RS1_VALID] = rs1_valid;
    op[`OOE_DOP_RS2_MSB:`OOE_DOP_RS2_LSB] = rs2;
    op[`OOE_DOP_RS2_VALID] = rs2_valid;
    op[`OOE_DOP_RD_MSB:`OOE_DOP_RD_LSB] = rd;
    op[`OOE_DOP_RD_VALID] = rd_valid;
    op[`OOE_DOP_IMM_MSB:`OOE_DOP_IMM_LSB] = imm;
    op[`OOE_DOP_INSN_MSB:`OOE_DOP_INSN_LSB] = insn;
    op[`OOE_DOP_PC_MSB:`OOE_DOP_PC_LSB] = pc;
    op[`OOE_DOP_NPC_MSB:`OOE_DOP_NPC_LSB] = npc;
    op[`OOE_DOP_FETCH_FAULT] = fetch_fault;
    return op;
  endfunction

  // Decodes one instruction. kind returns 0 for a plain op, 1 conditional
  // branch, 2 JAL, 3 JALR, and target the direct target where there is one.
  function automatic logic [`OOE_DOP_W-1:0] decode(logic [63:0] pc, logic [31:0] insn,
                                                   logic [63:0] npc, output int kind);
    logic [6:0] opcode = insn[6:0];
    logic [4:0] rd = insn[11:7];
    logic [4:0] rs1 = insn[19:15];
    logic [4:0] rs2 = insn[24:20];
    logic [2:0] f3 = insn[14:12];
    logic [6:0] f7 = insn[31:25];
    logic [31:0] imm_i = {{20{insn[31]}}, insn[31:20]};
    logic [31:0] imm_s = {{20{insn[31]}}, insn[31:25], insn[11:7]};
    logic [31:0] imm_b = {{19{insn[31]}}, insn[31], insn[7], insn[30:25], insn[11:8], 1'b0};
    logic [31:0] imm_j = {{11{insn[31]}}, insn[31], insn[19:12], insn[20], insn[30:21], 1'b0};
    logic [31:0] imm_u = {insn[31:12], 12'b0};
    logic [31:0] shamt = {26'b0, insn[25:20]};
    logic [`OOE_DOP_W-1:0] illegal;
    logic [5:0] func;
    bit ok;
    kind = 0;
    illegal = make_op(`OOE_OPC_ILLEGAL, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, insn, pc, npc, 0);

    case (opcode)
      7'h37: return make_op(`OOE_OPC_ALU, `OOE_ALU_ADD, 0, `OOE_SRC1_ZERO, `OOE_SRC2_IMM, 0, 0,
                            0, 0, rd, 1, imm_u, insn, pc, npc, 0);
      7'h17: return make_op(`OOE_OPC_ALU, `OOE_ALU_ADD, 0, `OOE_SRC1_PC, `OOE_SRC2_IMM, 0, 0,
                            0, 0, rd, 1, imm_u, insn, pc, npc, 0);
      7'h6F: begin
        kind = 2;
        return make_op(`OOE_OPC_JAL, 0, 0, 0, 0, 0, 0, 0, 0, rd, 1, imm_j, insn, pc, npc, 0);
      end
      7'h67: begin
        if (f3 != 0) return illegal;
        kind = 3;
        return make_op(`OOE_OPC_JALR, 0, 0, `OOE_SRC1_REG, `OOE_SRC2_IMM, rs1, 1, 0, 0, rd, 1,
                       imm_i, insn, pc, npc, 0);
      end
      7'h63: begin
        if (f3 == 3'd2 || f3 == 3'd3) return illegal;
        kind = 1;
        return make_op(`OOE_OPC_BRANCH, 6'(f3), 0, 0, 0, rs1, 1, rs2, 1, 0, 0, imm_b, insn, pc,
                       npc, 0);
      end
      7'h03: begin
        if (f3 == 3'd7) return illegal;
        return make_op(`OOE_OPC_LOAD, 6'(f3), 0, 0, 0, rs1, 1, 0, 0, rd, 1, imm_i, insn, pc,
                       npc, 0);
      end
      7'h23: begin
        if (f3 > 3) return illegal;
        return make_op(`OOE_OPC_STORE, 6'(f3), 0, 0, 0, rs1, 1, rs2, 1, 0, 0, imm_s, insn, pc,
                       npc, 0);
      end
      7'h13: begin
        ok = 1;
        case (f3)
          3'd0: func = `OOE_ALU_ADD;
          3'd2: func = `OOE_ALU_SLT;
          3'd3: func = `OOE_ALU_SLTU;
          3'd4: func = `OOE_ALU_XOR;
          3'd6: func = `OOE_ALU_OR;
          3'd7: func = `OOE_ALU_AND;
          3'd1: begin
            if (insn[31:26] == 6'h00) func = `OOE_ALU_SLL;
            else if (f7 == 7'h30 && rs2 == 5'd0) func = `OOE_ALU_CLZ;
            else if (f7 == 7'h30 && rs2 == 5'd1) func = `OOE_ALU_CTZ;
            else if (f7 == 7'h30 && rs2 == 5'd2) func = `OOE_ALU_CPOP;
            else if (f7 == 7'h30 && rs2 == 5'd4) func = `OOE_ALU_SEXT_B;
            else if (f7 == 7'h30 && rs2 == 5'd5) func = `OOE_ALU_SEXT_H;
            else ok = 0;
          end
          default: begin
            if (insn[31:26] == 6'h00) func = `OOE_ALU_SRL;
            else if (insn[31:26] == 6'h10) func = `OOE_ALU_SRA;
            else if (insn[31:26] == 6'h18) func = `OOE_ALU_ROR;
            else if (insn[31:20] == 12'h287) func = `OOE_ALU_ORC_B;
            else if (insn[31:20] == 12'h6B8) func = `OOE_ALU_REV8;
            else ok = 0;
          end
        endcase
        if (!ok) return illegal;
        return make_op(`OOE_OPC_ALU, func, 0, `OOE_SRC1_REG, `OOE_SRC2_IMM, rs1, 1, 0, 0, rd, 1,
                       (f3 == 3'd1 || f3 == 3'd5) ? shamt : imm_i, insn, pc, npc, 0);
      end
      7'h1B: begin
        ok = 1;
        case (f3)
          3'd0: func = `OOE_ALU_ADD;
          3'd1: begin
            if (f7 == 7'h00) func = `OOE_ALU_SLL;
            else if (insn[31:26] == 6'h02) func = `OOE_ALU_SLL_UW;
            else if (f7 == 7'h30 && rs2 == 5'd0) func = `OOE_ALU_CLZ;
            else if (f7 == 7'h30 && rs2 == 5'd1) func = `OOE_ALU_CTZ;
            else if (f7 == 7'h30 && rs2 == 5'd2) func = `OOE_ALU_CPOP;
            else ok = 0;
          end
          3'd5: begin
            if (f7 == 7'h00) func = `OOE_ALU_SRL;
            else if (f7 == 7'h20) func = `OOE_ALU_SRA;
            else if (f7 == 7'h30) func = `OOE_ALU_ROR;
            else ok = 0;
          end
          default: ok = 0;
        endcase
        if (!ok) return illegal;
        return make_op(`OOE_OPC_ALU, func, func != `OOE_ALU_SLL_UW, `OOE_SRC1_REG, `OOE_SRC2_IMM,
                       rs1, 1, 0, 0, rd, 1, (f3 == 3'd0) ? imm_i : shamt, insn, pc, npc, 0);
      end
      7'h33, 7'h3B: begin
        bit word = opcode == 7'h3B;
        logic [3:0] opc = `OOE_OPC_ALU;
        ok = 1;
        if (f7 == 7'h01) begin
          if (!word || f3 == 3'd0 || f3[2]) begin
            opc = f3[2] ? `OOE_OPC_DIV : `OOE_OPC_MUL;
            func = f3[2] ? 6'(f3 - 3'd4) : 6'(f3);
          end else ok = 0;
        end else if (!word) begin
          case ({f7, f3})
            {7'h00, 3'd0}: func = `OOE_ALU_ADD;
            {7'h20, 3'd0}: func = `OOE_ALU_SUB;
            {7'h00, 3'd1}: func = `OOE_ALU_SLL;
            {7'h00, 3'd2}: func = `OOE_ALU_SLT;
            {7'h00, 3'd3}: func = `OOE_ALU_SLTU;
            {7'h00, 3'd4}: func = `OOE_ALU_XOR;
            {7'h00, 3'd5}: func = `OOE_ALU_SRL;
            {7'h20, 3'd5}: func = `OOE_ALU_SRA;
            {7'h00, 3'd6}: func = `OOE_ALU_OR;
            {7'h00, 3'd7}: func = `OOE_ALU_AND;
            {7'h10, 3'd2}: func = `OOE_ALU_SH1ADD;
            {7'h10, 3'd4}: func = `OOE_ALU_SH2ADD;
            {7'h10, 3'd6}: func = `OOE_ALU_SH3ADD;
            {7'h20, 3'd7}: func = `OOE_ALU_ANDN;
            {7'h20, 3'd6}: func = `OOE_ALU_ORN;
            {7'h20, 3'd4}: func = `OOE_ALU_XNOR;
            {7'h05, 3'd4}: func = `OOE_ALU_MIN;
            {7'h05, 3'd5}: func = `OOE_ALU_MINU;
            {7'h05, 3'd6}: func = `OOE_ALU_MAX;
            {7'h05, 3'd7}: func = `OOE_ALU_MAXU;
            {7'h30, 3'd1}: func = `OOE_ALU_ROL;
            {7'h30, 3'd5}: func = `OOE_ALU_ROR;
            default: ok = 0;
          endcase
        end else begin
          case ({f7, f3})
            {7'h00, 3'd0}: func = `OOE_ALU_ADD;
            {7'h20, 3'd0}: func = `OOE_ALU_SUB;
            {7'h00, 3'd1}: func = `OOE_ALU_SLL;
            {7'h00, 3'd5}: func = `OOE_ALU_SRL;
            {7'h20, 3'd5}: func = `OOE_ALU_SRA;
            {7'h30, 3'd1}: func = `OOE_ALU_ROL;
            {7'h30, 3'd5}: func = `OOE_ALU_ROR;
            {7'h04, 3'd0}: func = `OOE_ALU_ADD_UW;
            {7'h10, 3'd2}: func = `OOE_ALU_SH1ADD_UW;
            {7'h10, 3'd4}: func = `OOE_ALU_SH2ADD_UW;
            {7'h10, 3'd6}: func = `OOE_ALU_SH3ADD_UW;
            {7'h04, 3'd4}: begin
              if (rs2 == 0) func = `OOE_ALU_ZEXT_H;
              else ok = 0;
            end
            default: ok = 0;
          endcase
        end
        if (!ok) return illegal;
        if (func == `OOE_ALU_ZEXT_H && opc == `OOE_OPC_ALU)
          return make_op(opc, func, 0, `OOE_SRC1_REG, `OOE_SRC2_IMM, rs1, 1, 0, 0, rd, 1, 0, insn,
                         pc, npc, 0);
        return make_op(opc, func, word && !(opc == `OOE_OPC_ALU && func inside {
                       `OOE_ALU_ADD_UW, `OOE_ALU_SH1ADD_UW, `OOE_ALU_SH2ADD_UW,
                       `OOE_ALU_SH3ADD_UW}), `OOE_SRC1_REG, `OOE_SRC2_REG, rs1, 1, rs2, 1, rd, 1,
                       0, insn, pc, npc, 0);
      end
      7'h2F: begin
        logic [4:0] f5 = insn[31:27];
        if (!(f3 == 3'd2 || f3 == 3'd3)) return illegal;
        if (!(f5 inside {5'h00, 5'h01, 5'h02, 5'h03, 5'h04, 5'h08, 5'h0C, 5'h10, 5'h14, 5'h18,
                         5'h1C})) return illegal;
        if (f5 == 5'h02 && rs2 != 0) return illegal;
        return make_op(`OOE_OPC_AMO, 6'(f5), f3 == 3'd2, 0, 0, rs1, 1, (f5 == 5'h02) ? 5'd0 : rs2,
                       f5 != 5'h02, rd, 1, 0, insn, pc, npc, 0);
      end
      7'h0F: begin
        if (f3 == 3'd0) return make_op(`OOE_OPC_FENCE, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, insn, pc,
                                       npc, 0);
        if (f3 == 3'd1) return make_op(`OOE_OPC_FENCE_I, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, insn,
                                       pc, npc, 0);
        return illegal;
      end
      7'h73: begin
        if (f3 == 3'd0) begin
          case (insn)
            32'h0000_0073: func = `OOE_SYS_ECALL;
            32'h0010_0073: func = `OOE_SYS_EBREAK;
            32'h3020_0073: func = `OOE_SYS_MRET;
            32'h1050_0073: func = `OOE_SYS_WFI;
            default: return illegal;
          endcase
          return make_op(`OOE_OPC_SYSTEM, func, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, insn, pc, npc, 0);
        end
        if (f3 == 3'd4) return illegal;
        return make_op(`OOE_OPC_CSR, 6'(f3), 0, 0, 0, rs1, !f3[2], 0, 0, rd, 1,
                       {20'b0, insn[31:20]}, insn, pc, npc, 0);
      end
      default: return illegal;
    endcase
  endfunction

  // PREDICTION
  function automatic logic [63:0] predict(logic [63:0] pc, logic [31:0] insn, int kind);
    logic [63:0] target;
    bit taken;
    int unsigned bht_index = int'(pc[9:2]);
    int unsigned btb_index = int'(pc[7:2]);
    bit noisy = noisy_percent != 0 && ($urandom % 100) < noisy_percent;
    case (kind)
      1: begin
        target = pc + {{51{insn[31]}}, insn[31], insn[7], insn[30:25], insn[11:8], 1'b0};
        taken = bht[bht_index] >= 2;
        if (noisy) taken = !taken;
        return taken ? target : pc + 4;
      end
      2: begin
        target = pc + {{43{insn[31]}}, insn[31], insn[19:12], insn[20], insn[30:21], 1'b0};
        return noisy ? pc + 4 : target;
      end
      3: begin
        if (jalr_miss_percent != 0 && ($urandom % 100) < jalr_miss_percent) return pc + 4;
        if (noisy) return pc + 64'(($urandom % 64) * 4) - 128;
        if (btb_valid[btb_index] && btb_pc[btb_index] == pc) return btb_target[btb_index];
        return pc + 4;
      end
      default: return pc + 4;
    endcase
  endfunction

  // Fetches down the predicted path into the queue.
  function automatic void fetch(int count);
    logic [31:0] insn;
    logic [63:0] npc;
    int kind;
    for (int i = 0; i < count && queue.size() < QUEUE_DEPTH && !fetch_halted; i++) begin
      if (fetch_pc[63:40] != 0 || !in_ram(fetch_pc, 4)) begin
        queue.push_back(make_op(`OOE_OPC_ILLEGAL, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 32'h0,
                                fetch_pc, fetch_pc + 4, 1));
        fetch_halted = 1;
        return;
      end
      insn = l2_read_word(fetch_pc);
      void'(decode(fetch_pc, insn, 0, kind));
      npc = predict(fetch_pc, insn, kind);
      queue.push_back(decode(fetch_pc, insn, npc, kind));
      fetch_pc = npc;
    end
  endfunction

  // DISPATCH AND REDIRECT
  always @(posedge clk) begin
    int accepted;
    if (!rst_n) begin
      queue.delete();
      fetch_pc = reset_pc;
      fetch_halted = 0;
      for (int i = 0; i < BHT_ENTRIES; i++) bht[i] = 2'd1;
      for (int i = 0; i < BTB_ENTRIES; i++) btb_valid[i] = 0;
      m_dispatch_valid <= '0;
      // The first cycle after reset presents ops, so the engine can be
      // checked for dispatch right out of reset.
      fetch(`OOE_WIDTH);
      present(0);
    end else begin
      accepted = 0;
      for (int i = 0; i < `OOE_WIDTH; i++)
        if (m_dispatch_valid[i] && m_dispatch_ready[i]) accepted = i + 1;
      for (int i = 0; i < accepted; i++) void'(queue.pop_front());
      ops_sent += accepted;

      // training
      if (s_branch_valid) begin
        int unsigned bht_index;
        int unsigned btb_index;
        bht_index = int'(s_branch_pc[9:2]);
        btb_index = int'(s_branch_pc[7:2]);
        if (s_branch_kind == 2'd0) begin
          if (s_branch_taken && bht[bht_index] != 2'd3) bht[bht_index]++;
          if (!s_branch_taken && bht[bht_index] != 2'd0) bht[bht_index]--;
        end else if (s_branch_kind == 2'd2) begin
          btb_valid[btb_index] = 1;
          btb_pc[btb_index] = s_branch_pc;
          btb_target[btb_index] = s_branch_target;
        end
      end

      if (s_redirect_valid) begin
        queue.delete();
        fetch_pc = s_redirect_pc;
        fetch_halted = 0;
        redirects++;
      end
      fetch(`OOE_WIDTH);
      present(1);
    end
  end

  // Presents the queue head as a prefix, or fewer ops on a stall cycle. The
  // last reset cycle never stalls, so the first cycle after reset always has
  // ops on the port.
  task automatic present(bit allow_stall);
    logic [`OOE_WIDTH-1:0] valid = '0;
    logic [`OOE_WIDTH*`OOE_DOP_W-1:0] ops = '0;
    int count = (queue.size() < `OOE_WIDTH) ? queue.size() : `OOE_WIDTH;
    if (allow_stall && stall_percent != 0 && ($urandom % 100) < stall_percent)
      count = $urandom % (count + 1);
    for (int i = 0; i < count; i++) begin
      valid[i] = 1;
      ops[i*`OOE_DOP_W+:`OOE_DOP_W] = queue[i];
    end
    m_dispatch_valid <= valid;
    m_dispatch_op <= ops;
  endtask

endmodule
