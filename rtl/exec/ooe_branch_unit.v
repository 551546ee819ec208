// Branch resolution on ALU0 with the per-checkpoint predicted next-pc table.
`include "ooe_defs.vh"

module ooe_branch_unit (
    input wire clk,
    input wire rst_n,

    // EXECUTE STAGE, a control op on ALU0
    input wire                  ex_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the control fields of the micro-op are read here.
    input wire [`OOE_MOP_W-1:0] ex_mop,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ `OOE_XLEN-1:0] ex_src1,
    input wire [ `OOE_XLEN-1:0] ex_src2,

    // RESULT IN EXECUTE
    output wire [`OOE_XLEN-1:0] ex_link,
    output wire                 ex_misaligned,
    output wire [`OOE_XLEN-1:0] ex_target,

    input wire [`OOE_BRMASK_W-1:0] ex_br_mask,

    // RECOVERY
    input wire                     flush_valid,
    input wire                     kill_valid,
    input wire [`OOE_BRMASK_W-1:0] kill_mask,
    input wire [`OOE_BRMASK_W-1:0] resolve_mask,

    // VIQ, checkpoints whose branch row was removed or reissued
    input wire [`OOE_NUM_CKPT-1:0] branch_verified,
    input wire [`OOE_NUM_CKPT-1:0] branch_reissued,

    // PREDICTION TABLE, dispatch stage
    input wire                   bru_write_valid,
    input wire [`OOE_CKPT_W-1:0] bru_write_ckpt,
    input wire [  `OOE_XLEN-1:0] bru_write_npc,

    // KILL AND RESOLVE BROADCAST
    output wire                      brk_kill_valid,
    output wire [ `OOE_BRMASK_W-1:0] brk_kill_mask,
    output wire [   `OOE_CKPT_W-1:0] brk_kill_ckpt,
    output wire [`OOE_ROB_IDX_W-1:0] brk_kill_rob,
    output wire [     `OOE_XLEN-1:0] brk_redirect_pc,
    output wire [ `OOE_BRMASK_W-1:0] brk_resolve_mask,
    output wire                      fire_pending,

    // BRANCH TRAINING
    output wire                 m_branch_valid,
    output wire [`OOE_XLEN-1:0] m_branch_pc,
    output wire                 m_branch_taken,
    output wire [`OOE_XLEN-1:0] m_branch_target,
    output wire                 m_branch_mispredict,
    output wire [          1:0] m_branch_kind
);

  localparam [1:0] KIND_BRANCH = 2'd0;
  localparam [1:0] KIND_JAL = 2'd1;
  localparam [1:0] KIND_JALR = 2'd2;

  // MOP FIELDS
  wire [`OOE_OPC_W-1:0] opc = ex_mop[`OOE_MOP_OPC_MSB:`OOE_MOP_OPC_LSB];
  wire [`OOE_FUNC_W-1:0] func = ex_mop[`OOE_MOP_FUNC_MSB:`OOE_MOP_FUNC_LSB];
  wire [31:0] imm = ex_mop[`OOE_MOP_IMM_MSB:`OOE_MOP_IMM_LSB];
  wire [`OOE_XLEN-1:0] pc = ex_mop[`OOE_MOP_PC_MSB:`OOE_MOP_PC_LSB];
  wire [`OOE_ROB_IDX_W-1:0] rob = ex_mop[`OOE_MOP_ROB_MSB:`OOE_MOP_ROB_LSB];
  wire [`OOE_CKPT_W-1:0] ckpt = ex_mop[`OOE_MOP_CKPT_MSB:`OOE_MOP_CKPT_LSB];
  wire [`OOE_XLEN-1:0] imm_ext = {{32{imm[31]}}, imm};

  wire is_jal = (opc == `OOE_OPC_JAL);
  wire is_jalr = (opc == `OOE_OPC_JALR);

  // PREDICTION TABLE AND CHECKPOINT STATE
  reg [`OOE_XLEN-1:0] pred_npc_reg[0:`OOE_NUM_CKPT-1];
  reg [`OOE_NUM_CKPT-1:0] resolved_reg;
  reg [`OOE_NUM_CKPT-1:0] verified_reg;
  reg [`OOE_NUM_CKPT-1:0] fired_reg;

  // HELD RESOLUTIONS, one per checkpoint
  reg [`OOE_NUM_CKPT-1:0] held_mispredict_reg;
  reg [`OOE_NUM_CKPT-1:0] held_kill_reg;
  reg [`OOE_NUM_CKPT-1:0] held_taken_reg;
  reg [1:0] held_kind_reg[0:`OOE_NUM_CKPT-1];
  reg [`OOE_XLEN-1:0] held_pc_reg[0:`OOE_NUM_CKPT-1];
  reg [`OOE_XLEN-1:0] held_target_reg[0:`OOE_NUM_CKPT-1];
  reg [`OOE_XLEN-1:0] held_redirect_reg[0:`OOE_NUM_CKPT-1];
  reg [`OOE_ROB_IDX_W-1:0] held_rob_reg[0:`OOE_NUM_CKPT-1];
  reg [`OOE_BRMASK_W-1:0] held_mask_reg[0:`OOE_NUM_CKPT-1];

  // DIRECTION
  wire equal = (ex_src1 == ex_src2);
  wire less_signed = $signed(ex_src1) < $signed(ex_src2);
  wire less_unsigned = ex_src1 < ex_src2;
  reg condition;

  always @(*) begin
    case (func)
      `OOE_BR_BEQ:  condition = equal;
      `OOE_BR_BNE:  condition = !equal;
      `OOE_BR_BLT:  condition = less_signed;
      `OOE_BR_BGE:  condition = !less_signed;
      `OOE_BR_BLTU: condition = less_unsigned;
      `OOE_BR_BGEU: condition = !less_unsigned;
      default:      condition = 1'b0;
    endcase
  end

  wire taken = is_jal || is_jalr || condition;

  // TARGET AND NEXT PC
  wire [`OOE_XLEN-1:0] target_sum = (is_jalr ? ex_src1 : pc) + imm_ext;
  wire [`OOE_XLEN-1:0] target = {target_sum[`OOE_XLEN-1:1], target_sum[0] & !is_jalr};
  wire [`OOE_XLEN-1:0] link = pc + 64'd4;
  wire [`OOE_XLEN-1:0] predicted = pred_npc_reg[ckpt];
  wire miss_taken = (target != predicted);
  wire miss_fallthrough = (link != predicted);
  wire mispredict = taken ? miss_taken : miss_fallthrough;
  wire misaligned = taken && (target[1:0] != 2'b00);
  wire [1:0] kind = is_jal ? KIND_JAL : (is_jalr ? KIND_JALR : KIND_BRANCH);

  // A target fault takes no redirect, and its checkpoint is released as if predicted right
  // because the trap at the head flushes the younger ops anyway. A branch that executes
  // after its row is removed fires at once. One that executes first is held here until
  // the VIQ removes its row, and a reissue of the row drops it. Held branches fire
  // before the executing one, which is then held in turn, so none can starve.
  wire verified_now = verified_reg[ckpt] || branch_verified[ckpt];

  integer entry;
  reg [`OOE_NUM_CKPT-1:0] entry_killed;
  reg [`OOE_NUM_CKPT-1:0] held_ready;
  reg held_fire;
  reg [`OOE_CKPT_W-1:0] held_ckpt;

  always @(*) begin
    held_fire = 1'b0;
    held_ckpt = {`OOE_CKPT_W{1'b0}};
    for (entry = 0; entry < `OOE_NUM_CKPT; entry = entry + 1) begin
      entry_killed[entry] = kill_valid &&
          ((held_mask_reg[entry] & kill_mask) != {`OOE_BRMASK_W{1'b0}});
      held_ready[entry] = resolved_reg[entry] && !fired_reg[entry] &&
          (verified_reg[entry] || branch_verified[entry]) && !branch_reissued[entry] &&
          !entry_killed[entry];
    end
    for (entry = `OOE_NUM_CKPT - 1; entry >= 0; entry = entry - 1) begin
      if (held_ready[entry]) begin
        held_fire = 1'b1;
        held_ckpt = entry[`OOE_CKPT_W-1:0];
      end
    end
  end

  wire ex_fire = ex_valid && verified_now && !held_fire;
  wire fire = !flush_valid && (held_fire || ex_fire);
  wire [`OOE_CKPT_W-1:0] fire_ckpt = held_fire ? held_ckpt : ckpt;
  wire fire_kill = held_fire ? held_kill_reg[held_ckpt] : (mispredict && !misaligned);
  wire kill_next = fire && fire_kill;
  wire resolve_next = fire && !fire_kill;

  always @(posedge clk) begin
    if (bru_write_valid) pred_npc_reg[bru_write_ckpt] <= bru_write_npc;
  end

  // CHECKPOINT STATE NEXT
  reg [`OOE_NUM_CKPT-1:0] resolved_next;
  reg [`OOE_NUM_CKPT-1:0] verified_next;
  reg [`OOE_NUM_CKPT-1:0] fired_next;

  always @(*) begin
    for (entry = 0; entry < `OOE_NUM_CKPT; entry = entry + 1) begin
      resolved_next[entry] = resolved_reg[entry];
      verified_next[entry] = verified_reg[entry];
      fired_next[entry]    = fired_reg[entry];
      if (bru_write_valid && (bru_write_ckpt == entry[`OOE_CKPT_W-1:0])) begin
        resolved_next[entry] = 1'b0;
        verified_next[entry] = 1'b0;
        fired_next[entry]    = 1'b0;
      end else begin
        if (branch_reissued[entry]) begin
          resolved_next[entry] = 1'b0;
        end else if (ex_valid && (ckpt == entry[`OOE_CKPT_W-1:0])) begin
          resolved_next[entry] = 1'b1;
        end else if (entry_killed[entry]) begin
          resolved_next[entry] = 1'b0;
        end
        if (branch_verified[entry]) begin
          verified_next[entry] = 1'b1;
        end
        if (fire && (fire_ckpt == entry[`OOE_CKPT_W-1:0])) begin
          fired_next[entry] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush_valid) begin
      resolved_reg <= {`OOE_NUM_CKPT{1'b0}};
      verified_reg <= {`OOE_NUM_CKPT{1'b0}};
      fired_reg    <= {`OOE_NUM_CKPT{1'b0}};
    end else begin
      resolved_reg <= resolved_next;
      verified_reg <= verified_next;
      fired_reg    <= fired_next;
    end
  end

  // A removed branch that has not fired holds retirement, because its kill would
  // come after the wrong path behind it had retired.
  reg fire_pending_reg;

  always @(posedge clk) begin
    if (!rst_n || flush_valid) fire_pending_reg <= 1'b0;
    else fire_pending_reg <= (resolved_next & verified_next & ~fired_next) != {`OOE_NUM_CKPT{1'b0}};
  end

  assign fire_pending = fire_pending_reg;

  // held fields, written by an execution that does not fire at once
  always @(posedge clk) begin
    for (entry = 0; entry < `OOE_NUM_CKPT; entry = entry + 1) begin
      if (ex_valid && !ex_fire && (ckpt == entry[`OOE_CKPT_W-1:0])) begin
        held_mispredict_reg[entry] <= mispredict;
        held_kill_reg[entry]       <= mispredict && !misaligned;
        held_taken_reg[entry]      <= taken;
        held_kind_reg[entry]       <= kind;
        held_pc_reg[entry]         <= pc;
        held_target_reg[entry]     <= target;
        held_redirect_reg[entry]   <= taken ? target : link;
        held_rob_reg[entry]        <= rob;
        held_mask_reg[entry]       <= ex_br_mask & ~resolve_mask;
      end else if (resolved_reg[entry]) begin
        held_mask_reg[entry] <= held_mask_reg[entry] & ~resolve_mask;
      end
    end
  end

  // BROADCAST REGISTERS
  reg kill_valid_reg;
  reg resolve_valid_reg;
  reg [`OOE_CKPT_W-1:0] ckpt_reg;
  reg [`OOE_ROB_IDX_W-1:0] rob_reg;
  reg [`OOE_XLEN-1:0] redirect_pc_reg;
  reg branch_valid_reg;
  reg [`OOE_XLEN-1:0] branch_pc_reg;
  reg branch_taken_reg;
  reg [`OOE_XLEN-1:0] branch_target_reg;
  reg branch_mispredict_reg;
  reg [1:0] branch_kind_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      kill_valid_reg <= 1'b0;
      resolve_valid_reg <= 1'b0;
      branch_valid_reg <= 1'b0;
    end else begin
      kill_valid_reg <= kill_next;
      resolve_valid_reg <= resolve_next;
      branch_valid_reg <= fire;
    end
  end

  always @(posedge clk) begin
    if (ex_fire && !flush_valid) begin
      ckpt_reg <= ckpt;
      rob_reg <= rob;
      redirect_pc_reg <= taken ? target : link;
      branch_pc_reg <= pc;
      branch_taken_reg <= taken;
      branch_target_reg <= target;
      branch_mispredict_reg <= mispredict;
      branch_kind_reg <= kind;
    end else if (fire) begin
      ckpt_reg <= held_ckpt;
      rob_reg <= held_rob_reg[held_ckpt];
      redirect_pc_reg <= held_redirect_reg[held_ckpt];
      branch_pc_reg <= held_pc_reg[held_ckpt];
      branch_taken_reg <= held_taken_reg[held_ckpt];
      branch_target_reg <= held_target_reg[held_ckpt];
      branch_mispredict_reg <= held_mispredict_reg[held_ckpt];
      branch_kind_reg <= held_kind_reg[held_ckpt];
    end
  end

  // OUTPUTS, the commit-time flush wins over a branch broadcast
  wire [`OOE_BRMASK_W-1:0] ckpt_onehot = {{(`OOE_BRMASK_W - 1) {1'b0}}, 1'b1} << ckpt_reg;

  assign ex_link = link;
  assign ex_misaligned = misaligned;
  assign ex_target = target;
  assign brk_kill_valid = kill_valid_reg && !flush_valid;
  assign brk_kill_mask = ckpt_onehot & {`OOE_BRMASK_W{brk_kill_valid}};
  assign brk_kill_ckpt = ckpt_reg;
  assign brk_kill_rob = rob_reg;
  assign brk_redirect_pc = redirect_pc_reg;
  assign brk_resolve_mask = ckpt_onehot & {`OOE_BRMASK_W{resolve_valid_reg && !flush_valid}};
  assign m_branch_valid = branch_valid_reg && !flush_valid;
  assign m_branch_pc = branch_pc_reg;
  assign m_branch_taken = branch_taken_reg;
  assign m_branch_target = branch_target_reg;
  assign m_branch_mispredict = branch_mispredict_reg;
  assign m_branch_kind = branch_kind_reg;

endmodule
