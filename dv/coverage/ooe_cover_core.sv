`include "ooe_defs.vh"

module ooe_cover_core #(
    parameter int ROB_DEPTH    = 128,
    parameter int INT_IQ_DEPTH = 24,
    parameter int MEM_IQ_DEPTH = 20,
    parameter int NUM_TAGS     = 16,
    parameter int NUM_MSHRS    = 8,
    parameter int TAG_W        = 4,
    parameter int FREE_W       = 8
) (
    input logic clk,
    input logic gclk,
    input logic rst_n,

    // PORTS
    input logic [                 `OOE_WIDTH-1:0] s_dispatch_valid,
    input logic [                 `OOE_WIDTH-1:0] s_dispatch_ready,
    input logic                                   m_redirect_valid,
    input logic [                `OOE_RDR_W-1:0] m_redirect_reason,
    input logic                                   m_axi_arvalid,
    input logic                                   m_axi_rvalid,
    input logic                                   m_axi_rready,
    input logic [                            1:0] m_axi_rresp,
    input logic                                   m_axi_bvalid,
    input logic                                   m_axi_bready,
    input logic [                            1:0] m_axi_bresp,
    input logic                                   unit_sleep,

    // COMMIT
    input logic [                 `OOE_WIDTH-1:0] commit_valid,
    input logic                                   trap_valid,
    input logic                                   trap_interrupt,
    input logic [              `OOE_CAUSE_W-1:0] trap_cause,
    input logic                                   flush_valid,
    input logic                                   kill_valid,
    input logic                                   order_flush_valid,
    input logic [                            7:0] spec_ctl,
    input logic                                   write_error_event,
    input logic                                   fill_error_event,
    input logic                                   write_mooestatus,

    // OCCUPANCY
    input logic [           `OOE_ROB_IDX_W-1:0] rob_free_count,
    input logic [                            5:0] iq0_free_count,
    input logic [                            5:0] iq1_free_count,
    input logic [                            5:0] mq_free_count,
    input logic [              `OOE_LQ_IDX_W:0] lq_free_count,
    input logic [              `OOE_SQ_IDX_W:0] sq_free_count,
    input logic [                   FREE_W-1:0] preg_free_count,
    input logic [             `OOE_NUM_CKPT-1:0] ckpt_valid,
    input logic [                  NUM_MSHRS-1:0] mshr_busy,
    input logic [          `OOE_DC_WBB_DEPTH-1:0] wbb_busy,

    // SPECULATION
    input logic [                 `OOE_WIDTH-1:0] tag_request,
    input logic [                 `OOE_WIDTH-1:0] tag_grant,
    input logic [                       TAG_W:0] tag_free_count,
    input logic [                   NUM_TAGS-1:0] tag_clear,
    input logic [                   NUM_TAGS-1:0] tag_misspeculate,
    input logic                                   ckpt_take_valid,
    input logic [                   NUM_TAGS-1:0] mq_misspeculate_request,
    input logic [             `OOE_NUM_PREGS-1:0] mq_unavailable_pregs,
    input logic [                 `OOE_WIDTH-1:0] lq_alloc_predicted,
    input logic [                 `OOE_WIDTH-1:0] lq_alloc_wait_valid,
    input logic [                            2:0] lq_alloc_count,
    input logic [                            1:0] throttle_level,
    input logic [               MEM_IQ_DEPTH-1:0] mq_pending_rows,

    // QUEUE ROWS
    input logic [                 `OOE_WIDTH-1:0] iq0_insert_valid,
    input logic [    `OOE_WIDTH*INT_IQ_DEPTH-1:0] iq0_insert_rows,
    input logic [               INT_IQ_DEPTH-1:0] iq0_select_rows,
    input logic [               INT_IQ_DEPTH-1:0] iq0_row_kill,
    input logic [               INT_IQ_DEPTH-1:0] iq0_remove_rows,
    input logic [               INT_IQ_DEPTH-1:0] iq0_reissue_rows,
    input logic [                 `OOE_WIDTH-1:0] iq1_insert_valid,
    input logic [    `OOE_WIDTH*INT_IQ_DEPTH-1:0] iq1_insert_rows,
    input logic [               INT_IQ_DEPTH-1:0] iq1_select_rows,
    input logic [               INT_IQ_DEPTH-1:0] iq1_row_kill,
    input logic [               INT_IQ_DEPTH-1:0] iq1_remove_rows,
    input logic [               INT_IQ_DEPTH-1:0] iq1_reissue_rows,
    input logic [                 `OOE_WIDTH-1:0] mq_insert_valid,
    input logic [    `OOE_WIDTH*MEM_IQ_DEPTH-1:0] mq_insert_rows,
    input logic [               MEM_IQ_DEPTH-1:0] mq_select_rows,
    input logic [               MEM_IQ_DEPTH-1:0] mq_row_kill,
    input logic [               MEM_IQ_DEPTH-1:0] mq_remove_rows,
    input logic [               MEM_IQ_DEPTH-1:0] mq_reissue_rows
);

  // ---------------------------------------------------------------------------
  // DERIVED STATE
  // ---------------------------------------------------------------------------
  logic [INT_IQ_DEPTH-1:0] iq0_waiting;
  logic [INT_IQ_DEPTH-1:0] iq1_waiting;
  logic [MEM_IQ_DEPTH-1:0] mq_waiting;

  ooe_cover_rows #(
      .DEPTH   (INT_IQ_DEPTH),
      .NUM_TAGS(NUM_TAGS)
  ) u_iq0_rows (
      .clk             (gclk),
      .rst_n           (rst_n),
      .insert_valid    (iq0_insert_valid),
      .insert_rows     (iq0_insert_rows),
      .select_rows     (iq0_select_rows),
      .row_kill        (iq0_row_kill),
      .remove_rows     (iq0_remove_rows),
      .reissue_rows    (iq0_reissue_rows),
      .tag_misspeculate(tag_misspeculate),
      .second_tag      (),
      .waiting         (iq0_waiting)
  );

  ooe_cover_rows #(
      .DEPTH   (INT_IQ_DEPTH),
      .NUM_TAGS(NUM_TAGS)
  ) u_iq1_rows (
      .clk             (gclk),
      .rst_n           (rst_n),
      .insert_valid    (iq1_insert_valid),
      .insert_rows     (iq1_insert_rows),
      .select_rows     (iq1_select_rows),
      .row_kill        (iq1_row_kill),
      .remove_rows     (iq1_remove_rows),
      .reissue_rows    (iq1_reissue_rows),
      .tag_misspeculate(tag_misspeculate),
      .second_tag      (),
      .waiting         (iq1_waiting)
  );

  ooe_cover_rows #(
      .DEPTH   (MEM_IQ_DEPTH),
      .NUM_TAGS(NUM_TAGS)
  ) u_mq_rows (
      .clk             (gclk),
      .rst_n           (rst_n),
      .insert_valid    (mq_insert_valid),
      .insert_rows     (mq_insert_rows),
      .select_rows     (mq_select_rows),
      .row_kill        (mq_row_kill),
      .remove_rows     (mq_remove_rows),
      .reissue_rows    (mq_reissue_rows),
      .tag_misspeculate(tag_misspeculate),
      .second_tag      (),
      .waiting         (mq_waiting)
  );

  wire reissue_waiting = iq0_waiting != '0 || iq1_waiting != '0 || mq_waiting != '0;
  wire tag_denied = (tag_request & ~tag_grant) != '0;
  wire misspeculate = tag_misspeculate != '0;

  // a predicted load is one of the first lq_alloc_count slots with its predicted bit
  logic predicted_alloc;
  always_comb begin
    predicted_alloc = 1'b0;
    for (int slot = 0; slot < `OOE_WIDTH; slot++) begin
      if (slot < lq_alloc_count && lq_alloc_predicted[slot]) predicted_alloc = 1'b1;
    end
  end

  logic [1:0] reset_length;  // cycles of the reset that just ended, saturating
  logic       reset_ended;
  logic       sleep_before;
  logic       traffic_before;
  always_ff @(posedge clk) begin
    reset_ended    <= !rst_n;
    sleep_before   <= unit_sleep;
    traffic_before <= mshr_busy != '0 || wbb_busy != '0;
    if (rst_n) reset_length <= 2'd0;
    else if (reset_length != 2'd3) reset_length <= reset_length + 2'd1;
  end
  wire after_reset = rst_n && reset_ended;

  // ---------------------------------------------------------------------------
  // DIRECTED CORNER CASES
  // ---------------------------------------------------------------------------
  corner_tag_exhaustion_pointer_chase :
  cover property (@(posedge gclk) disable iff (!rst_n)
      tag_denied && tag_free_count == '0 && mq_pending_rows != '0);

  corner_interrupt_with_reissue_pending :
  cover property (@(posedge gclk) disable iff (!rst_n)
      trap_valid && trap_interrupt && reissue_waiting);

  // ---------------------------------------------------------------------------
  // DESIGN REVIEW
  // ---------------------------------------------------------------------------
  review_r1_failing_load_destination_unavailable :
  cover property (@(posedge gclk) disable iff (!rst_n)
      mq_misspeculate_request != '0 && mq_unavailable_pregs != '0);

  review_r3_clear_with_checkpoint_take :
  cover property (@(posedge gclk) disable iff (!rst_n) tag_clear != '0 && ckpt_take_valid);

  review_r3_clear_with_restore :
  cover property (@(posedge gclk) disable iff (!rst_n) tag_clear != '0 && kill_valid);

  review_r6_flush_with_fill_and_writeback :
  cover property (@(posedge gclk) disable iff (!rst_n)
      flush_valid && mshr_busy != '0 && wbb_busy != '0);

  review_s3_fence_i_redirect :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_redirect_valid && m_redirect_reason == `OOE_RDR_FENCE_I);

  review_s4_fill_error_on_store :
  cover property (@(posedge gclk) disable iff (!rst_n) fill_error_event);

  review_s5_reset_in_sleep :
  cover property (@(posedge clk) !rst_n && sleep_before);

  // ---------------------------------------------------------------------------
  // INTERFACE ERRORS
  // ---------------------------------------------------------------------------
  error_read_response :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready && m_axi_rresp != 2'b00);

  error_write_response :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && m_axi_bready && m_axi_bresp != 2'b00);

  error_write_error_bit :
  cover property (@(posedge gclk) disable iff (!rst_n) write_error_event);

  error_mooestatus_set_and_write :
  cover property (@(posedge gclk) disable iff (!rst_n)
      write_mooestatus && (write_error_event || fill_error_event));

  error_trap_insn_misaligned :
  cover property (@(posedge gclk) disable iff (!rst_n)
      trap_valid && !trap_interrupt && trap_cause == `OOE_EXC_INSN_MISALIGNED);

  error_trap_insn_access :
  cover property (@(posedge gclk) disable iff (!rst_n)
      trap_valid && !trap_interrupt && trap_cause == `OOE_EXC_INSN_ACCESS);

  error_trap_illegal :
  cover property (@(posedge gclk) disable iff (!rst_n)
      trap_valid && !trap_interrupt && trap_cause == `OOE_EXC_ILLEGAL);

  error_trap_breakpoint :
  cover property (@(posedge gclk) disable iff (!rst_n)
      trap_valid && !trap_interrupt && trap_cause == `OOE_EXC_BREAKPOINT);

  error_trap_load_misaligned :
  cover property (@(posedge gclk) disable iff (!rst_n)
      trap_valid && !trap_interrupt && trap_cause == `OOE_EXC_LOAD_MISALIGNED);

  error_trap_load_access :
  cover property (@(posedge gclk) disable iff (!rst_n)
      trap_valid && !trap_interrupt && trap_cause == `OOE_EXC_LOAD_ACCESS);

  error_trap_store_misaligned :
  cover property (@(posedge gclk) disable iff (!rst_n)
      trap_valid && !trap_interrupt && trap_cause == `OOE_EXC_STORE_MISALIGNED);

  error_trap_store_access :
  cover property (@(posedge gclk) disable iff (!rst_n)
      trap_valid && !trap_interrupt && trap_cause == `OOE_EXC_STORE_ACCESS);

  error_trap_ecall_user :
  cover property (@(posedge gclk) disable iff (!rst_n)
      trap_valid && !trap_interrupt && trap_cause == `OOE_EXC_ECALL_U);

  error_trap_ecall_machine :
  cover property (@(posedge gclk) disable iff (!rst_n)
      trap_valid && !trap_interrupt && trap_cause == `OOE_EXC_ECALL_M);

  // ---------------------------------------------------------------------------
  // INTERRUPTS
  // ---------------------------------------------------------------------------
  interrupt_external :
  cover property (@(posedge gclk) disable iff (!rst_n)
      trap_valid && trap_interrupt && trap_cause == `OOE_IRQ_MEI);

  interrupt_software :
  cover property (@(posedge gclk) disable iff (!rst_n)
      trap_valid && trap_interrupt && trap_cause == `OOE_IRQ_MSI);

  interrupt_timer :
  cover property (@(posedge gclk) disable iff (!rst_n)
      trap_valid && trap_interrupt && trap_cause == `OOE_IRQ_MTI);

  interrupt_bus_error :
  cover property (@(posedge gclk) disable iff (!rst_n)
      trap_valid && trap_interrupt && trap_cause == `OOE_IRQ_BUS_ERROR);

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  reset_in_traffic :
  cover property (@(posedge clk) !rst_n && reset_length == 2'd0 && traffic_before);

  reset_one_cycle :
  cover property (@(posedge clk) after_reset && reset_length == 2'd1);

  reset_dispatch_first_cycle :
  cover property (@(posedge clk) after_reset && (s_dispatch_valid & s_dispatch_ready) != '0);

  // ---------------------------------------------------------------------------
  // MSPECCTL
  // ---------------------------------------------------------------------------
  mspecctl_all_speculation :
  cover property (@(posedge gclk) disable iff (!rst_n)
      spec_ctl[1:0] == 2'b00 && commit_valid != '0);

  mspecctl_no_address_prediction :
  cover property (@(posedge gclk) disable iff (!rst_n)
      spec_ctl[1:0] == 2'b01 && commit_valid != '0);

  mspecctl_no_hit_speculation :
  cover property (@(posedge gclk) disable iff (!rst_n)
      spec_ctl[1:0] == 2'b10 && commit_valid != '0);

  mspecctl_no_speculation :
  cover property (@(posedge gclk) disable iff (!rst_n)
      spec_ctl[1:0] == 2'b11 && commit_valid != '0);

  mspecctl_reserve_zero :
  cover property (@(posedge gclk) disable iff (!rst_n)
      spec_ctl[7:4] == 4'd0 && commit_valid != '0);

  mspecctl_reserve_fifteen :
  cover property (@(posedge gclk) disable iff (!rst_n)
      spec_ctl[7:4] == 4'd15 && commit_valid != '0);

  // ---------------------------------------------------------------------------
  // FULL QUEUES
  // ---------------------------------------------------------------------------
  full_rob :
  cover property (@(posedge gclk) disable iff (!rst_n) rob_free_count == '0);

  full_iq0 :
  cover property (@(posedge gclk) disable iff (!rst_n) iq0_free_count == '0);

  full_iq1 :
  cover property (@(posedge gclk) disable iff (!rst_n) iq1_free_count == '0);

  full_mq :
  cover property (@(posedge gclk) disable iff (!rst_n) mq_free_count == '0);

  full_load_queue :
  cover property (@(posedge gclk) disable iff (!rst_n) lq_free_count == '0);

  full_store_queue :
  cover property (@(posedge gclk) disable iff (!rst_n) sq_free_count == '0);

  full_free_list :
  cover property (@(posedge gclk) disable iff (!rst_n) preg_free_count == '0);

  full_checkpoints :
  cover property (@(posedge gclk) disable iff (!rst_n) ckpt_valid == '1);

  full_tags :
  cover property (@(posedge gclk) disable iff (!rst_n) tag_free_count == '0);

  full_tags_request_denied :
  cover property (@(posedge gclk) disable iff (!rst_n) tag_denied);

  full_mshrs :
  cover property (@(posedge gclk) disable iff (!rst_n) mshr_busy == '1);

  // ---------------------------------------------------------------------------
  // RECOVERY AND SPECULATION
  // ---------------------------------------------------------------------------
  recovery_redirect_with_misspeculate :
  cover property (@(posedge gclk) disable iff (!rst_n) kill_valid && misspeculate);

  recovery_order_flush :
  cover property (@(posedge gclk) disable iff (!rst_n) order_flush_valid);

  recovery_order_redirect :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_redirect_valid && m_redirect_reason == `OOE_RDR_ORDER);

  speculation_predicted_load :
  cover property (@(posedge gclk) disable iff (!rst_n) predicted_alloc);

  speculation_store_set_wait :
  cover property (@(posedge gclk) disable iff (!rst_n)
      (lq_alloc_wait_valid & ((4'b1 << lq_alloc_count) - 4'b1)) != '0);

  speculation_throttle_level_1 :
  cover property (@(posedge gclk) disable iff (!rst_n) throttle_level == 2'd1);

  speculation_throttle_level_2 :
  cover property (@(posedge gclk) disable iff (!rst_n) throttle_level == 2'd2);

  speculation_wfi_sleep :
  cover property (@(posedge clk) disable iff (!rst_n) unit_sleep && !sleep_before);

endmodule

bind ooe_core ooe_cover_core #(
    .ROB_DEPTH   (ROB_DEPTH),
    .INT_IQ_DEPTH(INT_IQ_DEPTH),
    .MEM_IQ_DEPTH(MEM_IQ_DEPTH),
    .NUM_TAGS    (NUM_TAGS),
    .NUM_MSHRS   (NUM_MSHRS),
    .TAG_W       (TAG_W),
    .FREE_W      (8)
) u_cover_core (
    .clk                    (clk),
    .gclk                   (gclk),
    .rst_n                  (rst_n),
    .s_dispatch_valid       (s_dispatch_valid),
    .s_dispatch_ready       (s_dispatch_ready),
    .m_redirect_valid       (m_redirect_valid),
    .m_redirect_reason      (m_redirect_reason),
    .m_axi_arvalid          (m_axi_arvalid),
    .m_axi_rvalid           (m_axi_rvalid),
    .m_axi_rready           (m_axi_rready),
    .m_axi_rresp            (m_axi_rresp),
    .m_axi_bvalid           (m_axi_bvalid),
    .m_axi_bready           (m_axi_bready),
    .m_axi_bresp            (m_axi_bresp),
    .unit_sleep             (unit_sleep),
    .commit_valid           (commit_valid),
    .trap_valid             (u_commit.trap_valid),
    .trap_interrupt         (u_commit.trap_interrupt),
    .trap_cause             (u_commit.trap_cause),
    .flush_valid            (flush_valid),
    .kill_valid             (kill_valid),
    .order_flush_valid      (order_flush_valid),
    .spec_ctl               (spec_ctl),
    .write_error_event      (write_error_event),
    .fill_error_event       (fill_error_event),
    .write_mooestatus       (u_commit.u_csr.write_mooestatus),
    .rob_free_count         (rob_free_count),
    .iq0_free_count         (iq0_free_count),
    .iq1_free_count         (iq1_free_count),
    .mq_free_count          (mq_free_count),
    .lq_free_count          (lq_free_count),
    .sq_free_count          (sq_free_count),
    .preg_free_count        (u_front.preg_free_count),
    .ckpt_valid             (u_front.u_rename.ckpt_valid_reg),
    .mshr_busy              (u_dcache.mshr_busy),
    .wbb_busy               (u_dcache.wbb_busy),
    .tag_request            (tag_request),
    .tag_grant              (tag_grant),
    .tag_free_count         (tag_free_count),
    .tag_clear              (tag_clear),
    .tag_misspeculate       (tag_misspeculate),
    .ckpt_take_valid        (ckpt_take_valid),
    .mq_misspeculate_request(mq_misspeculate_request),
    .mq_unavailable_pregs   (mq_unavailable_pregs),
    .lq_alloc_predicted     (lq_alloc_predicted),
    .lq_alloc_wait_valid    (lq_alloc_wait_valid),
    .lq_alloc_count         (lq_alloc_count),
    .throttle_level         (throttle_level),
    .mq_pending_rows        (mq_pending_rows),
    .iq0_insert_valid       (iq0_insert_accept),
    .iq0_insert_rows        (iq0_insert_rows),
    .iq0_select_rows        (iq0_select_rows),
    .iq0_row_kill           (iq0_row_kill),
    .iq0_remove_rows        (iq0_remove_rows),
    .iq0_reissue_rows       (iq0_reissue_rows),
    .iq1_insert_valid       (iq1_insert_accept),
    .iq1_insert_rows        (iq1_insert_rows),
    .iq1_select_rows        (iq1_select_rows),
    .iq1_row_kill           (iq1_row_kill),
    .iq1_remove_rows        (iq1_remove_rows),
    .iq1_reissue_rows       (iq1_reissue_rows),
    .mq_insert_valid        (mq_insert_accept),
    .mq_insert_rows         (mq_insert_rows),
    .mq_select_rows         (mq_select_rows),
    .mq_row_kill            (mq_row_kill),
    .mq_remove_rows         (mq_remove_rows),
    .mq_reissue_rows        (mq_reissue_rows)
);
