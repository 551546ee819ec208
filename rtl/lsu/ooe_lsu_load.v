// Load side of the load-store unit: load queue and load pipeline.
`include "ooe_defs.vh"

module ooe_lsu_load #(
    parameter NUM_TAGS = 16,
    parameter TAG_W    = $clog2(NUM_TAGS)
) (
    input wire clk,
    input wire rst_n,

    // ALLOCATION, rename stage
    input  wire [                            2:0] lq_alloc_count,
    input  wire                                   ckpt_take_valid,
    input  wire [                `OOE_CKPT_W-1:0] ckpt_take_id,
    output wire [              `OOE_LQ_IDX_W-1:0] lq_tail,
    output wire [                `OOE_LQ_IDX_W:0] lq_free_count,
    input  wire [                 `OOE_WIDTH-1:0] lq_alloc_predicted,
    input  wire [                 `OOE_WIDTH-1:0] lq_alloc_fill_allow,
    input  wire [`OOE_WIDTH*`OOE_LAP_ENTRY_W-1:0] lq_alloc_lap_entry,
    input  wire [                 `OOE_WIDTH-1:0] lq_alloc_lap_valid,
    input  wire [    `OOE_WIDTH*`OOE_PADDR_W-1:0] lq_alloc_lap_addr,
    input  wire [     `OOE_WIDTH*`OOE_PREG_W-1:0] lq_alloc_dst_preg,
    input  wire [           `OOE_WIDTH*TAG_W-1:0] lq_alloc_own_tag,
    input  wire [               `OOE_WIDTH*3-1:0] lq_alloc_func,
    input  wire [   `OOE_WIDTH*`OOE_SQ_IDX_W-1:0] lq_alloc_sq,
    input  wire [              `OOE_BRMASK_W-1:0] lq_alloc_br_mask,
    input  wire [                 `OOE_WIDTH-1:0] lq_alloc_wait_valid,
    input  wire [   `OOE_WIDTH*`OOE_SQ_IDX_W-1:0] lq_alloc_wait_sq,

    // EXECUTE STAGE, P5
    input  wire                     ex_valid,
    input  wire                     issue_own_valid,
    input  wire [        TAG_W-1:0] issue_own_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `OOE_MOP_W-1:0] ex_mop,              // only the memory fields are used here
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`OOE_BRMASK_W-1:0] ex_br_mask,
    input  wire [    `OOE_XLEN-1:0] ex_src1,
    input  wire [     NUM_TAGS-1:0] ex_vector,
    output wire                     load_select_inhibit,

    // RECOVERY AND COMMIT
    input wire                     flush_valid,
    input wire                     kill_valid,
    input wire [`OOE_BRMASK_W-1:0] kill_mask,
    input wire [  `OOE_CKPT_W-1:0] kill_ckpt,
    input wire [`OOE_BRMASK_W-1:0] resolve_mask,
    input wire [              2:0] commit_load_count,

    // TAG BROADCASTS AND CHECK REPORT
    input  wire [NUM_TAGS-1:0] tag_clear,
    input  wire [NUM_TAGS-1:0] tag_misspeculate,
    output wire                report_valid,
    output wire                report_pass,
    output wire [   TAG_W-1:0] report_tag,

    // RESULT BUS, ANNOUNCEMENT AND COMPLETION
    output wire                      wb_valid,
    output wire                      wb_forward,
    output wire [   `OOE_PREG_W-1:0] wb_preg,
    output wire [     `OOE_XLEN-1:0] wb_data,
    output wire                      announce_valid,
    output wire [   `OOE_PREG_W-1:0] announce_preg,
    output wire                      cmpl_valid,
    output wire [`OOE_ROB_IDX_W-1:0] cmpl_rob,
    output wire                      cmpl_exc,
    output wire [  `OOE_CAUSE_W-1:0] cmpl_cause,
    output wire [     `OOE_XLEN-1:0] cmpl_tval,

    // PREDICTOR TRAINING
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
    output wire                     addr_train_correct,

    // STORE-QUEUE SEARCH, DC1
    output wire [ `OOE_PADDR_W-4:0] search_word,
    output wire [              7:0] search_mask,
    output wire [`OOE_SQ_IDX_W-1:0] search_sq,
    output wire                     search_sq_full,
    output wire                     search_none,
    input  wire                     search_hit,
    input  wire                     search_full,
    input  wire [`OOE_SQ_IDX_W-1:0] search_idx,
    input  wire [    `OOE_XLEN-1:0] search_data,

    // STORE-QUEUE STATE
    input wire [`OOE_SQ_IDX_W-1:0] sq_head,
    input wire [`OOE_SQ_DEPTH-1:0] sq_addr_pending,
    input wire                     sq_release,
    input wire                     sq_full_next,
    input wire [`OOE_SQ_DEPTH-1:0] sq_vector_empty,

    // ORDERING CHECK AND VIOLATION
    input  wire                      check_valid,
    input  wire [ `OOE_SQ_IDX_W-1:0] check_sq,
    input  wire [  `OOE_PADDR_W-4:0] check_word,
    input  wire [               7:0] check_mask,
    input  wire [     `OOE_XLEN-1:0] check_pc,
    output wire                      order_valid,
    output wire [`OOE_ROB_IDX_W-1:0] order_rob,
    output wire [     `OOE_XLEN-1:0] order_load_pc,
    output wire [     `OOE_XLEN-1:0] order_store_pc,

    // ATOMIC SEQUENCER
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
    output wire                      lr_capture_valid,
    output wire                      outcome_valid,
    output wire                      update_fill,
    output wire                      update_mshr_wait,
    output wire [               3:0] update_mshr,
    output wire                      result_valid,
    output wire                      result_exc,
    output wire [     `OOE_XLEN-1:0] result_old,

    // DATA CACHE LOAD PORT AND EVENTS
    output wire                    dc_load_valid,
    output wire [`OOE_PADDR_W-1:0] dc_load_addr,
    output wire                    dc_load_no_fill,
    input  wire                    dc_load_dc1_hit,
    input  wire                    dc_load_resp_valid,
    input  wire [             1:0] dc_load_resp_status,
    input  wire [   `OOE_XLEN-1:0] dc_load_resp_data,
    input  wire [             3:0] dc_load_resp_mshr,
    input  wire                    dc_fill_valid,
    input  wire [             3:0] dc_fill_mshr,
    input  wire                    dc_fill_error,
    input  wire                    dc_mshr_free,
    input  wire                    dc_starve,

    // TRACE WINDOW
    output wire [`OOE_WIDTH*`OOE_PADDR_W-1:0] lq_window_addr,
    output wire [           `OOE_WIDTH*2-1:0] lq_window_size
);

  // OWN TAG
  // Own tag of the queue-issued load, staged from register read to the address stage
  reg             ex_own_valid_reg;
  reg [TAG_W-1:0] ex_own_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ex_own_valid_reg <= 1'b0;
    end else begin
      ex_own_valid_reg <= issue_own_valid && !tag_clear[issue_own_tag];
    end
  end

  always @(posedge clk) begin
    if (issue_own_valid) begin
      ex_own_tag_reg <= issue_own_tag;
    end
  end

  // ADDRESS-STAGE WRITE AND REPLAY PICK
  wire lq_ag_write_valid;
  wire [`OOE_LQ_IDX_W-1:0] lq_ag_write_idx;
  wire lq_ag_write_atomic;
  wire [`OOE_ROB_IDX_W-1:0] lq_ag_write_rob;
  wire [`OOE_PREG_W-1:0] lq_ag_write_dst;
  wire lq_ag_write_dst_valid;
  wire [2:0] lq_ag_write_func;
  wire [`OOE_SQ_IDX_W-1:0] lq_ag_write_sq;
  wire [`OOE_PADDR_W-1:0] lq_ag_write_addr;
  wire [`OOE_BRMASK_W-1:0] lq_ag_write_br_mask;
  wire [`OOE_LQ_DEPTH-1:0] lq_sq_full_flags;
  wire [`OOE_XLEN-1:0] lq_ag_write_pc;
  wire [NUM_TAGS-1:0] lq_ag_write_vector;
  wire [NUM_TAGS-1:0] pick_vector;
  wire update_block;

  // predicted access and verifying issue
  wire access_valid;
  wire [`OOE_LQ_IDX_W-1:0] access_idx;
  wire [`OOE_PADDR_W-1:0] access_addr;
  wire [2:0] access_func;
  wire [`OOE_PREG_W-1:0] access_dst;
  wire [TAG_W-1:0] access_tag;
  wire [`OOE_SQ_IDX_W-1:0] access_sq;
  wire access_sq_full;
  wire access_take;
  wire access_done_valid;
  wire [`OOE_LQ_IDX_W-1:0] access_done_idx;
  wire access_done_deliver;
  wire access_flush;
  wire [`OOE_LAP_ENTRY_W-1:0] access_flush_entry;
  wire access_fill_allow;
  wire [`OOE_BRMASK_W-1:0] access_br_mask;
  wire [`OOE_LQ_IDX_W-1:0] check_idx;
  wire check_predicted;
  wire check_delivered;
  wire check_stale;
  wire check_dropped;
  wire check_lap_valid;
  wire [`OOE_PADDR_W-1:0] check_lap_addr;

  wire pick_valid;
  wire [`OOE_LQ_IDX_W-1:0] pick_idx;
  wire [`OOE_ROB_IDX_W-1:0] pick_rob;
  wire [`OOE_PREG_W-1:0] pick_dst;
  wire pick_dst_valid;
  wire [2:0] pick_func;
  wire [`OOE_SQ_IDX_W-1:0] pick_sq;
  wire pick_sq_full;
  wire [`OOE_PADDR_W-1:0] pick_addr;
  wire [`OOE_BRMASK_W-1:0] pick_br_mask;
  wire pick_fault;
  wire replay_take;

  wire update_valid;
  wire [`OOE_LQ_IDX_W-1:0] update_idx;
  wire update_done;
  wire update_sta;
  wire update_drain;
  wire [`OOE_SQ_IDX_W-1:0] update_store;

  // DC1 SEARCH STATE
  wire [`OOE_LQ_IDX_W-1:0] search_lq;
  wire search_wait;
  // atomics execute at the head and never wait
  wire search_older_known = search_none || !search_wait;
  wire search_store_empty = sq_vector_empty[search_idx];

  // FORWARD SOURCE, staged from the DC1 search to the DC2 outcome
  reg dc2_forward_reg;

  always @(posedge clk) begin
    dc2_forward_reg <= search_hit && search_full;
  end

  // LOAD QUEUE
  ooe_load_queue #(
      .NUM_TAGS(NUM_TAGS),
      .TAG_W   (TAG_W)
  ) u_load_queue (
      .clk                (clk),
      .rst_n              (rst_n),
      .alloc_count        (lq_alloc_count),
      .alloc_predicted    (lq_alloc_predicted),
      .alloc_fill_allow   (lq_alloc_fill_allow),
      .alloc_lap_entry    (lq_alloc_lap_entry),
      .alloc_lap_valid    (lq_alloc_lap_valid),
      .alloc_lap_addr     (lq_alloc_lap_addr),
      .alloc_dst_preg     (lq_alloc_dst_preg),
      .alloc_own_tag      (lq_alloc_own_tag),
      .alloc_func         (lq_alloc_func),
      .alloc_sq           (lq_alloc_sq),
      .alloc_br_mask      (lq_alloc_br_mask),
      .alloc_wait_valid   (lq_alloc_wait_valid),
      .alloc_wait_sq      (lq_alloc_wait_sq),
      .ckpt_take_valid    (ckpt_take_valid),
      .ckpt_take_id       (ckpt_take_id),
      .tail               (lq_tail),
      .free_count         (lq_free_count),
      .flush_valid        (flush_valid),
      .kill_valid         (kill_valid),
      .kill_ckpt          (kill_ckpt),
      .resolve_mask       (resolve_mask),
      .commit_count       (commit_load_count),
      .ag_write_valid     (lq_ag_write_valid),
      .ag_write_idx       (lq_ag_write_idx),
      .ag_write_atomic    (lq_ag_write_atomic),
      .ag_write_rob       (lq_ag_write_rob),
      .ag_write_dst       (lq_ag_write_dst),
      .ag_write_dst_valid (lq_ag_write_dst_valid),
      .ag_write_func      (lq_ag_write_func),
      .ag_write_sq        (lq_ag_write_sq),
      .ag_write_addr      (lq_ag_write_addr),
      .ag_write_br_mask   (lq_ag_write_br_mask),
      .ag_write_pc        (lq_ag_write_pc),
      .ag_write_vector    (lq_ag_write_vector),
      .sq_full_flags      (lq_sq_full_flags),
      .check_idx          (check_idx),
      .check_predicted    (check_predicted),
      .check_delivered    (check_delivered),
      .check_stale        (check_stale),
      .check_dropped      (check_dropped),
      .check_lap_valid    (check_lap_valid),
      .check_lap_addr     (check_lap_addr),
      .tag_clear          (tag_clear),
      .tag_misspeculate   (tag_misspeculate),
      .issue_own_valid    (issue_own_valid),
      .issue_own_tag      (issue_own_tag),
      .access_valid       (access_valid),
      .access_idx         (access_idx),
      .access_addr        (access_addr),
      .access_func        (access_func),
      .access_dst         (access_dst),
      .access_tag         (access_tag),
      .access_sq          (access_sq),
      .access_sq_full     (access_sq_full),
      .access_br_mask     (access_br_mask),
      .access_fill_allow  (access_fill_allow),
      .access_take        (access_take),
      .access_done_valid  (access_done_valid),
      .access_done_idx    (access_done_idx),
      .access_done_deliver(access_done_deliver),
      .access_flush       (access_flush),
      .access_flush_entry (access_flush_entry),
      .dc1_idx            (search_lq),
      .dc1_wait           (search_wait),
      .pick_valid         (pick_valid),
      .pick_idx           (pick_idx),
      .pick_rob           (pick_rob),
      .pick_dst           (pick_dst),
      .pick_dst_valid     (pick_dst_valid),
      .pick_func          (pick_func),
      .pick_sq            (pick_sq),
      .pick_sq_full       (pick_sq_full),
      .pick_addr          (pick_addr),
      .pick_br_mask       (pick_br_mask),
      .pick_fault         (pick_fault),
      .pick_vector        (pick_vector),
      .replay_take        (replay_take),
      .update_valid       (update_valid),
      .update_idx         (update_idx),
      .update_done        (update_done),
      .update_sta         (update_sta),
      .update_fill        (update_fill),
      .update_mshr_wait   (update_mshr_wait),
      .update_drain       (update_drain),
      .update_block       (update_block),
      .update_mshr        (update_mshr),
      .update_store       (update_store),
      .update_forward     (dc2_forward_reg),
      .fill_valid         (dc_fill_valid),
      .fill_mshr          (dc_fill_mshr),
      .fill_error         (dc_fill_error),
      .mshr_free          (dc_mshr_free),
      .sq_head            (sq_head),
      .sq_addr_pending    (sq_addr_pending),
      .sq_release         (sq_release),
      .sq_full_next       (sq_full_next),
      .sq_vector_empty    (sq_vector_empty),
      .check_valid        (check_valid),
      .check_sq           (check_sq),
      .check_word         (check_word),
      .check_mask         (check_mask),
      .check_pc           (check_pc),
      .order_valid        (order_valid),
      .order_rob          (order_rob),
      .order_load_pc      (order_load_pc),
      .order_store_pc     (order_store_pc),
      .lq_window_addr     (lq_window_addr),
      .lq_window_size     (lq_window_size)
  );

  // LOAD PIPELINE
  ooe_load_pipe #(
      .NUM_TAGS(NUM_TAGS),
      .TAG_W   (TAG_W)
  ) u_load_pipe (
      .clk                (clk),
      .rst_n              (rst_n),
      .ex_valid           (ex_valid),
      .ex_mop             (ex_mop),
      .ex_own_valid       (ex_own_valid_reg),
      .ex_own_tag         (ex_own_tag_reg),
      .ex_vector          (ex_vector),
      .tag_clear          (tag_clear),
      .tag_misspeculate   (tag_misspeculate),
      .issue_own_valid    (issue_own_valid),
      .issue_own_tag      (issue_own_tag),
      .access_valid       (access_valid),
      .access_idx         (access_idx),
      .access_addr        (access_addr),
      .access_func        (access_func),
      .access_dst         (access_dst),
      .access_tag         (access_tag),
      .access_sq          (access_sq),
      .access_sq_full     (access_sq_full),
      .access_br_mask     (access_br_mask),
      .access_fill_allow  (access_fill_allow),
      .access_take        (access_take),
      .access_done_valid  (access_done_valid),
      .access_done_idx    (access_done_idx),
      .access_done_deliver(access_done_deliver),
      .access_flush       (access_flush),
      .access_flush_entry (access_flush_entry),
      .check_idx          (check_idx),
      .check_predicted    (check_predicted),
      .check_delivered    (check_delivered),
      .check_stale        (check_stale),
      .check_dropped      (check_dropped),
      .check_lap_valid    (check_lap_valid),
      .check_lap_addr     (check_lap_addr),
      .report_valid       (report_valid),
      .report_pass        (report_pass),
      .report_tag         (report_tag),
      .ex_br_mask         (ex_br_mask),
      .ex_src1            (ex_src1),
      .flush_valid        (flush_valid),
      .kill_valid         (kill_valid),
      .kill_mask          (kill_mask),
      .resolve_mask       (resolve_mask),
      .dc_starve          (dc_starve),
      .load_select_inhibit(load_select_inhibit),
      .pick_valid         (pick_valid),
      .pick_idx           (pick_idx),
      .pick_rob           (pick_rob),
      .pick_dst           (pick_dst),
      .pick_dst_valid     (pick_dst_valid),
      .pick_func          (pick_func),
      .pick_sq            (pick_sq),
      .pick_sq_full       (pick_sq_full),
      .pick_addr          (pick_addr),
      .pick_br_mask       (pick_br_mask),
      .pick_fault         (pick_fault),
      .pick_vector        (pick_vector),
      .replay_take        (replay_take),
      .sq_full_flags      (lq_sq_full_flags),
      .request_valid      (request_valid),
      .request_pending    (request_pending),
      .request_rob        (request_rob),
      .request_dst        (request_dst),
      .request_dst_valid  (request_dst_valid),
      .request_word       (request_word),
      .request_lr         (request_lr),
      .request_sc         (request_sc),
      .request_sc_success (request_sc_success),
      .request_addr       (request_addr),
      .request_br_mask    (request_br_mask),
      .request_fault      (request_fault),
      .request_take       (request_take),
      .ag_write_valid     (lq_ag_write_valid),
      .ag_write_idx       (lq_ag_write_idx),
      .ag_write_atomic    (lq_ag_write_atomic),
      .ag_write_rob       (lq_ag_write_rob),
      .ag_write_dst       (lq_ag_write_dst),
      .ag_write_dst_valid (lq_ag_write_dst_valid),
      .ag_write_func      (lq_ag_write_func),
      .ag_write_sq        (lq_ag_write_sq),
      .ag_write_addr      (lq_ag_write_addr),
      .ag_write_br_mask   (lq_ag_write_br_mask),
      .ag_write_pc        (lq_ag_write_pc),
      .ag_write_vector    (lq_ag_write_vector),
      .lr_capture_valid   (lr_capture_valid),
      .search_word        (search_word),
      .search_mask        (search_mask),
      .search_sq          (search_sq),
      .search_sq_full     (search_sq_full),
      .search_none        (search_none),
      .search_lq          (search_lq),
      .search_older_known (search_older_known),
      .search_hit         (search_hit),
      .search_full        (search_full),
      .search_store_empty (search_store_empty),
      .search_idx         (search_idx),
      .search_data        (search_data),
      .update_valid       (update_valid),
      .update_idx         (update_idx),
      .update_done        (update_done),
      .update_sta         (update_sta),
      .update_fill        (update_fill),
      .update_mshr_wait   (update_mshr_wait),
      .update_drain       (update_drain),
      .update_block       (update_block),
      .update_mshr        (update_mshr),
      .update_store       (update_store),
      .outcome_valid      (outcome_valid),
      .result_valid       (result_valid),
      .result_exc         (result_exc),
      .result_old         (result_old),
      .dc_load_valid      (dc_load_valid),
      .dc_load_addr       (dc_load_addr),
      .dc_load_no_fill    (dc_load_no_fill),
      .dc_load_dc1_hit    (dc_load_dc1_hit),
      .dc_load_resp_valid (dc_load_resp_valid),
      .dc_load_resp_status(dc_load_resp_status),
      .dc_load_resp_data  (dc_load_resp_data),
      .dc_load_resp_mshr  (dc_load_resp_mshr),
      .dc_fill_valid      (dc_fill_valid),
      .dc_fill_mshr       (dc_fill_mshr),
      .dc_mshr_free       (dc_mshr_free),
      .wb_valid           (wb_valid),
      .wb_forward         (wb_forward),
      .wb_preg            (wb_preg),
      .wb_data            (wb_data),
      .announce_valid     (announce_valid),
      .announce_preg      (announce_preg),
      .cmpl_valid         (cmpl_valid),
      .cmpl_rob           (cmpl_rob),
      .cmpl_exc           (cmpl_exc),
      .cmpl_cause         (cmpl_cause),
      .cmpl_tval          (cmpl_tval),
      .lap_train_valid    (lap_train_valid),
      .lap_train_pc       (lap_train_pc),
      .lap_train_addr     (lap_train_addr),
      .lap_train_lq_index (lap_train_lq_index),
      .hit_train_valid    (hit_train_valid),
      .hit_train_pc       (hit_train_pc),
      .hit_train_hit      (hit_train_hit),
      .train_speculated   (train_speculated),
      .train_predicted    (train_predicted),
      .addr_train_valid   (addr_train_valid),
      .addr_train_pc      (addr_train_pc),
      .addr_train_correct (addr_train_correct)
  );

endmodule
