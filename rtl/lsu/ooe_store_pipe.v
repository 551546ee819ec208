// Store pipeline: address generation, store-queue write, traps and completion.
`include "ooe_defs.vh"

module ooe_store_pipe #(
    parameter NUM_TAGS = 16
) (
    input wire clk,
    input wire rst_n,

    // ADDRESS STAGE, P6
    input wire                     ex_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   `OOE_MOP_W-1:0] ex_mop,      // only the memory fields are used here
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`OOE_BRMASK_W-1:0] ex_br_mask,
    input wire [    `OOE_XLEN-1:0] ex_src1,
    input wire [    `OOE_XLEN-1:0] ex_src2,
    input wire [     NUM_TAGS-1:0] ex_vector,

    // TAG BROADCAST
    input wire [NUM_TAGS-1:0] tag_clear,
    input wire [NUM_TAGS-1:0] tag_misspeculate,

    // RECOVERY
    input wire                     flush_valid,
    input wire                     kill_valid,
    input wire [`OOE_BRMASK_W-1:0] kill_mask,
    input wire [`OOE_BRMASK_W-1:0] resolve_mask,

    // STORE-QUEUE WRITE
    output wire                     sq_write_valid,
    output wire [`OOE_SQ_IDX_W-1:0] sq_write_idx,
    output wire [ `OOE_PADDR_W-1:0] sq_write_addr,
    output wire [    `OOE_XLEN-1:0] sq_write_data,
    output wire [              7:0] sq_write_mask,
    output wire [              1:0] sq_write_size,
    output wire                     sq_write_write,
    output wire [     NUM_TAGS-1:0] sq_write_vector,
    output wire                     sq_write_data_wait,

    // ORDERING CHECK, the cycle after the store-queue write
    output wire                     check_valid,
    output wire [`OOE_SQ_IDX_W-1:0] check_sq,
    output wire [ `OOE_PADDR_W-4:0] check_word,
    output wire [              7:0] check_mask,
    output wire [    `OOE_XLEN-1:0] check_pc,

    // SC AND AMO HANDOFF to the atomic unit
    output wire                      atomic_valid,
    output wire [   `OOE_FUNC_W-1:0] atomic_func,
    output wire                      atomic_word,
    output wire [`OOE_ROB_IDX_W-1:0] atomic_rob,
    output wire [   `OOE_PREG_W-1:0] atomic_dst,
    output wire                      atomic_dst_valid,
    output wire [  `OOE_PADDR_W-1:0] atomic_addr,
    output wire [     `OOE_XLEN-1:0] atomic_data,
    output wire [ `OOE_SQ_IDX_W-1:0] atomic_sq,
    output wire [ `OOE_BRMASK_W-1:0] atomic_br_mask,

    // COMPLETION
    output wire                      cmpl_valid,
    output wire [`OOE_ROB_IDX_W-1:0] cmpl_rob,
    output wire                      cmpl_exc,
    output wire [  `OOE_CAUSE_W-1:0] cmpl_cause,
    output wire [     `OOE_XLEN-1:0] cmpl_tval
);

  // DECODE
  wire [`OOE_OPC_W-1:0] opc = ex_mop[`OOE_MOP_OPC_MSB:`OOE_MOP_OPC_LSB];
  wire [`OOE_FUNC_W-1:0] func = ex_mop[`OOE_MOP_FUNC_MSB:`OOE_MOP_FUNC_LSB];
  wire word = ex_mop[`OOE_MOP_WORD];
  wire [31:0] imm = ex_mop[`OOE_MOP_IMM_MSB:`OOE_MOP_IMM_LSB];
  wire is_store = opc == `OOE_OPC_STORE;
  wire is_atomic = opc == `OOE_OPC_AMO;

  // ADDRESS AND CHECKS
  wire [`OOE_XLEN-1:0] offset = is_store ? {{32{imm[31]}}, imm} : {`OOE_XLEN{1'b0}};
  wire [`OOE_XLEN-1:0] addr = ex_src1 + offset;
  wire [1:0] size = is_store ? func[1:0] : (word ? 2'd2 : 2'd3);

  reg misaligned;
  always @(*) begin
    case (size)
      2'd0:    misaligned = 1'b0;
      2'd1:    misaligned = addr[0];
      2'd2:    misaligned = addr[1:0] != 2'b00;
      default: misaligned = addr[2:0] != 3'b000;
    endcase
  end

  wire out_of_range = addr[`OOE_XLEN-1:`OOE_PADDR_W] != {(`OOE_XLEN - `OOE_PADDR_W) {1'b0}};
  wire exc = misaligned || out_of_range;
  wire [`OOE_CAUSE_W-1:0] cause = misaligned ? `OOE_EXC_STORE_MISALIGNED : `OOE_EXC_STORE_ACCESS;

  reg [7:0] size_mask;
  reg [`OOE_XLEN-1:0] data_sized;
  always @(*) begin
    case (size)
      2'd0: begin
        size_mask  = 8'h01;
        data_sized = {56'd0, ex_src2[7:0]};
      end
      2'd1: begin
        size_mask  = 8'h03;
        data_sized = {48'd0, ex_src2[15:0]};
      end
      2'd2: begin
        size_mask  = 8'h0f;
        data_sized = {32'd0, ex_src2[31:0]};
      end
      default: begin
        size_mask  = 8'hff;
        data_sized = ex_src2;
      end
    endcase
  end

  // STORE-QUEUE WRITE, a trapping op leaves an entry that overlaps nothing
  // An SC or AMO writes its address here and its data later from the atomic
  // unit, so younger loads to its word wait for it and it takes part in the
  // ordering check like a store.
  wire plain = ex_valid && is_store;
  wire trap = ex_valid && (is_store || is_atomic) && exc;
  wire atomic_early = ex_valid && is_atomic && !exc;
  wire addr_write = plain || trap || atomic_early;

  assign sq_write_valid     = addr_write;
  assign sq_write_idx       = ex_mop[`OOE_MOP_SQ_MSB:`OOE_MOP_SQ_LSB];
  assign sq_write_addr      = addr[`OOE_PADDR_W-1:0];
  assign sq_write_data      = data_sized << {addr[2:0], 3'b000};
  assign sq_write_mask      = exc ? 8'd0 : size_mask << addr[2:0];
  assign sq_write_size      = size;
  assign sq_write_write     = !exc;
  assign sq_write_data_wait = atomic_early;
  assign sq_write_vector    = ex_vector;

  assign atomic_valid       = ex_valid && is_atomic && !exc;
  assign atomic_func        = func;
  assign atomic_word        = word;
  assign atomic_rob         = ex_mop[`OOE_MOP_ROB_MSB:`OOE_MOP_ROB_LSB];
  assign atomic_dst         = ex_mop[`OOE_MOP_DST_MSB:`OOE_MOP_DST_LSB];
  assign atomic_dst_valid   = ex_mop[`OOE_MOP_DST_VALID];
  assign atomic_addr        = addr[`OOE_PADDR_W-1:0];
  assign atomic_data        = ex_src2;
  assign atomic_sq          = ex_mop[`OOE_MOP_SQ_MSB:`OOE_MOP_SQ_LSB];
  assign atomic_br_mask     = ex_br_mask;

  // CHECK STAGE
  reg check_valid_reg;
  reg done_valid_reg;
  reg [`OOE_ROB_IDX_W-1:0] done_rob_reg;
  reg done_exc_reg;
  reg [`OOE_CAUSE_W-1:0] done_cause_reg;
  reg [`OOE_XLEN-1:0] done_tval_reg;
  reg [`OOE_BRMASK_W-1:0] done_br_mask_reg;
  reg [NUM_TAGS-1:0] done_vector_reg;
  reg [`OOE_SQ_IDX_W-1:0] check_sq_reg;
  reg [`OOE_PADDR_W-4:0] check_word_reg;
  reg [7:0] check_mask_reg;
  reg [`OOE_XLEN-1:0] check_pc_reg;

  wire ex_killed = flush_valid ||
      (kill_valid && ((ex_br_mask & kill_mask) != {`OOE_BRMASK_W{1'b0}}));
  wire done_killed = flush_valid ||
      (kill_valid && ((done_br_mask_reg & kill_mask) != {`OOE_BRMASK_W{1'b0}})) ||
      ((done_vector_reg & tag_misspeculate) != {NUM_TAGS{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg  <= 1'b0;
      check_valid_reg <= 1'b0;
    end else begin
      done_valid_reg  <= (plain || trap) && !ex_killed;
      check_valid_reg <= (plain || atomic_early) && !exc && !ex_killed;
    end
  end

  always @(posedge clk) begin
    if (addr_write) begin
      done_rob_reg <= ex_mop[`OOE_MOP_ROB_MSB:`OOE_MOP_ROB_LSB];
      done_exc_reg <= exc;
      done_cause_reg <= cause;
      done_tval_reg <= addr;
      check_sq_reg <= ex_mop[`OOE_MOP_SQ_MSB:`OOE_MOP_SQ_LSB];
      check_word_reg <= addr[`OOE_PADDR_W-1:3];
      check_mask_reg <= size_mask << addr[2:0];
      check_pc_reg <= ex_mop[`OOE_MOP_PC_MSB:`OOE_MOP_PC_LSB];
      done_vector_reg <= ex_vector;
    end
    if (addr_write || (|resolve_mask)) begin
      done_br_mask_reg <= (addr_write ? ex_br_mask : done_br_mask_reg) & ~resolve_mask;
    end
  end

  assign check_valid = check_valid_reg && !done_killed;
  assign check_sq    = check_sq_reg;
  assign check_word  = check_word_reg;
  assign check_mask  = check_mask_reg;
  assign check_pc    = check_pc_reg;

  // COMPLETION STAGE
  // The store completes a cycle after its check, together with the mark of
  // any load that the check finds, so no younger load can retire before its mark.
  reg cmpl_valid_reg;
  reg [`OOE_ROB_IDX_W-1:0] cmpl_rob_reg;
  reg cmpl_exc_reg;
  reg [`OOE_CAUSE_W-1:0] cmpl_cause_reg;
  reg [`OOE_XLEN-1:0] cmpl_tval_reg;
  reg [`OOE_BRMASK_W-1:0] cmpl_br_mask_reg;
  reg [NUM_TAGS-1:0] cmpl_vector_reg;

  wire cmpl_killed = flush_valid ||
      (kill_valid && ((cmpl_br_mask_reg & kill_mask) != {`OOE_BRMASK_W{1'b0}})) ||
      ((cmpl_vector_reg & tag_misspeculate) != {NUM_TAGS{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) cmpl_valid_reg <= 1'b0;
    else cmpl_valid_reg <= done_valid_reg && !done_killed;
  end

  always @(posedge clk) begin
    if (done_valid_reg) begin
      cmpl_rob_reg   <= done_rob_reg;
      cmpl_exc_reg   <= done_exc_reg;
      cmpl_cause_reg <= done_cause_reg;
      cmpl_tval_reg  <= done_tval_reg;
    end
    if (done_valid_reg || (|resolve_mask)) begin
      cmpl_br_mask_reg <= (done_valid_reg ? done_br_mask_reg : cmpl_br_mask_reg) & ~resolve_mask;
    end
    if (done_valid_reg || cmpl_valid_reg) begin
      cmpl_vector_reg <= (done_valid_reg ? done_vector_reg : cmpl_vector_reg) & ~tag_clear;
    end
  end

  assign cmpl_valid = cmpl_valid_reg && !cmpl_killed;
  assign cmpl_rob   = cmpl_rob_reg;
  assign cmpl_exc   = cmpl_exc_reg;
  assign cmpl_cause = cmpl_cause_reg;
  assign cmpl_tval  = cmpl_tval_reg;

endmodule
