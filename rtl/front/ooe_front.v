// Decode buffer, rename and dispatch of the engine.
`include "ooe_defs.vh"
`include "ooe_lap_defs.vh"

module ooe_front #(
    parameter ROB_DEPTH    = 128,
    parameter INT_IQ_DEPTH = 24,
    parameter MEM_IQ_DEPTH = 20,
    parameter NUM_TAGS     = 16,
    parameter TAG_W        = $clog2(NUM_TAGS)
) (
    input wire clk,
    input wire rst_n,

    // DISPATCH PORT
    input  wire [           `OOE_WIDTH-1:0] s_dispatch_valid,
    input  wire [`OOE_WIDTH*`OOE_DOP_W-1:0] s_dispatch_op,
    output wire [           `OOE_WIDTH-1:0] s_dispatch_ready,

    // RECOVERY
    input wire                     flush_valid,
    input wire                     kill_valid,
    input wire [`OOE_BRMASK_W-1:0] kill_mask,
    input wire [  `OOE_CKPT_W-1:0] kill_ckpt,
    input wire [`OOE_BRMASK_W-1:0] resolve_mask,

    // SPECULATION TAGS
    output wire [      `OOE_WIDTH-1:0] tag_request,
    output wire [   `OOE_BRMASK_W-1:0] tag_request_mask,
    input  wire [      `OOE_WIDTH-1:0] tag_grant,
    input  wire [`OOE_WIDTH*TAG_W-1:0] tag_grant_tag,
    input  wire [        NUM_TAGS-1:0] tag_clear,

    // COMMIT, retirement RAT and free list
    input wire [            `OOE_WIDTH-1:0] commit_valid,
    input wire [`OOE_WIDTH*`OOE_AREG_W-1:0] commit_rd,
    input wire [            `OOE_WIDTH-1:0] commit_dst_valid,
    input wire [`OOE_WIDTH*`OOE_PREG_W-1:0] commit_dst_preg,
    input wire [`OOE_WIDTH*`OOE_PREG_W-1:0] commit_stale_preg,

    // REORDER BUFFER ALLOCATION, rename stage
    output wire [               2:0] rob_alloc_count,
    input  wire [`OOE_ROB_IDX_W-1:0] rob_tail,
    input  wire [`OOE_ROB_IDX_W-1:0] rob_free_count,

    // REORDER BUFFER WRITE, dispatch stage
    output wire [               `OOE_WIDTH-1:0] rob_write_valid,
    output wire [`OOE_WIDTH*`OOE_ROB_IDX_W-1:0] rob_write_idx,
    output wire [   `OOE_WIDTH*`OOE_ROBE_W-1:0] rob_write_entry,

    // LOAD AND STORE QUEUE ALLOCATION, rename stage
    output wire [              2:0] lq_alloc_count,
    output wire [              2:0] sq_alloc_count,
    input  wire [`OOE_LQ_IDX_W-1:0] lq_tail,
    input  wire [`OOE_SQ_IDX_W-1:0] sq_tail,
    input  wire [  `OOE_LQ_IDX_W:0] lq_free_count,
    input  wire [  `OOE_SQ_IDX_W:0] sq_free_count,

    // CHECKPOINT TAKEN, rename stage
    output wire                   ckpt_take_valid,
    output wire [`OOE_CKPT_W-1:0] ckpt_take_id,

    // BRANCH UNIT PREDICTION TABLE, dispatch stage
    output wire                   bru_write_valid,
    output wire [`OOE_CKPT_W-1:0] bru_write_ckpt,
    output wire [  `OOE_XLEN-1:0] bru_write_npc,

    // SCOREBOARD, rename stage
    output wire [            `OOE_WIDTH-1:0] sb_alloc_valid,
    output wire [`OOE_WIDTH*`OOE_PREG_W-1:0] sb_alloc_preg,

    // ISSUE QUEUE INSERTS, dispatch stage
    output wire [               `OOE_WIDTH-1:0] iq0_insert_valid,
    output wire [               `OOE_WIDTH-1:0] iq1_insert_valid,
    output wire [               `OOE_WIDTH-1:0] mq_insert_valid,
    output wire [    `OOE_WIDTH*`OOE_MOP_W-1:0] insert_mop,
    output wire [ `OOE_WIDTH*`OOE_BRMASK_W-1:0] insert_br_mask,
    output wire [`OOE_WIDTH*`OOE_IQ_PORT_W-1:0] insert_port,
    output wire [      `OOE_WIDTH*NUM_TAGS-1:0] insert_vector,
    output wire [               `OOE_WIDTH-1:0] insert_own_valid,
    output wire [         `OOE_WIDTH*TAG_W-1:0] insert_own_tag,
    output wire [               `OOE_WIDTH-1:0] insert_branch,
    input  wire [                          5:0] iq0_free_count,
    input  wire [                          5:0] iq1_free_count,
    input  wire [                          5:0] mq_free_count,
    input  wire [                          5:0] iq0_unissued_count,
    input  wire [                          5:0] iq1_unissued_count,

    // SPECULATION CONTROL AND SCOREBOARD, rename stage
    input wire [               7:0] spec_ctl,
    input wire [`OOE_NUM_PREGS-1:0] preg_ready,

    // LOAD-QUEUE ALLOCATION FIELDS, rename stage, packed by load order
    output wire [                 `OOE_WIDTH-1:0] lq_alloc_predicted,
    output wire [                 `OOE_WIDTH-1:0] lq_alloc_fill_allow,
    output wire [`OOE_WIDTH*`OOE_LAP_ENTRY_W-1:0] lq_alloc_lap_entry,
    output wire [                 `OOE_WIDTH-1:0] lq_alloc_lap_valid,
    output wire [ `OOE_WIDTH*`OOE_LAP_ADDR_W-1:0] lq_alloc_lap_addr,
    output wire [     `OOE_WIDTH*`OOE_PREG_W-1:0] lq_alloc_dst_preg,
    output wire [           `OOE_WIDTH*TAG_W-1:0] lq_alloc_own_tag,
    output wire [                 `OOE_WIDTH-1:0] lq_alloc_wait_valid,
    output wire [   `OOE_WIDTH*`OOE_SQ_IDX_W-1:0] lq_alloc_wait_sq,
    output wire [               `OOE_WIDTH*3-1:0] lq_alloc_func,
    output wire [   `OOE_WIDTH*`OOE_SQ_IDX_W-1:0] lq_alloc_sq,

    // LEAD FILL to the data cache
    output wire                                   lead_valid,
    output wire [`OOE_PADDR_W-1:`OOE_DC_OFFSET_W] lead_line,

    // TRAINING AND EVENTS FROM THE LOAD-STORE UNIT
    input wire                       lap_train_valid,
    input wire [               63:0] lap_train_pc,
    input wire [`OOE_LAP_ADDR_W-1:0] lap_train_addr,
    input wire [  `OOE_LQ_IDX_W-1:0] lap_train_lq_index,
    input wire                       hit_train_valid,
    input wire [               63:0] hit_train_pc,
    input wire                       hit_train_hit,
    input wire                       train_speculated,
    input wire                       train_predicted,
    input wire                       addr_train_valid,
    input wire [               63:0] addr_train_pc,
    input wire                       addr_train_correct,
    input wire                       order_train_valid,
    input wire [               63:0] order_train_load_pc,
    input wire [               63:0] order_train_store_pc,
    input wire                       store_exec_valid,
    input wire [  `OOE_SQ_IDX_W-1:0] store_exec_sq_index,
    input wire [  `OOE_SQ_DEPTH-1:0] kill_sq_mask,

    // GOVERNOR, IQ0 in the low bits
    input  wire [ 5:0] issue_count,
    input  wire [17:0] reissue_count,
    output wire [ 1:0] throttle_level,
    output wire [ 5:0] iq0_reserve_cap,
    output wire [ 5:0] iq1_reserve_cap,
    output wire [ 5:0] mq_reserve_cap
);

  localparam FL_INDEX_W = 7;
  localparam FL_PTR_W = FL_INDEX_W + 1;

  // DECODE BUFFER TO RENAME
  wire [            `OOE_WIDTH-1:0] slot_valid;
  wire [ `OOE_WIDTH*`OOE_DOP_W-1:0] slot_op;
  wire [            `OOE_WIDTH-1:0] lookup_valid;
  wire [ `OOE_WIDTH*`OOE_DOP_W-1:0] lookup_op;
  wire [`OOE_WIDTH*`OOE_AREG_W-1:0] src1_areg;
  wire [`OOE_WIDTH*`OOE_AREG_W-1:0] src2_areg;
  wire [`OOE_WIDTH*`OOE_AREG_W-1:0] dst_areg;

  // RENAME DECISION
  wire [            `OOE_WIDTH-1:0] dst_alloc;
  wire [            `OOE_WIDTH-1:0] take;
  wire [                       2:0] take_count;
  wire [                       2:0] pop_count;

  // MAPPINGS
  wire [`OOE_WIDTH*`OOE_PREG_W-1:0] src1_preg;
  wire [`OOE_WIDTH*`OOE_PREG_W-1:0] src2_preg;
  wire [`OOE_WIDTH*`OOE_PREG_W-1:0] dst_preg;
  wire [`OOE_WIDTH*`OOE_PREG_W-1:0] stale_preg;
  wire                              ckpt_available;
  wire [           `OOE_CKPT_W-1:0] ckpt_id;
  wire [         `OOE_BRMASK_W-1:0] branch_mask;

  // FREE LIST
  wire [`OOE_WIDTH*`OOE_PREG_W-1:0] pop_preg;
  wire [              FL_PTR_W-1:0] preg_free_count;
  wire [              FL_PTR_W-1:0] head_after_pop;
  wire                              restore_valid;
  wire [              FL_PTR_W-1:0] restore_head;

  // VECTORS
  wire [            `OOE_WIDTH-1:0] src1_valid;
  wire [            `OOE_WIDTH-1:0] src2_valid;
  wire [   `OOE_WIDTH*NUM_TAGS-1:0] source_vector;

  // SPECULATION DECISION
  wire [            `OOE_WIDTH-1:0] tag_want;
  wire [            `OOE_WIDTH-1:0] predicted;

  genvar g;
  generate
    for (g = 0; g < `OOE_WIDTH; g = g + 1) begin : g_areg
      assign src1_areg[g*`OOE_AREG_W+:`OOE_AREG_W] =
          slot_op[g*`OOE_DOP_W+`OOE_DOP_RS1_LSB+:`OOE_AREG_W];
      assign src2_areg[g*`OOE_AREG_W+:`OOE_AREG_W] =
          slot_op[g*`OOE_DOP_W+`OOE_DOP_RS2_LSB+:`OOE_AREG_W];
      assign dst_areg[g*`OOE_AREG_W+:`OOE_AREG_W] =
          slot_op[g*`OOE_DOP_W+`OOE_DOP_RD_LSB+:`OOE_AREG_W];
    end
  endgenerate

  // DECODE BUFFER
  ooe_decode_buffer #(
      .FREE_W(FL_PTR_W)
  ) u_decode_buffer (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_dispatch_valid(s_dispatch_valid),
      .s_dispatch_op   (s_dispatch_op),
      .s_dispatch_ready(s_dispatch_ready),
      .flush_valid     (flush_valid),
      .kill_valid      (kill_valid),
      .take_count      (take_count),
      .slot_valid      (slot_valid),
      .slot_op         (slot_op),
      .dst_alloc       (dst_alloc),
      .preg_free_count (preg_free_count),
      .rob_free_count  (rob_free_count),
      .lq_free_count   (lq_free_count),
      .sq_free_count   (sq_free_count),
      .ckpt_available  (ckpt_available),
      .lookup_valid    (lookup_valid),
      .lookup_op       (lookup_op)
  );

  // FREE LIST
  wire [`OOE_WIDTH-1:0] push_valid = commit_valid & commit_dst_valid;

  ooe_free_list #(
      .INDEX_W(FL_INDEX_W)
  ) u_free_list (
      .clk           (clk),
      .rst_n         (rst_n),
      .pop_count     (pop_count),
      .pop_preg      (pop_preg),
      .free_count    (preg_free_count),
      .head_after_pop(head_after_pop),
      .push_valid    (push_valid),
      .push_preg     (commit_stale_preg),
      .flush_valid   (flush_valid),
      .restore_valid (restore_valid),
      .restore_head  (restore_head)
  );

  // RENAME
  ooe_rename #(
      .HEAD_W(FL_PTR_W)
  ) u_rename (
      .clk             (clk),
      .rst_n           (rst_n),
      .src1_areg       (src1_areg),
      .src2_areg       (src2_areg),
      .dst_areg        (dst_areg),
      .dst_alloc       (dst_alloc),
      .take            (take),
      .ckpt_take       (ckpt_take_valid),
      .src1_preg       (src1_preg),
      .src2_preg       (src2_preg),
      .dst_preg        (dst_preg),
      .stale_preg      (stale_preg),
      .ckpt_available  (ckpt_available),
      .ckpt_id         (ckpt_id),
      .branch_mask     (branch_mask),
      .pop_preg        (pop_preg),
      .head_after_pop  (head_after_pop),
      .restore_valid   (restore_valid),
      .restore_head    (restore_head),
      .flush_valid     (flush_valid),
      .kill_valid      (kill_valid),
      .kill_mask       (kill_mask),
      .kill_ckpt       (kill_ckpt),
      .resolve_mask    (resolve_mask),
      .commit_valid    (commit_valid),
      .commit_rd       (commit_rd),
      .commit_dst_valid(commit_dst_valid),
      .commit_dst_preg (commit_dst_preg)
  );

  // COLLAPSED GRAPH TABLE
  assign tag_request_mask = branch_mask;

  ooe_cgt #(
      .NUM_TAGS(NUM_TAGS)
  ) u_cgt (
      .clk             (clk),
      .rst_n           (rst_n),
      .rename_valid    (take),
      .rename_rs1      (src1_areg),
      .rename_rs2      (src2_areg),
      .rename_rs1_valid(src1_valid),
      .rename_rs2_valid(src2_valid),
      .rename_rd       (dst_areg),
      .rename_rd_valid (dst_alloc),
      .rename_own_valid(tag_grant),
      .rename_own_tag  (tag_grant_tag),
      .rename_predicted(predicted),
      .source_vector   (source_vector),
      .checkpoint_valid(ckpt_take_valid),
      .checkpoint_id   (ckpt_take_id),
      .kill_valid      (kill_valid),
      .kill_checkpoint (kill_ckpt),
      .flush_valid     (flush_valid),
      .tag_clear       (tag_clear)
  );

  // PREDICTORS AND SPECULATION DECISION
  ooe_predict_stage #(
      .INT_IQ_DEPTH(INT_IQ_DEPTH),
      .MEM_IQ_DEPTH(MEM_IQ_DEPTH),
      .NUM_TAGS    (NUM_TAGS)
  ) u_predict_stage (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lookup_valid        (lookup_valid),
      .lookup_op           (lookup_op),
      .slot_op             (slot_op),
      .take                (take),
      .src1_valid          (src1_valid),
      .src1_preg           (src1_preg),
      .dst_alloc           (dst_alloc),
      .dst_preg            (dst_preg),
      .preg_ready          (preg_ready),
      .sq_tail             (sq_tail),
      .lq_tail             (lq_tail),
      .tag_want            (tag_want),
      .predicted           (predicted),
      .tag_grant           (tag_grant),
      .tag_grant_tag       (tag_grant_tag),
      .lq_alloc_predicted  (lq_alloc_predicted),
      .lq_alloc_fill_allow (lq_alloc_fill_allow),
      .lq_alloc_lap_entry  (lq_alloc_lap_entry),
      .lq_alloc_lap_valid  (lq_alloc_lap_valid),
      .lq_alloc_lap_addr   (lq_alloc_lap_addr),
      .lq_alloc_dst_preg   (lq_alloc_dst_preg),
      .lq_alloc_own_tag    (lq_alloc_own_tag),
      .lq_alloc_wait_valid (lq_alloc_wait_valid),
      .lq_alloc_wait_sq    (lq_alloc_wait_sq),
      .lq_alloc_func       (lq_alloc_func),
      .lq_alloc_sq         (lq_alloc_sq),
      .lead_valid          (lead_valid),
      .lead_line           (lead_line),
      .lap_train_valid     (lap_train_valid),
      .lap_train_pc        (lap_train_pc),
      .lap_train_addr      (lap_train_addr),
      .lap_train_lq_index  (lap_train_lq_index),
      .hit_train_valid     (hit_train_valid),
      .hit_train_pc        (hit_train_pc),
      .hit_train_hit       (hit_train_hit),
      .train_speculated    (train_speculated),
      .train_predicted     (train_predicted),
      .addr_train_valid    (addr_train_valid),
      .addr_train_pc       (addr_train_pc),
      .addr_train_correct  (addr_train_correct),
      .order_train_valid   (order_train_valid),
      .order_train_load_pc (order_train_load_pc),
      .order_train_store_pc(order_train_store_pc),
      .store_exec_valid    (store_exec_valid),
      .store_exec_sq_index (store_exec_sq_index),
      .kill_sq_mask        (kill_sq_mask),
      .checkpoint_valid    (ckpt_take_valid),
      .checkpoint_id       (ckpt_take_id),
      .kill_valid          (kill_valid),
      .kill_checkpoint     (kill_ckpt),
      .flush_valid         (flush_valid),
      .spec_ctl            (spec_ctl),
      .issue_count         (issue_count),
      .reissue_count       (reissue_count),
      .throttle_level      (throttle_level),
      .iq0_reserve_cap     (iq0_reserve_cap),
      .iq1_reserve_cap     (iq1_reserve_cap),
      .mq_reserve_cap      (mq_reserve_cap)
  );

  // DISPATCH
  ooe_dispatch #(
      .ROB_DEPTH(ROB_DEPTH),
      .FREE_W   (FL_PTR_W),
      .NUM_TAGS (NUM_TAGS)
  ) u_dispatch (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot_valid        (slot_valid),
      .slot_op           (slot_op),
      .dst_alloc         (dst_alloc),
      .take              (take),
      .take_count        (take_count),
      .pop_count         (pop_count),
      .src1_preg         (src1_preg),
      .src2_preg         (src2_preg),
      .dst_preg          (dst_preg),
      .stale_preg        (stale_preg),
      .preg_free_count   (preg_free_count),
      .ckpt_available    (ckpt_available),
      .ckpt_id           (ckpt_id),
      .branch_mask       (branch_mask),
      .tag_want          (tag_want),
      .predicted         (predicted),
      .src1_valid        (src1_valid),
      .src2_valid        (src2_valid),
      .tag_request       (tag_request),
      .tag_grant         (tag_grant),
      .tag_grant_tag     (tag_grant_tag),
      .source_vector     (source_vector),
      .flush_valid       (flush_valid),
      .kill_valid        (kill_valid),
      .resolve_mask      (resolve_mask),
      .rob_alloc_count   (rob_alloc_count),
      .rob_tail          (rob_tail),
      .rob_free_count    (rob_free_count),
      .rob_write_valid   (rob_write_valid),
      .rob_write_idx     (rob_write_idx),
      .rob_write_entry   (rob_write_entry),
      .lq_alloc_count    (lq_alloc_count),
      .sq_alloc_count    (sq_alloc_count),
      .lq_tail           (lq_tail),
      .sq_tail           (sq_tail),
      .lq_free_count     (lq_free_count),
      .sq_free_count     (sq_free_count),
      .ckpt_take_valid   (ckpt_take_valid),
      .ckpt_take_id      (ckpt_take_id),
      .bru_write_valid   (bru_write_valid),
      .bru_write_ckpt    (bru_write_ckpt),
      .bru_write_npc     (bru_write_npc),
      .sb_alloc_valid    (sb_alloc_valid),
      .sb_alloc_preg     (sb_alloc_preg),
      .iq0_insert_valid  (iq0_insert_valid),
      .iq1_insert_valid  (iq1_insert_valid),
      .mq_insert_valid   (mq_insert_valid),
      .insert_mop        (insert_mop),
      .insert_br_mask    (insert_br_mask),
      .insert_port       (insert_port),
      .insert_vector     (insert_vector),
      .insert_own_valid  (insert_own_valid),
      .insert_own_tag    (insert_own_tag),
      .insert_branch     (insert_branch),
      .iq0_free_count    (iq0_free_count),
      .iq1_free_count    (iq1_free_count),
      .mq_free_count     (mq_free_count),
      .iq0_unissued_count(iq0_unissued_count),
      .iq1_unissued_count(iq1_unissued_count)
  );

endmodule
