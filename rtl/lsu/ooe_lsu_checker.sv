// Bound assertions of the load-store unit: queues, drain order, load ordering and handshakes.
`include "ooe_defs.vh"

module ooe_lsu_checker (
    input wire clk,
    input wire rst_n,

    // PORTS OF THE UNIT
    input wire [  `OOE_LQ_IDX_W:0] lq_free_count,
    input wire [  `OOE_SQ_IDX_W:0] sq_free_count,
    input wire                     load_issue,
    input wire                     queue_in_pipe,
    input wire                     load_select_inhibit,
    input wire                     flush_valid,
    input wire                     kill_valid,
    input wire [`OOE_BRMASK_W-1:0] kill_mask,
    input wire                     wb_valid,
    input wire                     wb_forward,
    input wire                     announce_valid,
    input wire                     dc_load_valid,
    input wire                     dc_load_dc1_hit,
    input wire                     dc_load_resp_valid,
    input wire [              1:0] dc_load_resp_status,
    input wire                     dc_store_valid,
    input wire                     dc_store_ready,
    input wire [ `OOE_PADDR_W-1:0] dc_store_addr,
    input wire [    `OOE_XLEN-1:0] dc_store_data,
    input wire [              7:0] dc_store_mask,

    // LOAD QUEUE
    input wire [  `OOE_LQ_IDX_W:0] lq_head_ptr,
    input wire [  `OOE_LQ_IDX_W:0] lq_tail_ptr,
    input wire [`OOE_LQ_DEPTH-1:0] lq_in_queue,
    input wire [`OOE_LQ_DEPTH-1:0] lq_killed,
    input wire [              3:0] lq_state   [`OOE_LQ_DEPTH],
    input wire [`OOE_SQ_IDX_W-1:0] lq_sq      [`OOE_LQ_DEPTH],
    input wire [`OOE_LQ_DEPTH-1:0] lq_sq_full,
    input wire [`OOE_SQ_IDX_W-1:0] lq_store   [`OOE_LQ_DEPTH],
    input wire [`OOE_LQ_DEPTH-1:0] lq_wait_valid,
    input wire [`OOE_SQ_IDX_W-1:0] lq_wait_sq [`OOE_LQ_DEPTH],
    input wire                     check_valid,
    input wire                     order_valid,

    // STORE QUEUE
    input wire [  `OOE_SQ_IDX_W:0] sq_head_ptr,
    input wire [  `OOE_SQ_IDX_W:0] sq_sent_ptr,
    input wire [  `OOE_SQ_IDX_W:0] sq_pick_ptr,
    input wire [  `OOE_SQ_IDX_W:0] sq_commit_ptr,
    input wire [  `OOE_SQ_IDX_W:0] sq_tail_ptr,
    input wire [  `OOE_SQ_IDX_W:0] sq_kill_ptr,
    input wire [`OOE_SQ_DEPTH-1:0] sq_addr_valid,
    input wire [`OOE_SQ_DEPTH-1:0] sq_entry_valid,
    input wire [ `OOE_PADDR_W-4:0] sq_drain_first_word,

    // LOAD PIPE, DC1 and result stage
    input wire                     d1_valid,
    input wire                     d1_atomic,
    input wire [`OOE_LQ_IDX_W-1:0] d1_lq,
    input wire                     d1_forward,
    input wire                     d1_deliver,
    input wire [`OOE_BRMASK_W-1:0] d1_br_mask,
    input wire [`OOE_SQ_IDX_W-1:0] d1_sq,
    input wire                     d1_sq_full,
    input wire [`OOE_SQ_IDX_W-1:0] search_idx,
    input wire                     search_store_tagged,  // the found store's vector holds a tag
    input wire [`OOE_BRMASK_W-1:0] wb_br_mask,
    input wire                     take_replay,
    input wire                     take_atomic,
    input wire                     starve_slot,

    // PREDICTED ACCESS AND VERIFYING ISSUE
    input wire                     access_valid,
    input wire [`OOE_LQ_IDX_W-1:0] access_idx,
    input wire [`OOE_BRMASK_W-1:0] access_br_mask,
    input wire                     take_access,
    input wire                     ex_skip,
    input wire                     d1_access,
    input wire                     d1_queue,
    input wire                     d1_cancel,
    input wire                     d1_vector_kill,
    input wire                     d1_predicted,          // verifying issue of a predicted load
    input wire                     d1_skip,
    input wire                     d1_vector_empty,
    input wire                     report_valid,
    input wire                     d2_valid,
    input wire                     d2_live,
    input wire                     d2_access,
    input wire                     update_valid,
    input wire                     wb_vector_kill,
    input wire                     wb_tagged,             // the result stage's vector holds a tag
    input wire                     cmpl_valid,

    // FILL RULE AND ACCESS DROP
    input wire                        dc_load_no_fill,
    input wire                        access_fill_allow,
    input wire                        access_flush,
    input wire [`OOE_LAP_ENTRY_W-1:0] access_flush_entry,
    input wire [`OOE_LAP_ENTRY_W-1:0] lq_lap_entry     [`OOE_LQ_DEPTH],
    input wire [   `OOE_LQ_DEPTH-1:0] lq_pending,
    input wire [   `OOE_LQ_DEPTH-1:0] lq_cancel,
    input wire                        ag_write_valid,
    input wire [   `OOE_LQ_IDX_W-1:0] ag_write_idx,
    input wire                        addr_train_valid,
    input wire                        addr_train_correct,
    input wire                        d1_match,
    input wire                        d1_dropped,

    // ATOMIC SEQUENCER
    input wire [              2:0] atomic_state,
    input wire                     atomic_capture,
    input wire [`OOE_BRMASK_W-1:0] atomic_capture_br_mask
);

  localparam LQ_DEPTH = `OOE_LQ_DEPTH;
  localparam SQ_DEPTH = `OOE_SQ_DEPTH;
  localparam SQ_IDX_W = `OOE_SQ_IDX_W;
  localparam [3:0] LQ_ST_DRAIN = 4'd6;  // load-queue state encoding
  localparam [2:0] ATOMIC_ST_IDLE = 3'd0;  // atomic sequencer state encoding

  // LOAD QUEUE POINTERS
  function automatic int lq_distance(input logic [`OOE_LQ_IDX_W:0] newer,
                                     input logic [`OOE_LQ_IDX_W:0] older);
    int n = int'(newer[`OOE_LQ_IDX_W-1:0]);
    int o = int'(older[`OOE_LQ_IDX_W-1:0]);
    if (newer[`OOE_LQ_IDX_W] == older[`OOE_LQ_IDX_W]) return n - o;
    return n + LQ_DEPTH - o;
  endfunction

  wire [`OOE_SQ_IDX_W:0] sq_count = sq_tail_ptr - sq_head_ptr;

  lq_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) lq_distance(
      lq_tail_ptr, lq_head_ptr
  ) >= 0 && lq_distance(
      lq_tail_ptr, lq_head_ptr
  ) <= LQ_DEPTH);

  lq_free_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(lq_free_count) == LQ_DEPTH - lq_distance(
      lq_tail_ptr, lq_head_ptr
  ));

  lq_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(lq_head_ptr[`OOE_LQ_IDX_W-1:0]) < LQ_DEPTH && int'(lq_tail_ptr[`OOE_LQ_IDX_W-1:0]) < LQ_DEPTH);

  // STORE QUEUE POINTERS: release <= sent <= picked <= commit <= tail
  sq_pointers_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sq_sent_ptr - sq_head_ptr) <= (sq_pick_ptr - sq_head_ptr) &&
    (sq_pick_ptr - sq_head_ptr) <= (sq_commit_ptr - sq_head_ptr) &&
    (sq_commit_ptr - sq_head_ptr) <= sq_count && sq_count <= SQ_DEPTH);

  sq_free_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    {1'b0, sq_free_count} == 7'(SQ_DEPTH) - {1'b0, sq_count});

  // a branch kill never removes a committed store
  sq_kill_keeps_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
    kill_valid && !flush_valid |-> (sq_kill_ptr - sq_commit_ptr) <= (sq_tail_ptr - sq_commit_ptr));

  // DRAIN ORDER: the word at the cache port is the oldest committed store not yet sent
  drain_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    dc_store_valid |-> sq_sent_ptr != sq_pick_ptr &&
    dc_store_addr[`OOE_PADDR_W-1:3] == sq_drain_first_word);

  store_port_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    dc_store_valid && !dc_store_ready |=> dc_store_valid && $stable(
      dc_store_addr
  ) && $stable(
      dc_store_data
  ) && $stable(
      dc_store_mask
  ));

  function automatic bit store_is_older(input logic [SQ_IDX_W-1:0] load_sq, input bit full,
                                        input logic [SQ_IDX_W-1:0] head,
                                        input logic [SQ_IDX_W-1:0] store);
    int older = int'(5'(load_sq - head));
    int position = int'(5'(store - head));
    if (full && older == 0) older = SQ_DEPTH;
    return position < older;
  endfunction

  // STORE-SET WAIT: a load never delivers while the older store it names has no address
  load_waits_for_named_store :
  assert property (@(posedge clk) disable iff (!rst_n)
    d1_valid && d1_deliver && !d1_atomic && lq_wait_valid[d1_lq] && store_is_older(
      d1_sq, d1_sq_full, sq_head_ptr[SQ_IDX_W-1:0], lq_wait_sq[d1_lq]
  ) |-> sq_entry_valid[lq_wait_sq[d1_lq]] && sq_addr_valid[lq_wait_sq[d1_lq]]);

  // ORDERING CHECK: a mark follows a store address by one cycle
  order_after_check :
  assert property (@(posedge clk) disable iff (!rst_n) order_valid |-> $past(
      check_valid
  ));

  forwarding_store_is_older :
  assert property (@(posedge clk) disable iff (!rst_n) d1_valid && d1_forward |-> store_is_older(
      d1_sq, d1_sq_full, sq_head_ptr[SQ_IDX_W-1:0], search_idx
  ) && sq_entry_valid[search_idx]);

  // A store whose vector holds a tag may still be reissued with other data.
  forwarding_store_untagged :
  assert property (@(posedge clk) disable iff (!rst_n) d1_valid && d1_forward |->
      !search_store_tagged);

  // DRAIN WAIT
  // A load held by a partly overlapping store leaves the wait in the cycle
  // after that store stops being older than it. A longer wait means that it
  // watches a younger store that took the same entry.
  logic [LQ_DEPTH-1:0] drain_store_gone;
  always_comb begin
    for (int e = 0; e < LQ_DEPTH; e++) begin
      drain_store_gone[e] = lq_in_queue[e] && lq_state[e] == LQ_ST_DRAIN &&
          !store_is_older(lq_sq[e], lq_sq_full[e], sq_head_ptr[SQ_IDX_W-1:0], lq_store[e]);
    end
  end

  drain_wait_ends :
  assert property (@(posedge clk) disable iff (!rst_n) (drain_store_gone & $past(
      drain_store_gone
  )) == '0);

  // KILLED LOADS stay silent
  no_announce_when_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
    announce_valid |-> !flush_valid && !(kill_valid && (d1_br_mask & kill_mask) != 0));

  no_result_when_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_valid |-> !flush_valid && !(kill_valid && (wb_br_mask & kill_mask) != 0));

  // SLOT RESERVATION
  one_source_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(take_replay && take_atomic) && !(take_replay && queue_in_pipe) &&
    !(take_atomic && queue_in_pipe));

  access_takes_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_access |-> !take_replay && !take_atomic && !queue_in_pipe);

  // PREDICTED ACCESS AND VERIFYING ISSUE
  skip_makes_no_request :
  assert property (@(posedge clk) disable iff (!rst_n) queue_in_pipe && ex_skip |-> !dc_load_valid);

  // The pipe kills a predicted access by the mask it carries, so that mask must
  // give the same answer as the queue's kill check by position.
  access_mask_matches_queue_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
    access_valid && !flush_valid |->
      lq_killed[access_idx] == (kill_valid && (access_br_mask & kill_mask) != 0));

  cancelled_access_silent :
  assert property (@(posedge clk) disable iff (!rst_n) d1_valid && d1_cancel |-> !announce_valid);

  access_writes_no_queue_state :
  assert property (@(posedge clk) disable iff (!rst_n) d2_live && d2_access |-> !update_valid);

  report_from_queue_issue :
  assert property (@(posedge clk) disable iff (!rst_n) report_valid |-> d1_queue && !d1_access);

  // FILL RULE
  no_fill_only_for_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    dc_load_no_fill |-> dc_load_valid && take_access && !queue_in_pipe);

  access_fill_needs_full_confidence :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_access && !queue_in_pipe && !access_fill_allow |-> dc_load_no_fill);

  // ACCESS DROP, only the wrong check's own LAP entry
  for (genvar e = 0; e < LQ_DEPTH; e++) begin : g_access_drop
    access_drop_keeps_other_entries :
    assert property (@(posedge clk) disable iff (!rst_n)
      lq_pending[e] && lq_in_queue[e] && !lq_killed[e] && !lq_cancel[e] &&
        !(take_access && access_idx == e) && !(ag_write_valid && ag_write_idx == e) &&
        !(access_flush && lq_lap_entry[e] == access_flush_entry) |=> lq_pending[e])
    else $error("entry %0d lost its pending access without a cause", e);
  end

  // ADDRESS TRAINING of a verifying issue
  wrong_prediction_trains_wrong :
  assert property (@(posedge clk) disable iff (!rst_n)
    addr_train_valid && d1_predicted && !d1_match |-> !addr_train_correct);

  dropped_access_trains_on_address :
  assert property (@(posedge clk) disable iff (!rst_n)
    addr_train_valid && d1_predicted && d1_dropped |-> addr_train_correct == d1_match);

  // The consumers of a predicted load carry only its own tag, so its real data
  // may wake them only once no base tag can fail.
  predicted_data_after_base :
  assert property (@(posedge clk) disable iff (!rst_n)
    d1_valid && d1_queue && d1_predicted && !d1_skip && announce_valid |-> d1_vector_empty);

  // MISSPECULATED LOADS stay silent
  no_announce_when_misspeculated :
  assert property (@(posedge clk) disable iff (!rst_n)
    d1_valid && d1_vector_kill |-> !announce_valid && !report_valid);

  no_result_when_misspeculated :
  assert property (@(posedge clk) disable iff (!rst_n) wb_vector_kill |-> !wb_valid && !cmpl_valid);

  // LOAD BUS FORWARDING
  // The bypass takes the load bus before the result stage's kill, so the two
  // valids may differ only by that kill.
  forward_differs_by_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_forward && !wb_valid |-> flush_valid || (kill_valid && (wb_br_mask & kill_mask) != 0) ||
      wb_vector_kill);

  result_is_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> wb_forward);

  // A consumer of a predicted load holds only the load's own tag, so the real
  // data of its queue issue must reach the bus with no tag that could kill it there.
  logic d2_predicted_reg;
  logic wb_predicted_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d2_predicted_reg <= 1'b0;
      wb_predicted_reg <= 1'b0;
    end else begin
      d2_predicted_reg <= d1_valid && d1_queue && d1_predicted;
      wb_predicted_reg <= d2_valid && d2_predicted_reg;
    end
  end

  predicted_forward_untagged :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_forward && wb_predicted_reg |-> !wb_tagged);

  starve_slot_left_free :
  assert property (@(posedge clk) disable iff (!rst_n) starve_slot |-> !dc_load_valid);

  // ATOMIC CAPTURE
  // Only flush or a kill of the capture's own mask may drop it, whatever the
  // sequencer holds from before.
  atomic_capture_leaves_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    atomic_state == ATOMIC_ST_IDLE && atomic_capture && !flush_valid &&
      !(kill_valid && (atomic_capture_br_mask & kill_mask) != 0) |=>
      atomic_state != ATOMIC_ST_IDLE);

  // NEIGHBOUR BEHAVIOUR relied on here
  inhibit_honoured :
  assert property (@(posedge clk) disable iff (!rst_n) load_select_inhibit |-> ##2 !load_issue);

  dc1_hit_means_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
    dc_load_dc1_hit |=> dc_load_resp_valid && dc_load_resp_status == `OOE_DC_HIT);

endmodule

bind ooe_lsu ooe_lsu_checker u_lsu_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .lq_free_count      (lq_free_count),
    .sq_free_count      (sq_free_count),
    .load_issue         (ex_valid[0]),
    .queue_in_pipe      (u_load.u_load_pipe.ex_in_pipe),
    .load_select_inhibit(load_select_inhibit),
    .flush_valid        (flush_valid),
    .kill_valid         (kill_valid),
    .kill_mask          (kill_mask),
    .wb_valid           (wb_valid),
    .wb_forward         (wb_forward),
    .announce_valid     (announce_valid),
    .dc_load_valid      (dc_load_valid),
    .dc_load_dc1_hit    (dc_load_dc1_hit),
    .dc_load_resp_valid (dc_load_resp_valid),
    .dc_load_resp_status(dc_load_resp_status),
    .dc_store_valid     (dc_store_valid),
    .dc_store_ready     (dc_store_ready),
    .dc_store_addr      (dc_store_addr),
    .dc_store_data      (dc_store_data),
    .dc_store_mask      (dc_store_mask),
    .lq_head_ptr        (u_load.u_load_queue.head_reg),
    .lq_tail_ptr        (u_load.u_load_queue.tail_reg),
    .lq_in_queue        (u_load.u_load_queue.in_queue),
    .lq_killed          (u_load.u_load_queue.is_killed),
    .lq_state           (u_load.u_load_queue.state_reg),
    .lq_sq              (u_load.u_load_queue.sq_reg),
    .lq_sq_full         (u_load.u_load_queue.sq_full_reg),
    .lq_store           (u_load.u_load_queue.store_reg),
    .lq_wait_valid      (u_load.u_load_queue.wait_valid_reg),
    .lq_wait_sq         (u_load.u_load_queue.wait_sq_reg),
    .check_valid        (u_load.u_load_queue.check_valid),
    .order_valid        (u_load.u_load_queue.order_valid),
    .sq_head_ptr        (u_store_queue.head_reg),
    .sq_sent_ptr        (u_store_queue.sent_reg),
    .sq_pick_ptr        (u_store_queue.pick_reg),
    .sq_commit_ptr      (u_store_queue.commit_reg),
    .sq_tail_ptr        (u_store_queue.tail_reg),
    .sq_kill_ptr        (u_store_queue.snap_reg[kill_ckpt]),
    .sq_addr_valid      (u_store_queue.addr_valid_reg),
    .sq_entry_valid     (u_store_queue.valid_vec),
    .sq_drain_first_word(u_store_queue.word_reg[u_store_queue.sent_reg[`OOE_SQ_IDX_W-1:0]]),
    .d1_valid           (u_load.u_load_pipe.d1_valid_reg),
    .d1_atomic          (u_load.u_load_pipe.d1_atomic_reg),
    .d1_lq              (u_load.u_load_pipe.d1_lq_reg),
    .d1_forward         (u_load.u_load_pipe.d1_forward),
    .d1_deliver         (u_load.u_load_pipe.d1_deliver),
    .d1_br_mask         (u_load.u_load_pipe.d1_br_mask_reg),
    .d1_sq              (u_load.u_load_pipe.d1_sq_reg),
    .d1_sq_full         (u_load.u_load_pipe.d1_sq_full_reg),
    .search_idx         (u_load.u_load_pipe.search_idx),
    .search_store_tagged(|u_store_queue.vector_reg[u_load.u_load_pipe.search_idx]),
    .wb_br_mask         (u_load.u_load_pipe.wb_br_mask_reg),
    .take_replay        (u_load.u_load_pipe.take_replay),
    .take_atomic        (u_load.u_load_pipe.take_atomic),
    .starve_slot        (u_load.u_load_pipe.slot_starve),
    .access_valid       (u_load.u_load_queue.access_valid),
    .access_idx         (u_load.u_load_queue.access_idx),
    .access_br_mask     (u_load.u_load_queue.access_br_mask),
    .take_access        (u_load.u_load_pipe.take_access),
    .ex_skip            (u_load.u_load_pipe.ex_skip),
    .d1_access          (u_load.u_load_pipe.d1_access_reg),
    .d1_queue           (u_load.u_load_pipe.d1_queue_reg),
    .d1_cancel          (u_load.u_load_pipe.d1_cancel),
    .d1_vector_kill     (u_load.u_load_pipe.d1_vector_kill),
    .d1_predicted       (u_load.u_load_pipe.d1_predicted_reg),
    .d1_skip            (u_load.u_load_pipe.d1_skip_reg),
    .d1_vector_empty    (u_load.u_load_pipe.d1_vector_empty),
    .report_valid       (report_valid),
    .d2_valid           (u_load.u_load_pipe.d2_valid_reg),
    .d2_live            (u_load.u_load_pipe.d2_live),
    .d2_access          (u_load.u_load_pipe.d2_access_reg),
    .update_valid       (u_load.u_load_pipe.update_valid),
    .wb_vector_kill     (u_load.u_load_pipe.wb_vector_kill),
    .wb_tagged          (|u_load.u_load_pipe.wb_vector_reg),
    .cmpl_valid         (cmpl_valid[0]),
    .dc_load_no_fill    (dc_load_no_fill),
    .access_fill_allow  (u_load.u_load_queue.access_fill_allow),
    .access_flush       (u_load.u_load_queue.access_flush),
    .access_flush_entry (u_load.u_load_queue.access_flush_entry),
    .lq_lap_entry       (u_load.u_load_queue.lap_entry_reg),
    .lq_pending         (u_load.u_load_queue.pending_reg),
    .lq_cancel          (u_load.u_load_queue.cancel_hit),
    .ag_write_valid     (u_load.u_load_queue.ag_write_valid),
    .ag_write_idx       (u_load.u_load_queue.ag_write_idx),
    .addr_train_valid   (addr_train_valid),
    .addr_train_correct (addr_train_correct),
    .d1_match           (u_load.u_load_pipe.d1_match_reg),
    .d1_dropped         (u_load.u_load_pipe.d1_dropped_reg),
    .atomic_state       (u_atomic.state_reg),
    .atomic_capture     (capture_valid),
    .atomic_capture_br_mask(capture_br_mask)
);
