// Load-store unit: load and store queues, pipelines and forwarding.
`include "ooe_defs.vh"

module ooe_lsu #(
    parameter NUM_TAGS = 16,
    parameter TAG_W    = $clog2(NUM_TAGS)
) (
    input wire clk,
    input wire rst_n,

    // ALLOCATION, rename stage
    input  wire [              2:0] lq_alloc_count,
    input  wire [              2:0] sq_alloc_count,
    input  wire                     ckpt_take_valid,
    input  wire [  `OOE_CKPT_W-1:0] ckpt_take_id,
    output wire [`OOE_LQ_IDX_W-1:0] lq_tail,
    output wire [`OOE_SQ_IDX_W-1:0] sq_tail,
    output wire [  `OOE_LQ_IDX_W:0] lq_free_count,
    output wire [  `OOE_SQ_IDX_W:0] sq_free_count,

    // PREDICTED LOADS, load-queue allocation fields by allocation order
    input wire [                 `OOE_WIDTH-1:0] lq_alloc_predicted,
    input wire [                 `OOE_WIDTH-1:0] lq_alloc_fill_allow,
    input wire [`OOE_WIDTH*`OOE_LAP_ENTRY_W-1:0] lq_alloc_lap_entry,
    input wire [                 `OOE_WIDTH-1:0] lq_alloc_lap_valid,
    input wire [    `OOE_WIDTH*`OOE_PADDR_W-1:0] lq_alloc_lap_addr,
    input wire [     `OOE_WIDTH*`OOE_PREG_W-1:0] lq_alloc_dst_preg,
    input wire [           `OOE_WIDTH*TAG_W-1:0] lq_alloc_own_tag,
    input wire [               `OOE_WIDTH*3-1:0] lq_alloc_func,
    input wire [   `OOE_WIDTH*`OOE_SQ_IDX_W-1:0] lq_alloc_sq,
    input wire [              `OOE_BRMASK_W-1:0] lq_alloc_br_mask,     // the group's branch mask
    // STORE-SET WAIT, one field per allocated load in order
    input wire [                 `OOE_WIDTH-1:0] lq_alloc_wait_valid,
    input wire [   `OOE_WIDTH*`OOE_SQ_IDX_W-1:0] lq_alloc_wait_sq,

    // EXECUTE STAGE, P5 load and P6 store
    input  wire [                1:0] ex_valid,
    input  wire                       issue_own_valid,
    input  wire [          TAG_W-1:0] issue_own_tag,
    input  wire [   2*`OOE_MOP_W-1:0] ex_mop,
    input  wire [2*`OOE_BRMASK_W-1:0] ex_br_mask,
    input  wire [    2*`OOE_XLEN-1:0] ex_src1,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    2*`OOE_XLEN-1:0] ex_src2,             // P5 reads one source
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [     2*NUM_TAGS-1:0] ex_vector,
    output wire                       load_select_inhibit,

    // RECOVERY
    input wire                     flush_valid,
    input wire                     kill_valid,
    input wire [`OOE_BRMASK_W-1:0] kill_mask,
    input wire [  `OOE_CKPT_W-1:0] kill_ckpt,
    input wire [`OOE_BRMASK_W-1:0] resolve_mask,

    // LOAD RESULT BUS AND ANNOUNCEMENT
    output wire                   wb_valid,
    output wire                   wb_forward,      // before this cycle's kill, for the bypass
    output wire [`OOE_PREG_W-1:0] wb_preg,
    output wire [  `OOE_XLEN-1:0] wb_data,
    output wire                   announce_valid,
    output wire [`OOE_PREG_W-1:0] announce_preg,

    // CHECK REPORT of a tag-owning load, DC1
    input  wire [NUM_TAGS-1:0] tag_clear,
    input  wire [NUM_TAGS-1:0] tag_misspeculate,
    output wire                report_valid,
    output wire                report_pass,
    output wire [   TAG_W-1:0] report_tag,

    // COMPLETION, load side then store side
    output wire [                 1:0] cmpl_valid,
    output wire [2*`OOE_ROB_IDX_W-1:0] cmpl_rob,
    output wire [                 1:0] cmpl_exc,
    output wire [  2*`OOE_CAUSE_W-1:0] cmpl_cause,
    output wire [     2*`OOE_XLEN-1:0] cmpl_tval,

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

    // COMMIT
    input  wire [2:0] commit_load_count,
    input  wire [2:0] commit_store_count,
    output wire       sq_drained,

    // ORDERING VIOLATION, marks the load's reorder-buffer entry
    output wire                      order_flush_valid,
    output wire [`OOE_ROB_IDX_W-1:0] order_flush_rob,

    // STORE-SET TRAINING AND EVENTS
    output wire                     order_train_valid,
    output wire [    `OOE_XLEN-1:0] order_train_load_pc,
    output wire [    `OOE_XLEN-1:0] order_train_store_pc,
    output wire                     store_exec_valid,
    output wire [`OOE_SQ_IDX_W-1:0] store_exec_sq_index,
    output wire [`OOE_SQ_DEPTH-1:0] kill_sq_mask,

    // TRACE WINDOWS, oldest uncommitted entries first
    output wire [`OOE_WIDTH*`OOE_PADDR_W-1:0] lq_window_addr,
    output wire [           `OOE_WIDTH*2-1:0] lq_window_size,
    output wire [`OOE_WIDTH*`OOE_PADDR_W-1:0] sq_window_addr,
    output wire [           `OOE_WIDTH*2-1:0] sq_window_size,
    output wire [   `OOE_WIDTH*`OOE_XLEN-1:0] sq_window_data,
    output wire [             `OOE_WIDTH-1:0] sq_window_write,

    // DATA CACHE LOAD PORT
    output wire                    dc_load_valid,
    output wire [`OOE_PADDR_W-1:0] dc_load_addr,
    output wire                    dc_load_no_fill,
    input  wire                    dc_load_dc1_hit,
    input  wire                    dc_load_resp_valid,
    input  wire [             1:0] dc_load_resp_status,
    input  wire [   `OOE_XLEN-1:0] dc_load_resp_data,
    input  wire [             3:0] dc_load_resp_mshr,

    // DATA CACHE STORE PORT
    output wire                    dc_store_valid,
    input  wire                    dc_store_ready,
    output wire [`OOE_PADDR_W-1:0] dc_store_addr,
    output wire [   `OOE_XLEN-1:0] dc_store_data,
    output wire [             7:0] dc_store_mask,

    // DATA CACHE EVENTS
    input wire       dc_fill_valid,
    input wire [3:0] dc_fill_mshr,
    input wire       dc_fill_error,
    input wire       dc_mshr_free,
    input wire       dc_starve
);

  // P5 AND P6 SLICES
  wire [`OOE_MOP_W-1:0] load_mop = ex_mop[0+:`OOE_MOP_W];
  wire [`OOE_MOP_W-1:0] store_mop = ex_mop[`OOE_MOP_W+:`OOE_MOP_W];
  wire [`OOE_BRMASK_W-1:0] load_br_mask = ex_br_mask[0+:`OOE_BRMASK_W];
  wire [`OOE_BRMASK_W-1:0] store_br_mask = ex_br_mask[`OOE_BRMASK_W+:`OOE_BRMASK_W];
  wire [`OOE_XLEN-1:0] load_src1 = ex_src1[0+:`OOE_XLEN];
  wire [`OOE_XLEN-1:0] store_src1 = ex_src1[`OOE_XLEN+:`OOE_XLEN];
  wire [`OOE_XLEN-1:0] store_src2 = ex_src2[`OOE_XLEN+:`OOE_XLEN];

  // INTERNAL WIRES
  wire [`OOE_SQ_DEPTH-1:0] sq_vector_empty;

  wire update_fill;
  wire update_mshr_wait;
  wire [3:0] update_mshr;

  wire [`OOE_PADDR_W-4:0] search_word;
  wire [7:0] search_mask;
  wire [`OOE_SQ_IDX_W-1:0] search_sq;
  wire search_sq_full;
  wire search_none;
  wire search_hit;
  wire search_full;
  wire [`OOE_SQ_IDX_W-1:0] search_idx;
  wire [`OOE_XLEN-1:0] search_data;

  wire [`OOE_SQ_IDX_W-1:0] sq_head;
  wire [`OOE_SQ_DEPTH-1:0] sq_addr_pending;
  wire sq_release;
  wire sq_full_next;

  wire sp_sq_write_valid;
  wire [`OOE_SQ_IDX_W-1:0] sp_sq_write_idx;
  wire [`OOE_PADDR_W-1:0] sp_sq_write_addr;
  wire [`OOE_XLEN-1:0] sp_sq_write_data;
  wire [7:0] sp_sq_write_mask;
  wire [1:0] sp_sq_write_size;
  wire sp_sq_write_write;
  wire sp_sq_write_data_wait;

  wire check_valid;
  wire [`OOE_SQ_IDX_W-1:0] check_sq;
  wire [`OOE_PADDR_W-4:0] check_word;
  wire [7:0] check_mask;
  wire [`OOE_XLEN-1:0] check_pc;
  wire order_valid;

  wire am_sq_write_valid;
  wire [`OOE_SQ_IDX_W-1:0] am_sq_write_idx;
  wire [`OOE_PADDR_W-1:0] am_sq_write_addr;
  wire [`OOE_XLEN-1:0] am_sq_write_data;
  wire [7:0] am_sq_write_mask;
  wire [1:0] am_sq_write_size;
  wire am_sq_write_write;

  wire sp_atomic_valid;
  wire [`OOE_FUNC_W-1:0] sp_atomic_func;
  wire sp_atomic_word;
  wire [`OOE_ROB_IDX_W-1:0] sp_atomic_rob;
  wire [`OOE_PREG_W-1:0] sp_atomic_dst;
  wire sp_atomic_dst_valid;
  wire [`OOE_PADDR_W-1:0] sp_atomic_addr;
  wire [`OOE_XLEN-1:0] sp_atomic_data;
  wire [`OOE_SQ_IDX_W-1:0] sp_atomic_sq;
  wire [`OOE_BRMASK_W-1:0] sp_atomic_br_mask;
  wire lr_capture_valid;

  wire request_valid;
  wire request_pending;
  wire [`OOE_ROB_IDX_W-1:0] request_rob;
  wire [`OOE_PREG_W-1:0] request_dst;
  wire request_dst_valid;
  wire request_word;
  wire request_lr;
  wire request_sc;
  wire request_sc_success;
  wire [`OOE_PADDR_W-1:0] request_addr;
  wire [`OOE_BRMASK_W-1:0] request_br_mask;
  wire request_fault;
  wire request_take;
  wire outcome_valid;
  wire result_valid;
  wire result_exc;
  wire [`OOE_XLEN-1:0] result_old;

  // ATOMIC CAPTURE, LR from P5 or SC and AMOs from P6
  wire capture_valid = lr_capture_valid || sp_atomic_valid;
  wire [   `OOE_FUNC_W-1:0] capture_func = lr_capture_valid ?
      load_mop[`OOE_MOP_FUNC_MSB:`OOE_MOP_FUNC_LSB] : sp_atomic_func;
  wire capture_word = lr_capture_valid ? load_mop[`OOE_MOP_WORD] : sp_atomic_word;
  wire [`OOE_ROB_IDX_W-1:0] capture_rob = lr_capture_valid ?
      load_mop[`OOE_MOP_ROB_MSB:`OOE_MOP_ROB_LSB] : sp_atomic_rob;
  wire [`OOE_PREG_W-1:0] capture_dst = lr_capture_valid ?
      load_mop[`OOE_MOP_DST_MSB:`OOE_MOP_DST_LSB] : sp_atomic_dst;
  wire capture_dst_valid = lr_capture_valid ? load_mop[`OOE_MOP_DST_VALID] : sp_atomic_dst_valid;
  wire [`OOE_PADDR_W-1:0] capture_addr = lr_capture_valid ? load_src1[`OOE_PADDR_W-1:0] :
      sp_atomic_addr;
  wire [`OOE_BRMASK_W-1:0] capture_br_mask = lr_capture_valid ? load_br_mask : sp_atomic_br_mask;

  // LOAD QUEUE AND LOAD PIPELINE
  ooe_lsu_load #(
      .NUM_TAGS(NUM_TAGS),
      .TAG_W   (TAG_W)
  ) u_load (
      .clk                (clk),
      .rst_n              (rst_n),
      .lq_alloc_count     (lq_alloc_count),
      .ckpt_take_valid    (ckpt_take_valid),
      .ckpt_take_id       (ckpt_take_id),
      .lq_tail            (lq_tail),
      .lq_free_count      (lq_free_count),
      .lq_alloc_predicted (lq_alloc_predicted),
      .lq_alloc_fill_allow(lq_alloc_fill_allow),
      .lq_alloc_lap_entry (lq_alloc_lap_entry),
      .lq_alloc_lap_valid (lq_alloc_lap_valid),
      .lq_alloc_lap_addr  (lq_alloc_lap_addr),
      .lq_alloc_dst_preg  (lq_alloc_dst_preg),
      .lq_alloc_own_tag   (lq_alloc_own_tag),
      .lq_alloc_func      (lq_alloc_func),
      .lq_alloc_sq        (lq_alloc_sq),
      .lq_alloc_br_mask   (lq_alloc_br_mask),
      .lq_alloc_wait_valid(lq_alloc_wait_valid),
      .lq_alloc_wait_sq   (lq_alloc_wait_sq),
      .ex_valid           (ex_valid[0]),
      .issue_own_valid    (issue_own_valid),
      .issue_own_tag      (issue_own_tag),
      .ex_mop             (load_mop),
      .ex_br_mask         (load_br_mask),
      .ex_src1            (load_src1),
      .ex_vector          (ex_vector[0+:NUM_TAGS]),
      .load_select_inhibit(load_select_inhibit),
      .flush_valid        (flush_valid),
      .kill_valid         (kill_valid),
      .kill_mask          (kill_mask),
      .kill_ckpt          (kill_ckpt),
      .resolve_mask       (resolve_mask),
      .commit_load_count  (commit_load_count),
      .tag_clear          (tag_clear),
      .tag_misspeculate   (tag_misspeculate),
      .report_valid       (report_valid),
      .report_pass        (report_pass),
      .report_tag         (report_tag),
      .wb_valid           (wb_valid),
      .wb_forward         (wb_forward),
      .wb_preg            (wb_preg),
      .wb_data            (wb_data),
      .announce_valid     (announce_valid),
      .announce_preg      (announce_preg),
      .cmpl_valid         (cmpl_valid[0]),
      .cmpl_rob           (cmpl_rob[0+:`OOE_ROB_IDX_W]),
      .cmpl_exc           (cmpl_exc[0]),
      .cmpl_cause         (cmpl_cause[0+:`OOE_CAUSE_W]),
      .cmpl_tval          (cmpl_tval[0+:`OOE_XLEN]),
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
      .addr_train_correct (addr_train_correct),
      .search_word        (search_word),
      .search_mask        (search_mask),
      .search_sq          (search_sq),
      .search_sq_full     (search_sq_full),
      .search_none        (search_none),
      .search_hit         (search_hit),
      .search_full        (search_full),
      .search_idx         (search_idx),
      .search_data        (search_data),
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
      .order_rob          (order_flush_rob),
      .order_load_pc      (order_train_load_pc),
      .order_store_pc     (order_train_store_pc),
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
      .lr_capture_valid   (lr_capture_valid),
      .outcome_valid      (outcome_valid),
      .update_fill        (update_fill),
      .update_mshr_wait   (update_mshr_wait),
      .update_mshr        (update_mshr),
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
      .dc_fill_error      (dc_fill_error),
      .dc_mshr_free       (dc_mshr_free),
      .dc_starve          (dc_starve),
      .lq_window_addr     (lq_window_addr),
      .lq_window_size     (lq_window_size)
  );

  // STORE QUEUE
  // Forwarding is allowed only from an entry whose vector is empty.
  wire [NUM_TAGS-1:0] sp_sq_write_vector;

  ooe_store_queue #(
      .NUM_TAGS(NUM_TAGS)
  ) u_store_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_count     (sq_alloc_count),
      .ckpt_take_valid (ckpt_take_valid),
      .ckpt_take_id    (ckpt_take_id),
      .tail            (sq_tail),
      .free_count      (sq_free_count),
      .flush_valid     (flush_valid),
      .kill_valid      (kill_valid),
      .kill_ckpt       (kill_ckpt),
      .commit_count    (commit_store_count),
      .sq_drained      (sq_drained),
      .write_valid     ({am_sq_write_valid, sp_sq_write_valid}),
      .write_idx       ({am_sq_write_idx, sp_sq_write_idx}),
      .write_addr      ({am_sq_write_addr, sp_sq_write_addr}),
      .write_data      ({am_sq_write_data, sp_sq_write_data}),
      .write_mask      ({am_sq_write_mask, sp_sq_write_mask}),
      .write_size      ({am_sq_write_size, sp_sq_write_size}),
      .write_write     ({am_sq_write_write, sp_sq_write_write}),
      // An AMO or SC runs only at the head, so it holds no tag.
      .write_vector    ({{NUM_TAGS{1'b0}}, sp_sq_write_vector}),
      .tag_clear       (tag_clear),
      .tag_misspeculate(tag_misspeculate),
      .write_data_wait ({1'b0, sp_sq_write_data_wait}),
      .search_word     (search_word),
      .search_mask     (search_mask),
      .search_sq       (search_sq),
      .search_sq_full  (search_sq_full),
      .search_none     (search_none),
      .search_hit      (search_hit),
      .search_full     (search_full),
      .search_idx      (search_idx),
      .search_data     (search_data),
      .head            (sq_head),
      .addr_pending    (sq_addr_pending),
      .release_event   (sq_release),
      .full_next       (sq_full_next),
      .vector_empty    (sq_vector_empty),
      .kill_sq_mask    (kill_sq_mask),
      .dc_store_valid  (dc_store_valid),
      .dc_store_ready  (dc_store_ready),
      .dc_store_addr   (dc_store_addr),
      .dc_store_data   (dc_store_data),
      .dc_store_mask   (dc_store_mask),
      .sq_window_addr  (sq_window_addr),
      .sq_window_size  (sq_window_size),
      .sq_window_data  (sq_window_data),
      .sq_window_write (sq_window_write)
  );

  // STORE PIPELINE
  ooe_store_pipe #(
      .NUM_TAGS(NUM_TAGS)
  ) u_store_pipe (
      .clk               (clk),
      .rst_n             (rst_n),
      .ex_valid          (ex_valid[1]),
      .ex_mop            (store_mop),
      .ex_br_mask        (store_br_mask),
      .ex_src1           (store_src1),
      .ex_src2           (store_src2),
      .ex_vector         (ex_vector[NUM_TAGS+:NUM_TAGS]),
      .tag_misspeculate  (tag_misspeculate),
      .flush_valid       (flush_valid),
      .kill_valid        (kill_valid),
      .kill_mask         (kill_mask),
      .resolve_mask      (resolve_mask),
      .sq_write_valid    (sp_sq_write_valid),
      .sq_write_idx      (sp_sq_write_idx),
      .sq_write_addr     (sp_sq_write_addr),
      .sq_write_data     (sp_sq_write_data),
      .sq_write_mask     (sp_sq_write_mask),
      .sq_write_size     (sp_sq_write_size),
      .sq_write_write    (sp_sq_write_write),
      .sq_write_vector   (sp_sq_write_vector),
      .sq_write_data_wait(sp_sq_write_data_wait),
      .check_valid       (check_valid),
      .check_sq          (check_sq),
      .check_word        (check_word),
      .check_mask        (check_mask),
      .check_pc          (check_pc),
      .tag_clear         (tag_clear),
      .atomic_valid      (sp_atomic_valid),
      .atomic_func       (sp_atomic_func),
      .atomic_word       (sp_atomic_word),
      .atomic_rob        (sp_atomic_rob),
      .atomic_dst        (sp_atomic_dst),
      .atomic_dst_valid  (sp_atomic_dst_valid),
      .atomic_addr       (sp_atomic_addr),
      .atomic_data       (sp_atomic_data),
      .atomic_sq         (sp_atomic_sq),
      .atomic_br_mask    (sp_atomic_br_mask),
      .cmpl_valid        (cmpl_valid[1]),
      .cmpl_rob          (cmpl_rob[`OOE_ROB_IDX_W+:`OOE_ROB_IDX_W]),
      .cmpl_exc          (cmpl_exc[1]),
      .cmpl_cause        (cmpl_cause[`OOE_CAUSE_W+:`OOE_CAUSE_W]),
      .cmpl_tval         (cmpl_tval[`OOE_XLEN+:`OOE_XLEN])
  );

  // ORDERING AND STORE-SET OUTPUTS
  assign order_flush_valid   = order_valid;
  assign order_train_valid   = order_valid;
  assign store_exec_valid    = check_valid;
  assign store_exec_sq_index = check_sq;

  // ATOMIC SEQUENCER
  ooe_lsu_atomic u_atomic (
      .clk               (clk),
      .rst_n             (rst_n),
      .capture_valid     (capture_valid),
      .capture_func      (capture_func),
      .capture_word      (capture_word),
      .capture_rob       (capture_rob),
      .capture_dst       (capture_dst),
      .capture_dst_valid (capture_dst_valid),
      .capture_addr      (capture_addr),
      .capture_data      (sp_atomic_data),
      .capture_sq        (sp_atomic_sq),
      .capture_br_mask   (capture_br_mask),
      .flush_valid       (flush_valid),
      .kill_valid        (kill_valid),
      .kill_mask         (kill_mask),
      .resolve_mask      (resolve_mask),
      .sq_drained        (sq_drained),
      .request_valid     (request_valid),
      .request_pending   (request_pending),
      .request_rob       (request_rob),
      .request_dst       (request_dst),
      .request_dst_valid (request_dst_valid),
      .request_word      (request_word),
      .request_lr        (request_lr),
      .request_sc        (request_sc),
      .request_sc_success(request_sc_success),
      .request_addr      (request_addr),
      .request_br_mask   (request_br_mask),
      .request_fault     (request_fault),
      .request_take      (request_take),
      .outcome_valid     (outcome_valid),
      .outcome_fill      (update_fill),
      .outcome_mshr_wait (update_mshr_wait),
      .outcome_mshr      (update_mshr),
      .result_valid      (result_valid),
      .result_exc        (result_exc),
      .result_old        (result_old),
      .fill_valid        (dc_fill_valid),
      .fill_mshr         (dc_fill_mshr),
      .fill_error        (dc_fill_error),
      .mshr_free         (dc_mshr_free),
      .sq_write_valid    (am_sq_write_valid),
      .sq_write_idx      (am_sq_write_idx),
      .sq_write_addr     (am_sq_write_addr),
      .sq_write_data     (am_sq_write_data),
      .sq_write_mask     (am_sq_write_mask),
      .sq_write_size     (am_sq_write_size),
      .sq_write_write    (am_sq_write_write)
  );

endmodule
