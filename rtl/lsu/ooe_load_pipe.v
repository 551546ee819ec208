// Load pipeline: source select, address stage, DC1 search and announcement, DC2 align, result bus.
`include "ooe_defs.vh"

module ooe_load_pipe #(
    parameter NUM_TAGS = 16,
    parameter TAG_W    = $clog2(NUM_TAGS)
) (
    input wire clk,
    input wire rst_n,

    // ADDRESS STAGE, P5
    input wire                     ex_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   `OOE_MOP_W-1:0] ex_mop,        // only the memory fields are used here
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`OOE_BRMASK_W-1:0] ex_br_mask,
    input wire [    `OOE_XLEN-1:0] ex_src1,
    input wire                     ex_own_valid,
    input wire [        TAG_W-1:0] ex_own_tag,
    input wire [     NUM_TAGS-1:0] ex_vector,

    // TAG BROADCASTS AND THE LOAD ROW'S SELECT, register-read stage
    input wire [NUM_TAGS-1:0] tag_clear,
    input wire [NUM_TAGS-1:0] tag_misspeculate,
    input wire                issue_own_valid,
    input wire [   TAG_W-1:0] issue_own_tag,

    // RECOVERY
    input wire                     flush_valid,
    input wire                     kill_valid,
    input wire [`OOE_BRMASK_W-1:0] kill_mask,
    input wire [`OOE_BRMASK_W-1:0] resolve_mask,

    // SLOT RESERVATION
    input  wire dc_starve,
    output wire load_select_inhibit,

    // REPLAY PICK from the load queue
    input  wire                      pick_valid,
    input  wire [ `OOE_LQ_IDX_W-1:0] pick_idx,
    input  wire [`OOE_ROB_IDX_W-1:0] pick_rob,
    input  wire [   `OOE_PREG_W-1:0] pick_dst,
    input  wire                      pick_dst_valid,
    input  wire [               2:0] pick_func,
    input  wire [ `OOE_SQ_IDX_W-1:0] pick_sq,
    input  wire                      pick_sq_full,
    input  wire [  `OOE_PADDR_W-1:0] pick_addr,
    input  wire [ `OOE_BRMASK_W-1:0] pick_br_mask,
    input  wire                      pick_fault,
    input  wire [      NUM_TAGS-1:0] pick_vector,
    output wire                      replay_take,
    input  wire [ `OOE_LQ_DEPTH-1:0] sq_full_flags,

    // PREDICTED ACCESS from the load queue
    input  wire                        access_valid,
    input  wire [   `OOE_LQ_IDX_W-1:0] access_idx,
    input  wire [    `OOE_PADDR_W-1:0] access_addr,
    input  wire [                 2:0] access_func,
    input  wire [     `OOE_PREG_W-1:0] access_dst,
    input  wire [           TAG_W-1:0] access_tag,
    input  wire [   `OOE_SQ_IDX_W-1:0] access_sq,
    input  wire                        access_sq_full,
    input  wire [   `OOE_BRMASK_W-1:0] access_br_mask,
    input  wire                        access_fill_allow,
    output wire                        access_take,
    output wire                        access_done_valid,
    output wire [   `OOE_LQ_IDX_W-1:0] access_done_idx,
    output wire                        access_done_deliver,
    output wire                        access_flush,
    output wire [`OOE_LAP_ENTRY_W-1:0] access_flush_entry,

    // VERIFYING ISSUE LOOKUP
    output wire [`OOE_LQ_IDX_W-1:0] check_idx,
    input  wire                     check_predicted,
    input  wire                     check_delivered,
    input  wire                     check_stale,
    input  wire                     check_dropped,
    input  wire                     check_lap_valid,
    input  wire [ `OOE_PADDR_W-1:0] check_lap_addr,

    // ATOMIC REQUEST
    input  wire                      request_valid,
    input  wire                      request_pending,
    input  wire [`OOE_ROB_IDX_W-1:0] request_rob,
    input  wire [   `OOE_PREG_W-1:0] request_dst,
    input  wire                      request_dst_valid,
    input  wire                      request_word,
    input  wire                      request_lr,
    input  wire                      request_sc,
    input  wire                      request_sc_success,
    input  wire [  `OOE_PADDR_W-1:0] request_addr,
    input  wire [ `OOE_BRMASK_W-1:0] request_br_mask,
    input  wire                      request_fault,
    output wire                      request_take,

    // LOAD-QUEUE WRITE at the address stage
    output wire                      ag_write_valid,
    output wire [ `OOE_LQ_IDX_W-1:0] ag_write_idx,
    output wire                      ag_write_atomic,
    output wire [`OOE_ROB_IDX_W-1:0] ag_write_rob,
    output wire [   `OOE_PREG_W-1:0] ag_write_dst,
    output wire                      ag_write_dst_valid,
    output wire [               2:0] ag_write_func,
    output wire [ `OOE_SQ_IDX_W-1:0] ag_write_sq,
    output wire [  `OOE_PADDR_W-1:0] ag_write_addr,
    output wire [ `OOE_BRMASK_W-1:0] ag_write_br_mask,
    output wire [     `OOE_XLEN-1:0] ag_write_pc,
    output wire [      NUM_TAGS-1:0] ag_write_vector,

    // LR HANDOFF to the atomic unit
    output wire lr_capture_valid,

    // STORE-QUEUE SEARCH, DC1
    output wire [ `OOE_PADDR_W-4:0] search_word,
    output wire [              7:0] search_mask,
    output wire [`OOE_SQ_IDX_W-1:0] search_sq,
    output wire                     search_sq_full,
    output wire                     search_none,
    output wire [`OOE_LQ_IDX_W-1:0] search_lq,
    input  wire                     search_older_known,
    input  wire                     search_hit,
    input  wire                     search_full,
    input  wire                     search_store_empty,
    input  wire [`OOE_SQ_IDX_W-1:0] search_idx,
    input  wire [    `OOE_XLEN-1:0] search_data,

    // LOAD-QUEUE OUTCOME, DC2
    output wire                     update_valid,
    output wire [`OOE_LQ_IDX_W-1:0] update_idx,
    output wire                     update_done,
    output wire                     update_sta,
    output wire                     update_fill,
    output wire                     update_mshr_wait,
    output wire                     update_drain,
    output wire                     update_block,
    output wire [              3:0] update_mshr,
    output wire [`OOE_SQ_IDX_W-1:0] update_store,

    // ATOMIC OUTCOME
    output wire                 outcome_valid,
    output wire                 result_valid,
    output wire                 result_exc,
    output wire [`OOE_XLEN-1:0] result_old,

    // DATA CACHE LOAD PORT
    output wire                        dc_load_valid,
    output wire [    `OOE_PADDR_W-1:0] dc_load_addr,
    output wire                        dc_load_no_fill,
    input  wire                        dc_load_dc1_hit,
    input  wire                        dc_load_resp_valid,
    input  wire [`OOE_DC_STATUS_W-1:0] dc_load_resp_status,
    input  wire [       `OOE_XLEN-1:0] dc_load_resp_data,
    input  wire [                 3:0] dc_load_resp_mshr,
    input  wire                        dc_fill_valid,
    input  wire [                 3:0] dc_fill_mshr,
    input  wire                        dc_mshr_free,

    // RESULT BUS, ANNOUNCEMENT AND COMPLETION
    output wire                      wb_valid,
    output wire                      wb_forward,      // before this cycle's kill, for the bypass
    output wire [   `OOE_PREG_W-1:0] wb_preg,
    output wire [     `OOE_XLEN-1:0] wb_data,
    output wire                      announce_valid,
    output wire [   `OOE_PREG_W-1:0] announce_preg,
    output wire                      report_valid,
    output wire                      report_pass,
    output wire [         TAG_W-1:0] report_tag,
    output wire                      cmpl_valid,
    output wire [`OOE_ROB_IDX_W-1:0] cmpl_rob,
    output wire                      cmpl_exc,
    output wire [  `OOE_CAUSE_W-1:0] cmpl_cause,
    output wire [     `OOE_XLEN-1:0] cmpl_tval,

    // PREDICTOR TRAINING, DC1
    output wire                     lap_train_valid,
    output wire [    `OOE_XLEN-1:0] lap_train_pc,
    output wire [ `OOE_PADDR_W-1:0] lap_train_addr,
    output wire [`OOE_LQ_IDX_W-1:0] lap_train_lq_index,
    output wire                     hit_train_valid,
    output wire [    `OOE_XLEN-1:0] hit_train_pc,
    output wire                     hit_train_hit,
    output wire                     train_speculated,
    output wire                     train_predicted,
    output wire                     addr_train_valid,
    output wire [    `OOE_XLEN-1:0] addr_train_pc,
    output wire                     addr_train_correct
);

  localparam BRMASK_ZERO = {`OOE_BRMASK_W{1'b0}};
  localparam VECTOR_ZERO = {NUM_TAGS{1'b0}};

  function automatic is_killed;
    input [`OOE_BRMASK_W-1:0] mask;
    input flush;
    input kill;
    input [`OOE_BRMASK_W-1:0] kill_bits;
    begin
      is_killed = flush || (kill && ((mask & kill_bits) != BRMASK_ZERO));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // SLOT RESERVATION
  // ---------------------------------------------------------------------------
  wire slot_starve;
  wire slot_atomic;

  ooe_load_slot_reserve u_slot_reserve (
      .clk                (clk),
      .rst_n              (rst_n),
      .dc_starve          (dc_starve),
      .pick_valid         (pick_valid),
      .request_pending    (request_pending),
      .load_select_inhibit(load_select_inhibit),
      .slot_starve        (slot_starve),
      .slot_atomic        (slot_atomic)
  );

  // ---------------------------------------------------------------------------
  // ADDRESS STAGE
  // ---------------------------------------------------------------------------
  wire [`OOE_OPC_W-1:0] ex_opc = ex_mop[`OOE_MOP_OPC_MSB:`OOE_MOP_OPC_LSB];
  wire [2:0] ex_func = ex_mop[`OOE_MOP_FUNC_LSB+2:`OOE_MOP_FUNC_LSB];
  wire [31:0] ex_imm = ex_mop[`OOE_MOP_IMM_MSB:`OOE_MOP_IMM_LSB];
  wire [`OOE_LQ_IDX_W-1:0] ex_lq = ex_mop[`OOE_MOP_LQ_MSB:`OOE_MOP_LQ_LSB];
  wire ex_load = ex_valid && ex_opc == `OOE_OPC_LOAD;
  wire ex_lr = ex_valid && ex_opc == `OOE_OPC_AMO;

  // queue-issued address and checks, misaligned before out of range
  wire [`OOE_XLEN-1:0] ex_offset = ex_load ? {{32{ex_imm[31]}}, ex_imm} : {`OOE_XLEN{1'b0}};
  wire [`OOE_XLEN-1:0] ex_addr = ex_src1 + ex_offset;
  wire [2:0] ex_mem_func = ex_load ? ex_func : {1'b0, ex_mop[`OOE_MOP_WORD] ? 2'd2 : 2'd3};

  reg ex_misaligned;
  always @(*) begin
    case (ex_mem_func[1:0])
      2'd0:    ex_misaligned = 1'b0;
      2'd1:    ex_misaligned = ex_addr[0];
      2'd2:    ex_misaligned = ex_addr[1:0] != 2'b00;
      default: ex_misaligned = ex_addr[2:0] != 3'b000;
    endcase
  end

  wire ex_out_of_range = ex_addr[`OOE_XLEN-1:`OOE_PADDR_W] != {(`OOE_XLEN - `OOE_PADDR_W) {1'b0}};
  wire ex_exc = ex_misaligned || ex_out_of_range;
  wire ex_in_pipe = ex_load || (ex_lr && ex_exc);
  wire ex_vector_kill = (ex_vector & tag_misspeculate) != VECTOR_ZERO;

  // verifying issue of a predicted load
  wire ex_match = check_lap_valid && !ex_exc && ex_addr[`OOE_PADDR_W-1:0] == check_lap_addr;
  wire ex_predicted = ex_load && check_predicted;
  wire ex_skip = ex_predicted && check_delivered && !check_stale && ex_match;

  // source select: queue-issued load, replay, predicted access, atomic
  wire slot_free = !ex_in_pipe && !slot_starve;
  wire replay_ok = pick_valid && !is_killed(pick_br_mask, flush_valid, kill_valid, kill_mask);
  wire access_ok = access_valid && !is_killed(access_br_mask, flush_valid, kill_valid, kill_mask);
  wire atomic_first = request_valid && slot_atomic;
  wire take_replay = slot_free && replay_ok && !atomic_first;
  wire take_access = slot_free && access_ok && !take_replay && !atomic_first;
  wire take_atomic = slot_free && request_valid && !take_replay && !take_access;
  wire ag_valid = ex_in_pipe || take_replay || take_access || take_atomic;

  reg ag_atomic;
  reg ag_sc;
  reg ag_sc_success;
  reg [`OOE_LQ_IDX_W-1:0] ag_lq;
  reg [`OOE_ROB_IDX_W-1:0] ag_rob;
  reg [`OOE_PREG_W-1:0] ag_dst;
  reg ag_dst_valid;
  reg [2:0] ag_func;
  reg [`OOE_XLEN-1:0] ag_addr;
  reg [`OOE_SQ_IDX_W-1:0] ag_sq;
  reg ag_sq_full;
  reg [`OOE_BRMASK_W-1:0] ag_br_mask;
  reg ag_exc;
  reg ag_fault;
  reg [`OOE_CAUSE_W-1:0] ag_cause;
  reg [NUM_TAGS-1:0] ag_vector;
  reg [TAG_W-1:0] ag_own_tag;

  always @(*) begin
    ag_atomic     = 1'b0;
    ag_sc         = 1'b0;
    ag_sc_success = 1'b0;
    ag_lq         = ex_lq;
    ag_rob        = ex_mop[`OOE_MOP_ROB_MSB:`OOE_MOP_ROB_LSB];
    ag_dst        = ex_mop[`OOE_MOP_DST_MSB:`OOE_MOP_DST_LSB];
    ag_dst_valid  = ex_mop[`OOE_MOP_DST_VALID];
    ag_func       = ex_mem_func;
    ag_addr       = ex_addr;
    ag_sq         = ex_mop[`OOE_MOP_SQ_MSB:`OOE_MOP_SQ_LSB];
    ag_sq_full    = sq_full_flags[ex_lq];
    ag_br_mask    = ex_br_mask;
    ag_exc        = ex_exc;
    ag_fault      = 1'b0;
    ag_cause      = ex_misaligned ? `OOE_EXC_LOAD_MISALIGNED : `OOE_EXC_LOAD_ACCESS;
    ag_vector     = ex_vector;
    ag_own_tag    = ex_own_tag;
    if (!ex_in_pipe && take_replay) begin
      ag_lq        = pick_idx;
      ag_rob       = pick_rob;
      ag_dst       = pick_dst;
      ag_dst_valid = pick_dst_valid;
      ag_func      = pick_func;
      ag_addr      = {{(`OOE_XLEN - `OOE_PADDR_W) {1'b0}}, pick_addr};
      ag_sq        = pick_sq;
      ag_sq_full   = pick_sq_full;
      ag_br_mask   = pick_br_mask;
      ag_exc       = 1'b0;
      ag_fault     = pick_fault;
      ag_cause     = `OOE_EXC_LOAD_ACCESS;
      ag_vector    = pick_vector;
    end else if (!ex_in_pipe && take_access) begin
      ag_lq        = access_idx;
      ag_dst       = access_dst;
      ag_dst_valid = access_dst != {`OOE_PREG_W{1'b0}};
      ag_func      = access_func;
      ag_addr      = {{(`OOE_XLEN - `OOE_PADDR_W) {1'b0}}, access_addr};
      ag_sq        = access_sq;
      ag_sq_full   = access_sq_full;
      ag_br_mask   = access_br_mask;
      ag_exc       = 1'b0;
      ag_cause     = `OOE_EXC_LOAD_ACCESS;
      ag_vector    = VECTOR_ZERO;
      ag_own_tag   = access_tag;
    end else if (!ex_in_pipe) begin
      ag_atomic     = 1'b1;
      ag_sc         = request_sc;
      ag_sc_success = request_sc_success;
      ag_rob        = request_rob;
      ag_dst        = request_dst;
      ag_dst_valid  = request_dst_valid;
      ag_func       = {1'b0, request_word ? 2'd2 : 2'd3};
      ag_addr       = {{(`OOE_XLEN - `OOE_PADDR_W) {1'b0}}, request_addr};
      ag_br_mask    = request_br_mask;
      ag_exc        = 1'b0;
      ag_fault      = request_fault;
      ag_cause      = request_lr ? `OOE_EXC_LOAD_ACCESS : `OOE_EXC_STORE_ACCESS;
      ag_vector     = VECTOR_ZERO;
    end
  end

  wire ag_vector_kill = (ag_vector & tag_misspeculate) != VECTOR_ZERO;
  wire ag_killed = is_killed(ag_br_mask, flush_valid, kill_valid, kill_mask) || ag_vector_kill;

  reg [7:0] ag_size_mask;
  always @(*) begin
    case (ag_func[1:0])
      2'd0:    ag_size_mask = 8'h01;
      2'd1:    ag_size_mask = 8'h03;
      2'd2:    ag_size_mask = 8'h0f;
      default: ag_size_mask = 8'hff;
    endcase
  end

  assign replay_take  = take_replay;
  assign request_take = take_atomic;
  assign access_take  = take_access;
  assign check_idx    = ex_lq;

  // A verifying issue that matches delivered data does not read the arrays.
  wire ag_skip = ex_in_pipe && ex_skip;
  assign dc_load_valid      = ag_valid && !ag_exc && !ag_fault && !ag_sc && !ag_skip;
  assign dc_load_addr       = ag_addr[`OOE_PADDR_W-1:0];

  // Below full confidence a missing access gets a retry and starts no fill.
  assign dc_load_no_fill    = !ex_in_pipe && take_access && !access_fill_allow;

  assign ag_write_valid     = (ex_load || ex_lr) && !ex_vector_kill;
  assign ag_write_idx       = ex_lq;
  assign ag_write_atomic    = ex_lr && !ex_exc;
  assign ag_write_rob       = ex_mop[`OOE_MOP_ROB_MSB:`OOE_MOP_ROB_LSB];
  assign ag_write_dst       = ex_mop[`OOE_MOP_DST_MSB:`OOE_MOP_DST_LSB];
  assign ag_write_dst_valid = ex_mop[`OOE_MOP_DST_VALID];
  assign ag_write_func      = ex_mem_func;
  assign ag_write_sq        = ex_mop[`OOE_MOP_SQ_MSB:`OOE_MOP_SQ_LSB];
  assign ag_write_addr      = ex_addr[`OOE_PADDR_W-1:0];
  assign ag_write_br_mask   = ex_br_mask;
  assign ag_write_pc        = ex_mop[`OOE_MOP_PC_MSB:`OOE_MOP_PC_LSB];
  assign ag_write_vector    = ex_vector;
  assign lr_capture_valid   = ex_lr && !ex_exc && !ex_vector_kill;

  // ---------------------------------------------------------------------------
  // DC1: store-queue search and announcement
  // ---------------------------------------------------------------------------
  reg                      d1_valid_reg;
  reg                      d1_atomic_reg;
  reg                      d1_sc_reg;
  reg                      d1_sc_success_reg;
  reg [ `OOE_LQ_IDX_W-1:0] d1_lq_reg;
  reg [`OOE_ROB_IDX_W-1:0] d1_rob_reg;
  reg [   `OOE_PREG_W-1:0] d1_dst_reg;
  reg                      d1_dst_valid_reg;
  reg [               2:0] d1_func_reg;
  reg [     `OOE_XLEN-1:0] d1_addr_reg;
  reg [               7:0] d1_byte_mask_reg;
  reg [ `OOE_SQ_IDX_W-1:0] d1_sq_reg;
  reg                      d1_sq_full_reg;
  reg [ `OOE_BRMASK_W-1:0] d1_br_mask_reg;
  reg                      d1_exc_reg;
  reg                      d1_fault_reg;
  reg [  `OOE_CAUSE_W-1:0] d1_cause_reg;
  reg                      d1_own_valid_reg;
  reg [         TAG_W-1:0] d1_own_tag_reg;
  reg                      d1_queue_reg;  // queue-issued load
  reg                      d1_access_reg;  // predicted access
  reg                      d1_predicted_reg;  // verifying issue of a predicted load
  reg                      d1_skip_reg;  // verifying issue that skips the arrays
  reg                      d1_match_reg;
  reg                      d1_stale_reg;  // predicted data met by a later store address
  reg                      d1_lap_valid_reg;
  reg                      d1_delivered_reg;  // the predicted access delivered before this issue
  reg                      d1_dropped_reg;  // the predicted access was dropped unsent
  reg [      NUM_TAGS-1:0] d1_vector_reg;
  reg [     `OOE_XLEN-1:0] d1_pc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      d1_valid_reg     <= 1'b0;
      d1_queue_reg     <= 1'b0;
      d1_access_reg    <= 1'b0;
      d1_predicted_reg <= 1'b0;
      d1_skip_reg      <= 1'b0;
      d1_vector_reg    <= VECTOR_ZERO;
    end else begin
      d1_valid_reg     <= ag_valid && !ag_killed;
      d1_queue_reg     <= ex_load;
      d1_access_reg    <= !ex_in_pipe && take_access;
      d1_predicted_reg <= ex_predicted;
      d1_skip_reg      <= ex_skip;
      if (ag_valid || (|d1_vector_reg)) begin
        d1_vector_reg <= ag_valid ? ag_vector & ~tag_clear : VECTOR_ZERO;
      end
    end
  end

  // Only a queue-issued load carries its own tag, because a replay has already reported.
  always @(posedge clk) begin
    if (!rst_n) d1_own_valid_reg <= 1'b0;
    else d1_own_valid_reg <= ex_load && ex_own_valid;
  end

  always @(posedge clk) begin
    if (ex_in_pipe || take_access) d1_own_tag_reg <= ag_own_tag;
    if (ex_load) begin
      d1_match_reg     <= ex_match;
      d1_stale_reg     <= check_stale;
      d1_lap_valid_reg <= check_lap_valid;
      d1_delivered_reg <= check_delivered;
      d1_dropped_reg   <= check_dropped;
      d1_pc_reg        <= ex_mop[`OOE_MOP_PC_MSB:`OOE_MOP_PC_LSB];
    end
  end

  always @(posedge clk) begin
    if (ag_valid) begin
      d1_atomic_reg     <= ag_atomic;
      d1_sc_reg         <= ag_sc;
      d1_sc_success_reg <= ag_sc_success;
      d1_lq_reg         <= ag_lq;
      d1_rob_reg        <= ag_rob;
      d1_dst_reg        <= ag_dst;
      d1_dst_valid_reg  <= ag_dst_valid;
      d1_func_reg       <= ag_func;
      d1_addr_reg       <= ag_addr;
      d1_byte_mask_reg  <= ag_size_mask << ag_addr[2:0];
      d1_sq_reg         <= ag_sq;
      d1_sq_full_reg    <= ag_sq_full;
      d1_exc_reg        <= ag_exc;
      d1_fault_reg      <= ag_fault;
      d1_cause_reg      <= ag_cause;
    end
    if (ag_valid || (|resolve_mask)) begin
      d1_br_mask_reg <= (ag_valid ? ag_br_mask : d1_br_mask_reg) & ~resolve_mask;
    end
  end

  assign search_word    = d1_addr_reg[`OOE_PADDR_W-1:3];
  assign search_mask    = d1_byte_mask_reg;
  assign search_sq      = d1_sq_reg;
  assign search_sq_full = d1_sq_full_reg;
  assign search_none    = d1_atomic_reg;
  assign search_lq      = d1_lq_reg;

  wire d1_vector_kill = (d1_vector_reg & tag_misspeculate) != VECTOR_ZERO;
  wire d1_branch_killed = is_killed(d1_br_mask_reg, flush_valid, kill_valid, kill_mask);
  wire d1_killed = d1_branch_killed || d1_vector_kill;
  wire d1_live = d1_valid_reg && !d1_killed;

  // A store with a non-empty vector does not forward, and the load waits as blocked.
  // A verifying issue that skips the arrays still searches the store queue. An
  // older overlapping store found now was not seen by the predicted access, so
  // the delivered data is stale. The check fails and the load goes on as a real
  // access without the array read, forwarding or waiting for that store.
  wire d1_plain = !d1_exc_reg && !d1_fault_reg && !d1_sc_reg;
  wire d1_skip_conflict = d1_skip_reg && d1_plain && (!search_older_known || search_hit);
  wire d1_lookup = d1_plain && (!d1_skip_reg || d1_skip_conflict);
  wire d1_sta = d1_lookup && !search_older_known;
  wire d1_store = d1_lookup && search_older_known && search_hit;
  wire d1_block = d1_store && !search_store_empty;
  wire d1_forward = d1_store && search_store_empty && search_full;
  wire d1_drain = d1_store && search_store_empty && !search_full;
  wire d1_cache_hit = d1_lookup && !d1_skip_reg && search_older_known && !search_hit &&
      dc_load_dc1_hit;
  wire d1_deliver = d1_forward || d1_cache_hit || (d1_sc_reg && !d1_fault_reg);

  // The row's select cancels a predicted access that has not announced yet.
  wire d1_cancel = d1_access_reg && issue_own_valid && issue_own_tag == d1_own_tag_reg;

  // Real data of a predicted load is used only after a matching check and with
  // an empty vector. Otherwise the entry replays once the vector is empty. Its
  // consumers carry only its own tag, so data written under a base tag that
  // later fails would be read with nothing to reissue them.
  wire d1_vector_empty = (d1_vector_reg & ~tag_clear) == VECTOR_ZERO;
  wire d1_check_pass = d1_match_reg && !d1_stale_reg && !d1_skip_conflict;
  wire d1_real_ok = !d1_predicted_reg || (d1_check_pass && d1_vector_empty);
  reg d1_done;
  always @(*) begin
    if (d1_access_reg) d1_done = d1_deliver && !d1_cancel;
    else d1_done = (d1_skip_reg && !d1_skip_conflict) || (d1_deliver && d1_real_ok);
  end

  assign announce_valid = d1_live && d1_done && d1_dst_valid_reg;
  assign announce_preg = d1_dst_reg;

  assign access_done_valid = d1_live && d1_access_reg;
  assign access_done_idx = d1_lq_reg;
  assign access_done_deliver = d1_done;

  // A verifying issue that finds its predicted address wrong drops the
  // accesses of its LAP entry not yet sent. The younger predictions of its
  // pc are likely wrong the same way, and an access on a wrong address would
  // spend a load-pipe slot and possibly a line fill that the program never
  // needs.
  assign access_flush = d1_live && d1_predicted_reg && !d1_match_reg;
  assign access_flush_entry = d1_pc_reg[2+:`OOE_LAP_ENTRY_W];

  // The data is on the load bus in time for the wakeup that the select started only
  // when DC1 hits or forwards, so everything else fails the check. A predicted
  // load with delivered data was woken by its access, and one with a pending
  // vector started no counter, so both are checked on their address alone.
  assign report_valid = d1_live && d1_own_valid_reg;
  assign report_pass         = d1_predicted_reg ?
      d1_check_pass && (d1_delivered_reg || d1_deliver || !d1_vector_empty) : d1_deliver;
  assign report_tag = d1_own_tag_reg;

  // TRAINING
  // A predicted load whose access delivered nothing before its own issue
  // trains the governor as wrong, although its address matched. Such a load
  // gains nothing from the prediction over hit speculation and still costs a
  // predicted access, so the governor stops predicting its pc. An access
  // dropped by another instance's wrong check is not this load's fault, so
  // that load trains on its address alone.
  assign lap_train_valid = d1_live && d1_queue_reg;
  assign lap_train_pc = d1_pc_reg;
  assign lap_train_addr = d1_addr_reg[`OOE_PADDR_W-1:0];
  assign lap_train_lq_index = d1_lq_reg;
  assign hit_train_valid = d1_live && d1_queue_reg && d1_lookup && !d1_skip_reg;
  assign hit_train_pc = d1_pc_reg;
  assign hit_train_hit = d1_deliver;
  assign train_speculated = d1_own_valid_reg;
  assign train_predicted = d1_predicted_reg;
  assign addr_train_valid = d1_live && d1_queue_reg && d1_lap_valid_reg;
  assign addr_train_pc = d1_pc_reg;
  assign addr_train_correct  = d1_match_reg &&
      (!d1_predicted_reg || d1_delivered_reg || d1_dropped_reg);

  // ---------------------------------------------------------------------------
  // DC2: cache response, merge, align
  // ---------------------------------------------------------------------------
  reg                      d2_valid_reg;
  reg                      d2_atomic_reg;
  reg                      d2_sc_reg;
  reg                      d2_sc_success_reg;
  reg [ `OOE_LQ_IDX_W-1:0] d2_lq_reg;
  reg [`OOE_ROB_IDX_W-1:0] d2_rob_reg;
  reg [   `OOE_PREG_W-1:0] d2_dst_reg;
  reg                      d2_dst_valid_reg;
  reg [               2:0] d2_func_reg;
  reg [     `OOE_XLEN-1:0] d2_addr_reg;
  reg [ `OOE_BRMASK_W-1:0] d2_br_mask_reg;
  reg                      d2_exc_reg;
  reg                      d2_fault_reg;
  reg [  `OOE_CAUSE_W-1:0] d2_cause_reg;
  reg                      d2_deliver_reg;
  reg                      d2_sta_reg;
  reg                      d2_drain_reg;
  reg                      d2_block_reg;
  reg                      d2_access_reg;
  reg                      d2_skip_reg;
  reg [      NUM_TAGS-1:0] d2_vector_reg;
  reg [ `OOE_SQ_IDX_W-1:0] d2_store_reg;
  reg [               7:0] d2_forward_mask_reg;
  reg [     `OOE_XLEN-1:0] d2_forward_data_reg;
  reg                      fill_prev_reg;
  reg [               3:0] fill_prev_mshr_reg;
  reg                      free_prev_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      d2_valid_reg  <= 1'b0;
      d2_vector_reg <= VECTOR_ZERO;
      fill_prev_reg <= 1'b0;
      free_prev_reg <= 1'b0;
    end else begin
      d2_valid_reg <= d1_live && !(d1_access_reg && !d1_done);
      if ((|d1_vector_reg) || (|d2_vector_reg)) d2_vector_reg <= d1_vector_reg & ~tag_clear;
      fill_prev_reg <= dc_fill_valid;
      free_prev_reg <= dc_mshr_free;
    end
  end

  always @(posedge clk) begin
    fill_prev_mshr_reg <= dc_fill_mshr;
    if (d1_valid_reg) begin
      d2_atomic_reg       <= d1_atomic_reg;
      d2_sc_reg           <= d1_sc_reg;
      d2_sc_success_reg   <= d1_sc_success_reg;
      d2_lq_reg           <= d1_lq_reg;
      d2_rob_reg          <= d1_rob_reg;
      d2_dst_reg          <= d1_dst_reg;
      d2_dst_valid_reg    <= d1_dst_valid_reg;
      d2_func_reg         <= d1_func_reg;
      d2_addr_reg         <= d1_addr_reg;
      d2_exc_reg          <= d1_exc_reg;
      d2_fault_reg        <= d1_fault_reg;
      d2_cause_reg        <= d1_cause_reg;
      d2_deliver_reg      <= d1_done;
      d2_sta_reg          <= d1_sta;
      d2_drain_reg        <= d1_drain;
      d2_block_reg        <= d1_block;
      d2_access_reg       <= d1_access_reg;
      d2_skip_reg         <= d1_skip_reg;
      d2_store_reg        <= search_idx;
      d2_forward_mask_reg <= d1_forward ? d1_byte_mask_reg : 8'd0;
      d2_forward_data_reg <= search_data;
    end
    if (d1_valid_reg || (|resolve_mask)) begin
      d2_br_mask_reg <= (d1_valid_reg ? d1_br_mask_reg : d2_br_mask_reg) & ~resolve_mask;
    end
  end

  wire d2_branch_killed = is_killed(d2_br_mask_reg, flush_valid, kill_valid, kill_mask);
  wire d2_vector_kill = (d2_vector_reg & tag_misspeculate) != VECTOR_ZERO;
  wire d2_killed = d2_branch_killed || d2_vector_kill;
  wire d2_complete = d2_deliver_reg || d2_exc_reg || d2_fault_reg;

  // a fill or a freed MSHR may race the response, so both this cycle and the last are honoured
  wire fill_seen = (dc_fill_valid && dc_fill_mshr == dc_load_resp_mshr) ||
      (fill_prev_reg && fill_prev_mshr_reg == dc_load_resp_mshr);
  wire free_seen = dc_mshr_free || free_prev_reg;
  wire d2_miss = dc_load_resp_valid && dc_load_resp_status == `OOE_DC_MISS && !fill_seen;
  wire d2_full = dc_load_resp_valid && dc_load_resp_status == `OOE_DC_FULL && !free_seen;
  wire d2_wait_fill = !d2_complete && !d2_sta_reg && !d2_drain_reg && !d2_block_reg && d2_miss;
  wire d2_wait_mshr = !d2_complete && !d2_sta_reg && !d2_drain_reg && !d2_block_reg && d2_full;

  // merge forwarded bytes, align and extend
  wire [`OOE_XLEN-1:0] d2_result;

  ooe_load_align u_align (
      .cache_data  (dc_load_resp_data),
      .forward_mask(d2_forward_mask_reg),
      .forward_data(d2_forward_data_reg),
      .offset      (d2_addr_reg[2:0]),
      .func        (d2_func_reg),
      .sc          (d2_sc_reg),
      .sc_success  (d2_sc_success_reg),
      .result      (d2_result)
  );
  wire d2_live = d2_valid_reg && !d2_killed;

  assign update_valid     = d2_live && !d2_atomic_reg && !d2_access_reg;
  assign update_idx       = d2_lq_reg;
  assign update_done      = d2_complete;
  assign update_sta       = d2_sta_reg;
  assign update_fill      = d2_wait_fill;
  assign update_mshr_wait = d2_wait_mshr;
  assign update_drain     = d2_drain_reg;
  assign update_block     = d2_block_reg;
  assign update_mshr      = dc_load_resp_mshr;
  assign update_store     = d2_store_reg;
  assign outcome_valid    = d2_live && d2_atomic_reg && !d2_complete;

  // ---------------------------------------------------------------------------
  // RESULT BUS AND COMPLETION
  // ---------------------------------------------------------------------------
  reg                      wb_valid_reg;
  reg                      wb_write_reg;
  reg                      wb_atomic_reg;
  reg [   `OOE_PREG_W-1:0] wb_preg_reg;
  reg [     `OOE_XLEN-1:0] wb_data_reg;
  reg [`OOE_ROB_IDX_W-1:0] wb_rob_reg;
  reg                      wb_exc_reg;
  reg [  `OOE_CAUSE_W-1:0] wb_cause_reg;
  reg [     `OOE_XLEN-1:0] wb_tval_reg;
  reg [ `OOE_BRMASK_W-1:0] wb_br_mask_reg;
  reg [      NUM_TAGS-1:0] wb_vector_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_reg  <= 1'b0;
      wb_write_reg  <= 1'b0;
      wb_vector_reg <= VECTOR_ZERO;
    end else begin
      wb_valid_reg <= d2_live && d2_complete && !d2_access_reg;
      wb_write_reg <= d2_live && d2_deliver_reg && d2_dst_valid_reg && !d2_skip_reg;
      if ((|d2_vector_reg) || (|wb_vector_reg)) wb_vector_reg <= d2_vector_reg & ~tag_clear;
    end
  end

  always @(posedge clk) begin
    if (d2_valid_reg) begin
      wb_atomic_reg <= d2_atomic_reg;
      wb_preg_reg   <= d2_dst_reg;
      wb_data_reg   <= d2_result;
      wb_rob_reg    <= d2_rob_reg;
      wb_exc_reg    <= !d2_deliver_reg;
      wb_cause_reg  <= d2_cause_reg;
      wb_tval_reg   <= d2_addr_reg;
    end
    if (d2_valid_reg || (|resolve_mask)) begin
      wb_br_mask_reg <= (d2_valid_reg ? d2_br_mask_reg : wb_br_mask_reg) & ~resolve_mask;
    end
  end

  wire wb_branch_killed = is_killed(wb_br_mask_reg, flush_valid, kill_valid, kill_mask);
  wire wb_vector_kill = (wb_vector_reg & tag_misspeculate) != VECTOR_ZERO;
  wire wb_killed = wb_branch_killed || wb_vector_kill;

  assign wb_valid     = wb_write_reg && !wb_killed;
  assign wb_forward   = wb_write_reg;
  assign wb_preg      = wb_preg_reg;
  assign wb_data      = wb_data_reg;
  assign cmpl_valid   = wb_valid_reg && !wb_killed;
  assign cmpl_rob     = wb_rob_reg;
  assign cmpl_exc     = wb_exc_reg;
  assign cmpl_cause   = wb_cause_reg;
  assign cmpl_tval    = wb_tval_reg;
  assign result_valid = wb_valid_reg && wb_atomic_reg && !wb_killed;
  assign result_exc   = wb_exc_reg;
  assign result_old   = wb_data_reg;

endmodule
