// Top level of the Suncheon-OOE out-of-order execution engine.
`include "ooe_defs.vh"
`include "ooe_lap_defs.vh"

module ooe_core #(
    parameter ROB_DEPTH    = 128,
    parameter INT_IQ_DEPTH = 24,
    parameter MEM_IQ_DEPTH = 20,
    parameter NUM_TAGS     = 16,
    parameter NUM_MSHRS    = 8
) (
    input wire clk,
    input wire rst_n,

    // DISPATCH
    input  wire [           `OOE_WIDTH-1:0] s_dispatch_valid,
    input  wire [`OOE_WIDTH*`OOE_DOP_W-1:0] s_dispatch_op,
    output wire [           `OOE_WIDTH-1:0] s_dispatch_ready,

    // REDIRECT AND BRANCH TRAINING
    output wire                  m_redirect_valid,
    output wire [ `OOE_XLEN-1:0] m_redirect_pc,
    output wire [`OOE_RDR_W-1:0] m_redirect_reason,
    output wire                  m_branch_valid,
    output wire [ `OOE_XLEN-1:0] m_branch_pc,
    output wire                  m_branch_taken,
    output wire [ `OOE_XLEN-1:0] m_branch_target,
    output wire                  m_branch_mispredict,
    output wire [           1:0] m_branch_kind,

    // AXI4 MASTER
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [  `OOE_AXI_ID_W-1:0] m_axi_arid,
    output wire [`OOE_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    input  wire [  `OOE_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`OOE_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [  `OOE_AXI_ID_W-1:0] m_axi_awid,
    output wire [`OOE_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    output wire [`OOE_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`OOE_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    input  wire [  `OOE_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,

    // INTERRUPTS AND TIME
    input wire                 irq_external,
    input wire                 irq_timer,
    input wire                 irq_software,
    input wire [`OOE_XLEN-1:0] mtime,

    // RETIRE TRACE, slot 0 in the low bits of each field
    output wire [             `OOE_WIDTH-1:0] m_trace_valid,
    output wire [   `OOE_WIDTH*`OOE_XLEN-1:0] m_trace_pc,
    output wire [   `OOE_WIDTH*`OOE_ILEN-1:0] m_trace_insn,
    output wire [           `OOE_WIDTH*2-1:0] m_trace_priv,
    output wire [             `OOE_WIDTH-1:0] m_trace_rd_valid,
    output wire [ `OOE_WIDTH*`OOE_AREG_W-1:0] m_trace_rd,
    output wire [   `OOE_WIDTH*`OOE_XLEN-1:0] m_trace_rd_value,
    output wire [             `OOE_WIDTH-1:0] m_trace_mem_valid,
    output wire [             `OOE_WIDTH-1:0] m_trace_mem_write,
    output wire [   `OOE_WIDTH*`OOE_XLEN-1:0] m_trace_mem_addr,
    output wire [           `OOE_WIDTH*2-1:0] m_trace_mem_size,
    output wire [   `OOE_WIDTH*`OOE_XLEN-1:0] m_trace_mem_wdata,
    output wire [             `OOE_WIDTH-1:0] m_trace_trap_valid,
    output wire [             `OOE_WIDTH-1:0] m_trace_trap_interrupt,
    output wire [`OOE_WIDTH*`OOE_CAUSE_W-1:0] m_trace_trap_cause,
    output wire [   `OOE_WIDTH*`OOE_XLEN-1:0] m_trace_trap_tval,

    // POWER
    output wire sleep
);


  localparam TAG_W = $clog2(NUM_TAGS);

  // ---------------------------------------------------------------------------
  // OUTPUTS HELD LOW IN RESET
  // ---------------------------------------------------------------------------
  // Valid and ready outputs are gated by rst_n directly, because the flops
  // behind them clear only at the first clock edge of a synchronous reset.
  wire [`OOE_WIDTH-1:0] unit_s_dispatch_ready;
  wire                  unit_m_redirect_valid;
  wire                  unit_m_branch_valid;
  wire [`OOE_WIDTH-1:0] unit_m_trace_valid;
  wire                  unit_m_axi_arvalid;
  wire                  unit_m_axi_awvalid;
  wire                  unit_m_axi_wvalid;
  wire                  unit_m_axi_rready;
  wire                  unit_m_axi_bready;
  wire                  unit_sleep;
  wire                  sleep_request;
  wire [`OOE_WIDTH-1:0] dispatch_valid;

  // Dispatch is held at the port and into the decode buffer from the cycle
  // after a WFI retires until its wake flush. Ops taken while the engine waits
  // for the data cache would issue loads that keep it busy.
  assign s_dispatch_ready = unit_s_dispatch_ready & {`OOE_WIDTH{rst_n & ~sleep_request}};
  assign dispatch_valid = s_dispatch_valid & {`OOE_WIDTH{~sleep_request}};
  assign m_redirect_valid = unit_m_redirect_valid & rst_n;
  assign m_branch_valid = unit_m_branch_valid & rst_n;
  assign m_trace_valid = unit_m_trace_valid & {`OOE_WIDTH{rst_n}};
  assign m_axi_arvalid = unit_m_axi_arvalid & rst_n;
  assign m_axi_awvalid = unit_m_axi_awvalid & rst_n;
  assign m_axi_wvalid = unit_m_axi_wvalid & rst_n;
  assign m_axi_rready = unit_m_axi_rready & rst_n;
  assign m_axi_bready = unit_m_axi_bready & rst_n;
  assign sleep = unit_sleep & rst_n;

  // ---------------------------------------------------------------------------
  // CLOCKING
  // ---------------------------------------------------------------------------
  wire        engine_clock_enable;
  wire        gclk;
  wire [16:0] wake_mask;
  wire        bus_error_pending;

  ooe_clock_gate u_engine_clock_gate (
      .clk        (clk),
      .enable     (engine_clock_enable),
      .test_enable(1'b0),
      .gated_clk  (gclk)
  );

  // ---------------------------------------------------------------------------
  // RECOVERY BROADCASTS
  // ---------------------------------------------------------------------------
  wire                                     flush_valid;
  wire                                     kill_valid;
  wire [                `OOE_BRMASK_W-1:0] kill_mask;
  wire [                  `OOE_CKPT_W-1:0] kill_ckpt;
  wire [               `OOE_ROB_IDX_W-1:0] kill_rob;
  wire [                    `OOE_XLEN-1:0] kill_redirect_pc;
  wire [                `OOE_BRMASK_W-1:0] resolve_mask;
  wire                                     branch_fire_pending;

  // ---------------------------------------------------------------------------
  // FRONT TO BACK
  // ---------------------------------------------------------------------------
  wire [                              2:0] rob_alloc_count;
  wire [               `OOE_ROB_IDX_W-1:0] rob_tail;
  wire [               `OOE_ROB_IDX_W-1:0] rob_free_count;
  wire [                   `OOE_WIDTH-1:0] rob_write_valid;
  wire [    `OOE_WIDTH*`OOE_ROB_IDX_W-1:0] rob_write_idx;
  wire [       `OOE_WIDTH*`OOE_ROBE_W-1:0] rob_write_entry;

  wire [                              2:0] lq_alloc_count;
  wire [                              2:0] sq_alloc_count;
  wire [                `OOE_LQ_IDX_W-1:0] lq_tail;
  wire [                `OOE_SQ_IDX_W-1:0] sq_tail;
  wire [                  `OOE_LQ_IDX_W:0] lq_free_count;
  wire [                  `OOE_SQ_IDX_W:0] sq_free_count;
  wire                                     ckpt_take_valid;
  wire [                  `OOE_CKPT_W-1:0] ckpt_take_id;

  wire                                     bru_write_valid;
  wire [                  `OOE_CKPT_W-1:0] bru_write_ckpt;
  wire [                    `OOE_XLEN-1:0] bru_write_npc;

  wire [                   `OOE_WIDTH-1:0] sb_alloc_valid;
  wire [       `OOE_WIDTH*`OOE_PREG_W-1:0] sb_alloc_preg;

  wire [                   `OOE_WIDTH-1:0] iq0_insert_valid;
  wire [                   `OOE_WIDTH-1:0] iq1_insert_valid;
  wire [                   `OOE_WIDTH-1:0] mq_insert_valid;
  wire [        `OOE_WIDTH*`OOE_MOP_W-1:0] insert_mop;
  wire [     `OOE_WIDTH*`OOE_BRMASK_W-1:0] insert_br_mask;
  wire [    `OOE_WIDTH*`OOE_IQ_PORT_W-1:0] insert_port;
  wire [                              5:0] iq0_free_count;
  wire [                              5:0] iq1_free_count;
  wire [                              5:0] iq0_unissued_count;
  wire [                              5:0] iq1_unissued_count;
  wire [                              5:0] mq_free_count;
  wire [          `OOE_WIDTH*NUM_TAGS-1:0] insert_vector;
  wire [                   `OOE_WIDTH-1:0] insert_own_valid;
  wire [             `OOE_WIDTH*TAG_W-1:0] insert_own_tag;
  wire [                   `OOE_WIDTH-1:0] insert_branch;

  // ---------------------------------------------------------------------------
  // SPECULATION TAGS
  // ---------------------------------------------------------------------------
  wire [                   `OOE_WIDTH-1:0] tag_request;
  wire [                `OOE_BRMASK_W-1:0] tag_request_mask;
  wire [                   `OOE_WIDTH-1:0] tag_grant;
  wire [             `OOE_WIDTH*TAG_W-1:0] tag_grant_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by checkers and the testbench counters.
  wire [                          TAG_W:0] tag_free_count;
  wire [                     NUM_TAGS-1:0] tag_owned;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                     NUM_TAGS-1:0] tag_clear;
  wire [                     NUM_TAGS-1:0] tag_misspeculate;
  wire [                     NUM_TAGS-1:0] iq0_verify_request;
  wire [                     NUM_TAGS-1:0] iq1_verify_request;
  wire [                     NUM_TAGS-1:0] mq_verify_request;
  wire [                     NUM_TAGS-1:0] iq0_misspeculate_request;
  wire [                     NUM_TAGS-1:0] iq1_misspeculate_request;
  wire [                     NUM_TAGS-1:0] mq_misspeculate_request;
  wire                                     report_valid;
  wire                                     report_pass;
  wire [                        TAG_W-1:0] report_tag;

  // ---------------------------------------------------------------------------
  // TAG VECTORS IN FLIGHT
  // ---------------------------------------------------------------------------
  wire [        INT_IQ_DEPTH*NUM_TAGS-1:0] iq0_row_vector;
  wire [        INT_IQ_DEPTH*NUM_TAGS-1:0] iq1_row_vector;
  wire [        MEM_IQ_DEPTH*NUM_TAGS-1:0] mq_row_vector;
  wire [      `OOE_NUM_PORTS*NUM_TAGS-1:0] issue_vector;
  wire [      `OOE_NUM_PORTS*NUM_TAGS-1:0] ex_vector;

  // ---------------------------------------------------------------------------
  // COMMIT
  // ---------------------------------------------------------------------------
  wire [                   `OOE_WIDTH-1:0] commit_valid;
  wire [       `OOE_WIDTH*`OOE_AREG_W-1:0] commit_rd;
  wire [                   `OOE_WIDTH-1:0] commit_dst_valid;
  wire [       `OOE_WIDTH*`OOE_PREG_W-1:0] commit_dst_preg;
  wire [       `OOE_WIDTH*`OOE_PREG_W-1:0] commit_stale_preg;
  wire [                              2:0] commit_load_count;
  wire [                              2:0] commit_store_count;
  wire [               `OOE_ROB_IDX_W-1:0] rob_head;
  wire                                     head_exec_enable;

  // ---------------------------------------------------------------------------
  // SCHEDULER
  // ---------------------------------------------------------------------------
  wire [               `OOE_NUM_PREGS-1:0] preg_ready;
  wire [               `OOE_NUM_PORTS-1:0] select_valid;
  wire [   `OOE_NUM_PORTS*`OOE_PREG_W-1:0] select_dst_preg;
  wire [               `OOE_NUM_PORTS-1:0] select_own_valid;
  wire [               `OOE_NUM_PORTS-1:0] issue_valid;
  wire [               `OOE_NUM_PORTS-1:0] issue_issued;
  wire [    `OOE_NUM_PORTS*`OOE_MOP_W-1:0] issue_mop;
  wire [ `OOE_NUM_PORTS*`OOE_BRMASK_W-1:0] issue_br_mask;
  wire [                 INT_IQ_DEPTH-1:0] iq0_select_rows;
  wire [                 INT_IQ_DEPTH-1:0] iq0_remove_rows;
  wire [                 INT_IQ_DEPTH-1:0] iq1_select_rows;
  wire [                 INT_IQ_DEPTH-1:0] iq1_remove_rows;
  wire [                 MEM_IQ_DEPTH-1:0] mq_select_rows;
  wire [                 MEM_IQ_DEPTH-1:0] mq_remove_rows;
  wire                                     div_inhibit;
  wire                                     load_select_inhibit;
  wire [                   `OOE_WIDTH-1:0] iq0_insert_accept;
  wire [                   `OOE_WIDTH-1:0] iq1_insert_accept;
  wire [                   `OOE_WIDTH-1:0] mq_insert_accept;
  wire [      `OOE_WIDTH*INT_IQ_DEPTH-1:0] iq0_insert_rows;
  wire [      `OOE_WIDTH*INT_IQ_DEPTH-1:0] iq1_insert_rows;
  wire [      `OOE_WIDTH*MEM_IQ_DEPTH-1:0] mq_insert_rows;
  wire [                 INT_IQ_DEPTH-1:0] iq0_row_kill;
  wire [                 INT_IQ_DEPTH-1:0] iq1_row_kill;
  wire [                 MEM_IQ_DEPTH-1:0] mq_row_kill;
  wire [                 INT_IQ_DEPTH-1:0] iq0_reissue_rows;
  wire [                 INT_IQ_DEPTH-1:0] iq1_reissue_rows;
  wire [                 MEM_IQ_DEPTH-1:0] mq_reissue_rows;
  wire [                 INT_IQ_DEPTH-1:0] iq0_inhibit_rows;
  wire [                 INT_IQ_DEPTH-1:0] iq1_inhibit_rows;
  wire [                 MEM_IQ_DEPTH-1:0] mq_inhibit_rows;
  wire [                 INT_IQ_DEPTH-1:0] iq0_pending_rows;
  wire [                 INT_IQ_DEPTH-1:0] iq1_pending_rows;
  wire [                 MEM_IQ_DEPTH-1:0] mq_pending_rows;
  wire [               `OOE_NUM_PREGS-1:0] iq0_unavailable_pregs;
  wire [               `OOE_NUM_PREGS-1:0] iq1_unavailable_pregs;
  wire [               `OOE_NUM_PREGS-1:0] mq_unavailable_pregs;
  wire [                `OOE_NUM_CKPT-1:0] branch_verified;
  wire [                `OOE_NUM_CKPT-1:0] branch_reissued;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only IQ0 holds control ops, so the other slices never raise these.
  wire [                `OOE_NUM_CKPT-1:0] iq1_branch_verified;
  wire [                `OOE_NUM_CKPT-1:0] iq1_branch_reissued;
  wire [                `OOE_NUM_CKPT-1:0] mq_branch_verified;
  wire [                `OOE_NUM_CKPT-1:0] mq_branch_reissued;
  // Only the load port carries an own tag.
  wire [                              1:0] iq0_issue_own_valid;
  wire [                      2*TAG_W-1:0] iq0_issue_own_tag;
  wire [                              2:0] iq1_issue_own_valid;
  wire [                      3*TAG_W-1:0] iq1_issue_own_tag;
  wire [                              1:0] mq_issue_own_valid;
  wire [                      2*TAG_W-1:0] mq_issue_own_tag;
  // Only the integer queues' unissued rows steer ALU ops, and the held counts are not read.
  wire [                              5:0] iq0_held_count;
  wire [                              5:0] iq1_held_count;
  wire [                              5:0] mq_held_count;
  wire [                              5:0] mq_unissued_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    `OOE_WIDTH*`OOE_ROB_IDX_W-1:0] head_rob;
  wire [                   `OOE_WIDTH-1:0] iq0_retire_busy;
  wire [                   `OOE_WIDTH-1:0] iq1_retire_busy;
  wire [                   `OOE_WIDTH-1:0] mq_retire_busy;

  // ---------------------------------------------------------------------------
  // OPERANDS AND RESULTS
  // ---------------------------------------------------------------------------
  wire [             `OOE_NUM_RF_READ-1:0] rf_issue_read_en;
  wire [ `OOE_NUM_RF_READ*`OOE_PREG_W-1:0] rf_issue_read_preg;
  wire [            `OOE_NUM_RF_TRACE-1:0] trace_rf_read_en;
  wire [`OOE_NUM_RF_TRACE*`OOE_PREG_W-1:0] trace_rf_read_preg;
  wire [  `OOE_NUM_RF_PORTS*`OOE_XLEN-1:0] rf_read_data;

  wire [               `OOE_NUM_PORTS-1:0] ex_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The load and store ports load their registers on the qualified valid.
  wire [               `OOE_NUM_PORTS-1:0] ex_issued;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    `OOE_NUM_PORTS*`OOE_MOP_W-1:0] ex_mop;
  wire [ `OOE_NUM_PORTS*`OOE_BRMASK_W-1:0] ex_br_mask;
  wire [     `OOE_NUM_PORTS*`OOE_XLEN-1:0] ex_src1;
  wire [     `OOE_NUM_PORTS*`OOE_XLEN-1:0] ex_src2;

  wire [                              3:0] int_wb_valid;
  wire [                              3:0] int_wb_forward;
  wire [                4*`OOE_PREG_W-1:0] int_wb_preg;
  wire [                  4*`OOE_XLEN-1:0] int_wb_data;
  wire                                     load_wb_valid;
  wire                                     load_wb_forward;
  wire [                  `OOE_PREG_W-1:0] load_wb_preg;
  wire [                    `OOE_XLEN-1:0] load_wb_data;
  wire [                  `OOE_NUM_WB-1:0] wb_valid;
  wire [      `OOE_NUM_WB*`OOE_PREG_W-1:0] wb_preg;
  wire [        `OOE_NUM_WB*`OOE_XLEN-1:0] wb_data;

  wire [                              3:0] int_cmpl_valid;
  wire [             4*`OOE_ROB_IDX_W-1:0] int_cmpl_rob;
  wire [                              3:0] int_cmpl_exc;
  wire [               4*`OOE_CAUSE_W-1:0] int_cmpl_cause;
  wire [                  4*`OOE_XLEN-1:0] int_cmpl_tval;
  wire [                              1:0] lsu_cmpl_valid;
  wire [             2*`OOE_ROB_IDX_W-1:0] lsu_cmpl_rob;
  wire [                              1:0] lsu_cmpl_exc;
  wire [               2*`OOE_CAUSE_W-1:0] lsu_cmpl_cause;
  wire [                  2*`OOE_XLEN-1:0] lsu_cmpl_tval;

  wire                                     load_announce_valid;
  wire [                  `OOE_PREG_W-1:0] load_announce_preg;
  wire                                     div_announce_valid;
  wire [                  `OOE_PREG_W-1:0] div_announce_preg;

  wire                                     csr_req_valid;
  wire [              `OOE_CSR_ADDR_W-1:0] csr_req_addr;
  wire [                  `OOE_FUNC_W-1:0] csr_req_func;
  wire [                    `OOE_XLEN-1:0] csr_req_wdata;
  wire [                    `OOE_XLEN-1:0] csr_resp_rdata;
  wire                                     csr_resp_illegal;
  wire [                              7:0] spec_ctl;

  // ---------------------------------------------------------------------------
  // MEMORY SIDE
  // ---------------------------------------------------------------------------
  wire                                     sq_drained;
  wire [      `OOE_WIDTH*`OOE_PADDR_W-1:0] lq_window_addr;
  wire [                 `OOE_WIDTH*2-1:0] lq_window_size;
  wire [      `OOE_WIDTH*`OOE_PADDR_W-1:0] sq_window_addr;
  wire [                 `OOE_WIDTH*2-1:0] sq_window_size;
  wire [         `OOE_WIDTH*`OOE_XLEN-1:0] sq_window_data;
  wire [                   `OOE_WIDTH-1:0] sq_window_write;

  wire                                     dc_load_valid;
  wire [                 `OOE_PADDR_W-1:0] dc_load_addr;
  wire                                     dc_load_no_fill;
  wire                                     dc_load_dc1_hit;
  wire                                     dc_load_resp_valid;
  wire [             `OOE_DC_STATUS_W-1:0] dc_load_resp_status;
  wire [                    `OOE_XLEN-1:0] dc_load_resp_data;
  wire [                              3:0] dc_load_resp_mshr;
  wire                                     dc_store_valid;
  wire                                     dc_store_ready;
  wire [                 `OOE_PADDR_W-1:0] dc_store_addr;
  wire [                    `OOE_XLEN-1:0] dc_store_data;
  wire [                              7:0] dc_store_mask;
  wire                                     dc_fill_valid;
  wire [                              3:0] dc_fill_mshr;
  wire                                     dc_fill_error;
  wire                                     dc_mshr_free;
  wire                                     dc_starve;
  wire                                     dcache_clean_req;
  wire                                     dcache_clean_done;
  wire                                     dcache_busy;
  wire                                     dcache_idle;
  wire                                     write_error_event;
  wire                                     fill_error_event;

  // ---------------------------------------------------------------------------
  // PREDICTOR WIRING
  // ---------------------------------------------------------------------------
  wire [                   `OOE_WIDTH-1:0] lq_alloc_predicted;
  wire [                   `OOE_WIDTH-1:0] lq_alloc_fill_allow;
  wire [  `OOE_WIDTH*`OOE_LAP_ENTRY_W-1:0] lq_alloc_lap_entry;
  wire [                   `OOE_WIDTH-1:0] lq_alloc_lap_valid;
  wire [   `OOE_WIDTH*`OOE_LAP_ADDR_W-1:0] lq_alloc_lap_addr;
  wire [       `OOE_WIDTH*`OOE_PREG_W-1:0] lq_alloc_dst_preg;
  wire [             `OOE_WIDTH*TAG_W-1:0] lq_alloc_own_tag;
  wire [                 `OOE_WIDTH*3-1:0] lq_alloc_func;
  wire [     `OOE_WIDTH*`OOE_SQ_IDX_W-1:0] lq_alloc_sq;
  wire [                   `OOE_WIDTH-1:0] lq_alloc_wait_valid;
  wire [     `OOE_WIDTH*`OOE_SQ_IDX_W-1:0] lq_alloc_wait_sq;
  wire                                     lead_valid;
  wire [  `OOE_PADDR_W-1:`OOE_DC_OFFSET_W] lead_line;
  wire [                              1:0] throttle_level;
  wire                                     load_select_predicted;
  wire [               `OOE_NUM_PORTS-1:0] sb_select_predicted;
  wire                                     load_select_pending;
  wire [               `OOE_NUM_PORTS-1:0] sb_select_own_valid;
  wire                                     lap_train_valid;
  wire [                    `OOE_XLEN-1:0] lap_train_pc;
  wire [              `OOE_LAP_ADDR_W-1:0] lap_train_addr;
  wire [                `OOE_LQ_IDX_W-1:0] lap_train_lq_index;
  wire                                     hit_train_valid;
  wire [                    `OOE_XLEN-1:0] hit_train_pc;
  wire                                     hit_train_hit;
  wire                                     train_speculated;
  wire                                     train_predicted;
  wire                                     addr_train_valid;
  wire [                    `OOE_XLEN-1:0] addr_train_pc;
  wire                                     addr_train_correct;
  wire                                     order_train_valid;
  wire [                    `OOE_XLEN-1:0] order_train_load_pc;
  wire [                    `OOE_XLEN-1:0] order_train_store_pc;
  wire                                     store_exec_valid;
  wire [                `OOE_SQ_IDX_W-1:0] store_exec_sq_index;
  wire [                `OOE_SQ_DEPTH-1:0] kill_sq_mask;
  wire                                     order_flush_valid;
  wire [               `OOE_ROB_IDX_W-1:0] order_flush_rob;

  // replay monitor counts, IQ0 in the low bits
  wire [                              5:0] issue_count;
  reg  [                             17:0] reissue_count;
  wire [                              5:0] iq0_reserve_cap;
  wire [                              5:0] iq1_reserve_cap;
  wire [                              5:0] mq_reserve_cap;

  assign issue_count[1:0] = {1'b0, select_valid[0]} + {1'b0, select_valid[1]};
  assign issue_count[3:2] = {1'b0, select_valid[2]} + {1'b0, select_valid[3]} +
                            {1'b0, select_valid[4]};
  assign issue_count[5:4] = {1'b0, select_valid[5]} + {1'b0, select_valid[6]};

  always @* begin : reissue_count_logic
    integer row;
    reissue_count = 18'd0;
    for (row = 0; row < INT_IQ_DEPTH; row = row + 1) begin
      reissue_count[5:0]  = reissue_count[5:0] + {5'd0, iq0_reissue_rows[row]};
      reissue_count[11:6] = reissue_count[11:6] + {5'd0, iq1_reissue_rows[row]};
    end
    for (row = 0; row < MEM_IQ_DEPTH; row = row + 1) begin
      reissue_count[17:12] = reissue_count[17:12] + {5'd0, mq_reissue_rows[row]};
    end
  end

  // ---------------------------------------------------------------------------
  // FRONT
  // ---------------------------------------------------------------------------
  ooe_front #(
      .ROB_DEPTH   (ROB_DEPTH),
      .INT_IQ_DEPTH(INT_IQ_DEPTH),
      .MEM_IQ_DEPTH(MEM_IQ_DEPTH),
      .NUM_TAGS    (NUM_TAGS)
  ) u_front (
      .clk                 (gclk),
      .rst_n               (rst_n),
      .s_dispatch_valid    (dispatch_valid),
      .s_dispatch_op       (s_dispatch_op),
      .s_dispatch_ready    (unit_s_dispatch_ready),
      .flush_valid         (flush_valid),
      .kill_valid          (kill_valid),
      .kill_mask           (kill_mask),
      .kill_ckpt           (kill_ckpt),
      .resolve_mask        (resolve_mask),
      .tag_request         (tag_request),
      .tag_request_mask    (tag_request_mask),
      .tag_grant           (tag_grant),
      .tag_grant_tag       (tag_grant_tag),
      .tag_clear           (tag_clear),
      .commit_valid        (commit_valid),
      .commit_rd           (commit_rd),
      .commit_dst_valid    (commit_dst_valid),
      .commit_dst_preg     (commit_dst_preg),
      .commit_stale_preg   (commit_stale_preg),
      .rob_alloc_count     (rob_alloc_count),
      .rob_tail            (rob_tail),
      .rob_free_count      (rob_free_count),
      .rob_write_valid     (rob_write_valid),
      .rob_write_idx       (rob_write_idx),
      .rob_write_entry     (rob_write_entry),
      .lq_alloc_count      (lq_alloc_count),
      .sq_alloc_count      (sq_alloc_count),
      .lq_tail             (lq_tail),
      .sq_tail             (sq_tail),
      .lq_free_count       (lq_free_count),
      .sq_free_count       (sq_free_count),
      .ckpt_take_valid     (ckpt_take_valid),
      .ckpt_take_id        (ckpt_take_id),
      .bru_write_valid     (bru_write_valid),
      .bru_write_ckpt      (bru_write_ckpt),
      .bru_write_npc       (bru_write_npc),
      .sb_alloc_valid      (sb_alloc_valid),
      .sb_alloc_preg       (sb_alloc_preg),
      .iq0_insert_valid    (iq0_insert_valid),
      .iq1_insert_valid    (iq1_insert_valid),
      .mq_insert_valid     (mq_insert_valid),
      .insert_mop          (insert_mop),
      .insert_br_mask      (insert_br_mask),
      .insert_port         (insert_port),
      .insert_vector       (insert_vector),
      .insert_own_valid    (insert_own_valid),
      .insert_own_tag      (insert_own_tag),
      .insert_branch       (insert_branch),
      .iq0_free_count      (iq0_free_count),
      .iq1_free_count      (iq1_free_count),
      .iq0_unissued_count  (iq0_unissued_count),
      .iq1_unissued_count  (iq1_unissued_count),
      .mq_free_count       (mq_free_count),
      .spec_ctl            (spec_ctl),
      .preg_ready          (preg_ready),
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
      .issue_count         (issue_count),
      .reissue_count       (reissue_count),
      .throttle_level      (throttle_level),
      .iq0_reserve_cap     (iq0_reserve_cap),
      .iq1_reserve_cap     (iq1_reserve_cap),
      .mq_reserve_cap      (mq_reserve_cap)
  );

  // ---------------------------------------------------------------------------
  // ISSUE QUEUES
  // ---------------------------------------------------------------------------
  ooe_issue_queue #(
      .DEPTH    (INT_IQ_DEPTH),
      .NUM_PORTS(2),
      .NUM_TAGS (NUM_TAGS)
  ) u_iq0 (
      .clk                (gclk),
      .rst_n              (rst_n),
      .insert_valid       (iq0_insert_valid),
      .insert_mop         (insert_mop),
      .insert_br_mask     (insert_br_mask),
      .insert_port        (insert_port),
      .insert_own_valid   (insert_own_valid),
      .insert_own_tag     (insert_own_tag),
      .free_count         (iq0_free_count),
      .held_count         (iq0_held_count),
      .unissued_count     (iq0_unissued_count),
      .insert_accept      (iq0_insert_accept),
      .insert_row_select  (iq0_insert_rows),
      .preg_ready         (preg_ready),
      .rob_head           (rob_head),
      .head_exec_enable   (head_exec_enable),
      .select_inhibit     (2'b00),
      .reserve_cap        (iq0_reserve_cap),
      .row_pending_tags   (iq0_pending_rows),
      .select_inhibit_rows(iq0_inhibit_rows),
      .row_vector         (iq0_row_vector),
      .select_valid       (select_valid[1:0]),
      .select_dst_preg    (select_dst_preg[2*`OOE_PREG_W-1:0*`OOE_PREG_W]),
      .select_own_valid   (select_own_valid[1:0]),
      .select_rows        (iq0_select_rows),
      .issue_valid        (issue_valid[1:0]),
      .issue_issued       (issue_issued[1:0]),
      .issue_mop          (issue_mop[2*`OOE_MOP_W-1:0*`OOE_MOP_W]),
      .issue_br_mask      (issue_br_mask[2*`OOE_BRMASK_W-1:0*`OOE_BRMASK_W]),
      .issue_own_valid    (iq0_issue_own_valid),
      .issue_own_tag      (iq0_issue_own_tag),
      .issue_vector       (issue_vector[2*NUM_TAGS-1:0*NUM_TAGS]),
      .remove_rows        (iq0_remove_rows),
      .reissue_rows       (iq0_reissue_rows),
      .row_kill           (iq0_row_kill),
      .tag_clear          (tag_clear),
      .tag_misspeculate   (tag_misspeculate),
      .retire_rob         (head_rob),
      .retire_busy        (iq0_retire_busy),
      .flush_valid        (flush_valid),
      .kill_valid         (kill_valid),
      .kill_mask          (kill_mask),
      .resolve_mask       (resolve_mask)
  );

  ooe_issue_queue #(
      .DEPTH    (INT_IQ_DEPTH),
      .NUM_PORTS(3),
      .NUM_TAGS (NUM_TAGS)
  ) u_iq1 (
      .clk                (gclk),
      .rst_n              (rst_n),
      .insert_valid       (iq1_insert_valid),
      .insert_mop         (insert_mop),
      .insert_br_mask     (insert_br_mask),
      .insert_port        (insert_port),
      .insert_own_valid   (insert_own_valid),
      .insert_own_tag     (insert_own_tag),
      .free_count         (iq1_free_count),
      .held_count         (iq1_held_count),
      .unissued_count     (iq1_unissued_count),
      .insert_accept      (iq1_insert_accept),
      .insert_row_select  (iq1_insert_rows),
      .preg_ready         (preg_ready),
      .rob_head           (rob_head),
      .head_exec_enable   (head_exec_enable),
      .select_inhibit     ({div_inhibit, 2'b00}),
      .reserve_cap        (iq1_reserve_cap),
      .row_pending_tags   (iq1_pending_rows),
      .select_inhibit_rows(iq1_inhibit_rows),
      .row_vector         (iq1_row_vector),
      .select_valid       (select_valid[4:2]),
      .select_dst_preg    (select_dst_preg[5*`OOE_PREG_W-1:2*`OOE_PREG_W]),
      .select_own_valid   (select_own_valid[4:2]),
      .select_rows        (iq1_select_rows),
      .issue_valid        (issue_valid[4:2]),
      .issue_issued       (issue_issued[4:2]),
      .issue_mop          (issue_mop[5*`OOE_MOP_W-1:2*`OOE_MOP_W]),
      .issue_br_mask      (issue_br_mask[5*`OOE_BRMASK_W-1:2*`OOE_BRMASK_W]),
      .issue_own_valid    (iq1_issue_own_valid),
      .issue_own_tag      (iq1_issue_own_tag),
      .issue_vector       (issue_vector[5*NUM_TAGS-1:2*NUM_TAGS]),
      .remove_rows        (iq1_remove_rows),
      .reissue_rows       (iq1_reissue_rows),
      .row_kill           (iq1_row_kill),
      .tag_clear          (tag_clear),
      .tag_misspeculate   (tag_misspeculate),
      .retire_rob         (head_rob),
      .retire_busy        (iq1_retire_busy),
      .flush_valid        (flush_valid),
      .kill_valid         (kill_valid),
      .kill_mask          (kill_mask),
      .resolve_mask       (resolve_mask)
  );

  ooe_issue_queue #(
      .DEPTH    (MEM_IQ_DEPTH),
      .NUM_PORTS(2),
      .NUM_TAGS (NUM_TAGS)
  ) u_mq (
      .clk                (gclk),
      .rst_n              (rst_n),
      .insert_valid       (mq_insert_valid),
      .insert_mop         (insert_mop),
      .insert_br_mask     (insert_br_mask),
      .insert_port        (insert_port),
      .insert_own_valid   (insert_own_valid),
      .insert_own_tag     (insert_own_tag),
      .free_count         (mq_free_count),
      .held_count         (mq_held_count),
      .unissued_count     (mq_unissued_count),
      .insert_accept      (mq_insert_accept),
      .insert_row_select  (mq_insert_rows),
      .preg_ready         (preg_ready),
      .rob_head           (rob_head),
      .head_exec_enable   (head_exec_enable),
      .select_inhibit     ({1'b0, load_select_inhibit}),
      .reserve_cap        (mq_reserve_cap),
      .row_pending_tags   (mq_pending_rows),
      .select_inhibit_rows(mq_inhibit_rows),
      .row_vector         (mq_row_vector),
      .select_valid       (select_valid[6:5]),
      .select_dst_preg    (select_dst_preg[7*`OOE_PREG_W-1:5*`OOE_PREG_W]),
      .select_own_valid   (select_own_valid[6:5]),
      .select_rows        (mq_select_rows),
      .issue_valid        (issue_valid[6:5]),
      .issue_issued       (issue_issued[6:5]),
      .issue_mop          (issue_mop[7*`OOE_MOP_W-1:5*`OOE_MOP_W]),
      .issue_br_mask      (issue_br_mask[7*`OOE_BRMASK_W-1:5*`OOE_BRMASK_W]),
      .issue_own_valid    (mq_issue_own_valid),
      .issue_own_tag      (mq_issue_own_tag),
      .issue_vector       (issue_vector[7*NUM_TAGS-1:5*NUM_TAGS]),
      .remove_rows        (mq_remove_rows),
      .reissue_rows       (mq_reissue_rows),
      .row_kill           (mq_row_kill),
      .tag_clear          (tag_clear),
      .tag_misspeculate   (tag_misspeculate),
      .retire_rob         (head_rob),
      .retire_busy        (mq_retire_busy),
      .flush_valid        (flush_valid),
      .kill_valid         (kill_valid),
      .kill_mask          (kill_mask),
      .resolve_mask       (resolve_mask)
  );

  // ---------------------------------------------------------------------------
  // PREDICTOR WIRING
  // ---------------------------------------------------------------------------
  // Memory-queue rows that hold a predicted load, for the scoreboard's counter start
  reg     [MEM_IQ_DEPTH-1:0] mq_predicted_rows_reg;
  reg     [MEM_IQ_DEPTH-1:0] mq_predicted_rows_next;
  integer                    predicted_slot;

  always @* begin
    mq_predicted_rows_next = mq_predicted_rows_reg;
    for (predicted_slot = 0; predicted_slot < `OOE_WIDTH; predicted_slot = predicted_slot + 1) begin
      if (insert_mop[predicted_slot*`OOE_MOP_W+`OOE_MOP_PREDICTED]) begin
        mq_predicted_rows_next = mq_predicted_rows_next |
            mq_insert_rows[predicted_slot*MEM_IQ_DEPTH+:MEM_IQ_DEPTH];
      end else begin
        mq_predicted_rows_next = mq_predicted_rows_next &
            ~mq_insert_rows[predicted_slot*MEM_IQ_DEPTH+:MEM_IQ_DEPTH];
      end
    end
  end

  always @(posedge gclk) begin
    if (!rst_n) mq_predicted_rows_reg <= {MEM_IQ_DEPTH{1'b0}};
    else mq_predicted_rows_reg <= mq_predicted_rows_next;
  end

  // A predicted load whose vector still holds a tag at its select starts no
  // counter. Its consumers carry only its own tag, so a base tag that fails
  // after they woke would kill its write with nothing to reissue them.
  reg     [MEM_IQ_DEPTH-1:0] mq_vector_live;
  integer                    vector_row;

  always @* begin
    for (vector_row = 0; vector_row < MEM_IQ_DEPTH; vector_row = vector_row + 1) begin
      mq_vector_live[vector_row] = |(mq_row_vector[vector_row*NUM_TAGS+:NUM_TAGS] & ~tag_clear);
    end
  end

  assign load_select_predicted = (mq_select_rows & mq_predicted_rows_reg) != {MEM_IQ_DEPTH{1'b0}};
  assign load_select_pending = (mq_select_rows & mq_predicted_rows_reg & mq_vector_live) !=
      {MEM_IQ_DEPTH{1'b0}};
  assign sb_select_predicted = {{(`OOE_NUM_PORTS - 1) {1'b0}}, load_select_predicted} << `OOE_PORT_LOAD;
  assign sb_select_own_valid = select_own_valid &
      ~({{(`OOE_NUM_PORTS - 1) {1'b0}}, load_select_pending} << `OOE_PORT_LOAD);

  // ---------------------------------------------------------------------------
  // VERIFICATION ISSUE QUEUE AND TAG POOL
  // ---------------------------------------------------------------------------
  wire [                   `OOE_WIDTH-1:0] insert_dst_valid;
  wire [       `OOE_WIDTH*`OOE_PREG_W-1:0] insert_dst_preg;
  wire [       `OOE_WIDTH*`OOE_CKPT_W-1:0] insert_checkpoint;

  // reorder-buffer index of each port's issue, to clear its done bit
  wire [`OOE_NUM_PORTS*`OOE_ROB_IDX_W-1:0] issue_rob;

  genvar port_index;
  generate
    for (
        port_index = 0; port_index < `OOE_NUM_PORTS; port_index = port_index + 1
    ) begin : g_issue_rob
      assign issue_rob[port_index*`OOE_ROB_IDX_W+:`OOE_ROB_IDX_W] =
          issue_mop[port_index*`OOE_MOP_W+`OOE_MOP_ROB_LSB+:`OOE_ROB_IDX_W];
    end
  endgenerate

  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < `OOE_WIDTH; slot_index = slot_index + 1) begin : g_viq_slot
      assign insert_dst_valid[slot_index] = insert_mop[slot_index*`OOE_MOP_W+`OOE_MOP_DST_VALID];
      assign insert_dst_preg[slot_index*`OOE_PREG_W+:`OOE_PREG_W] =
          insert_mop[slot_index*`OOE_MOP_W+`OOE_MOP_DST_LSB+:`OOE_PREG_W];
      assign insert_checkpoint[slot_index*`OOE_CKPT_W+:`OOE_CKPT_W] =
          insert_mop[slot_index*`OOE_MOP_W+`OOE_MOP_CKPT_LSB+:`OOE_CKPT_W];
    end
  endgenerate

  ooe_viq #(
      .DEPTH   (INT_IQ_DEPTH),
      .NUM_TAGS(NUM_TAGS)
  ) u_iq0_viq (
      .clk                 (gclk),
      .rst_n               (rst_n),
      .insert_valid        (iq0_insert_accept),
      .insert_rows         (iq0_insert_rows),
      .insert_vector       (insert_vector),
      .insert_own_valid    (insert_own_valid),
      .insert_own_tag      (insert_own_tag),
      .insert_dst_valid    (insert_dst_valid),
      .insert_dst_preg     (insert_dst_preg),
      .insert_branch       (insert_branch),
      .insert_checkpoint   (insert_checkpoint),
      .select_rows         (iq0_select_rows),
      .row_kill            (iq0_row_kill),
      .tag_clear           (tag_clear),
      .tag_misspeculate    (tag_misspeculate),
      .report_valid        (1'b0),
      .report_pass         (1'b0),
      .report_tag          ({TAG_W{1'b0}}),
      .remove_rows         (iq0_remove_rows),
      .reissue_rows        (iq0_reissue_rows),
      .select_inhibit_rows (iq0_inhibit_rows),
      .pending_rows        (iq0_pending_rows),
      .unavailable_pregs   (iq0_unavailable_pregs),
      .verify_request      (iq0_verify_request),
      .misspeculate_request(iq0_misspeculate_request),
      .branch_verified     (branch_verified),
      .branch_reissued     (branch_reissued),
      .row_vector          (iq0_row_vector)
  );

  ooe_viq #(
      .DEPTH   (INT_IQ_DEPTH),
      .NUM_TAGS(NUM_TAGS)
  ) u_iq1_viq (
      .clk                 (gclk),
      .rst_n               (rst_n),
      .insert_valid        (iq1_insert_accept),
      .insert_rows         (iq1_insert_rows),
      .insert_vector       (insert_vector),
      .insert_own_valid    (insert_own_valid),
      .insert_own_tag      (insert_own_tag),
      .insert_dst_valid    (insert_dst_valid),
      .insert_dst_preg     (insert_dst_preg),
      .insert_branch       (insert_branch),
      .insert_checkpoint   (insert_checkpoint),
      .select_rows         (iq1_select_rows),
      .row_kill            (iq1_row_kill),
      .tag_clear           (tag_clear),
      .tag_misspeculate    (tag_misspeculate),
      .report_valid        (1'b0),
      .report_pass         (1'b0),
      .report_tag          ({TAG_W{1'b0}}),
      .remove_rows         (iq1_remove_rows),
      .reissue_rows        (iq1_reissue_rows),
      .select_inhibit_rows (iq1_inhibit_rows),
      .pending_rows        (iq1_pending_rows),
      .unavailable_pregs   (iq1_unavailable_pregs),
      .verify_request      (iq1_verify_request),
      .misspeculate_request(iq1_misspeculate_request),
      .branch_verified     (iq1_branch_verified),
      .branch_reissued     (iq1_branch_reissued),
      .row_vector          (iq1_row_vector)
  );

  ooe_viq #(
      .DEPTH   (MEM_IQ_DEPTH),
      .NUM_TAGS(NUM_TAGS)
  ) u_mq_viq (
      .clk                 (gclk),
      .rst_n               (rst_n),
      .insert_valid        (mq_insert_accept),
      .insert_rows         (mq_insert_rows),
      .insert_vector       (insert_vector),
      .insert_own_valid    (insert_own_valid),
      .insert_own_tag      (insert_own_tag),
      .insert_dst_valid    (insert_dst_valid),
      .insert_dst_preg     (insert_dst_preg),
      .insert_branch       (insert_branch),
      .insert_checkpoint   (insert_checkpoint),
      .select_rows         (mq_select_rows),
      .row_kill            (mq_row_kill),
      .tag_clear           (tag_clear),
      .tag_misspeculate    (tag_misspeculate),
      .report_valid        (report_valid),
      .report_pass         (report_pass),
      .report_tag          (report_tag),
      .remove_rows         (mq_remove_rows),
      .reissue_rows        (mq_reissue_rows),
      .select_inhibit_rows (mq_inhibit_rows),
      .pending_rows        (mq_pending_rows),
      .unavailable_pregs   (mq_unavailable_pregs),
      .verify_request      (mq_verify_request),
      .misspeculate_request(mq_misspeculate_request),
      .branch_verified     (mq_branch_verified),
      .branch_reissued     (mq_branch_reissued),
      .row_vector          (mq_row_vector)
  );

  ooe_tag_pool #(
      .NUM_TAGS(NUM_TAGS)
  ) u_tag_pool (
      .clk(gclk),
      .rst_n(rst_n),
      .alloc_request(tag_request),
      .alloc_br_mask({`OOE_WIDTH{tag_request_mask}}),
      .alloc_grant(tag_grant),
      .alloc_tag(tag_grant_tag),
      .free_count(tag_free_count),
      .verify_request(iq0_verify_request | iq1_verify_request | mq_verify_request),
      .misspeculate_request(iq0_misspeculate_request | iq1_misspeculate_request |
                            mq_misspeculate_request),
      .tag_clear(tag_clear),
      .tag_misspeculate(tag_misspeculate),
      .owned(tag_owned),
      .kill_valid(kill_valid),
      .kill_mask(kill_mask),
      .resolve_mask(resolve_mask),
      .flush_valid(flush_valid)
  );

  ooe_scoreboard u_scoreboard (
      .clk                (gclk),
      .rst_n              (rst_n),
      .flush_valid        (flush_valid),
      .alloc_valid        (sb_alloc_valid),
      .alloc_preg         (sb_alloc_preg),
      .select_valid       (select_valid),
      .select_preg        (select_dst_preg),
      .select_own_valid   (sb_select_own_valid),
      .select_predicted   (sb_select_predicted),
      .load_announce_valid(load_announce_valid),
      .load_announce_preg (load_announce_preg),
      .div_announce_valid (div_announce_valid),
      .div_announce_preg  (div_announce_preg),
      .unavailable_pregs  (iq0_unavailable_pregs | iq1_unavailable_pregs | mq_unavailable_pregs),
      .preg_ready         (preg_ready)
  );

  // ---------------------------------------------------------------------------
  // REGISTER FILE AND BYPASS
  // ---------------------------------------------------------------------------
  ooe_regfile u_regfile (
      .clk        (gclk),
      .rst_n      (rst_n),
      .read_en    ({trace_rf_read_en, rf_issue_read_en}),
      .read_preg  ({trace_rf_read_preg, rf_issue_read_preg}),
      .read_data  (rf_read_data),
      .write_valid(wb_valid),
      .write_preg (wb_preg),
      .write_data (wb_data)
  );

  ooe_bypass #(
      .NUM_TAGS(NUM_TAGS)
  ) u_bypass (
      .clk             (gclk),
      .rst_n           (rst_n),
      .issue_valid     (issue_valid),
      .issue_issued    (issue_issued),
      .issue_mop       (issue_mop),
      .issue_br_mask   (issue_br_mask),
      .issue_vector    (issue_vector),
      .rf_read_en      (rf_issue_read_en),
      .rf_read_preg    (rf_issue_read_preg),
      .rf_read_data    (rf_read_data[`OOE_NUM_RF_READ*`OOE_XLEN-1:0]),
      .wb_forward      ({load_wb_forward, int_wb_forward}),
      .wb_preg         (wb_preg),
      .wb_data         (wb_data),
      .flush_valid     (flush_valid),
      .kill_valid      (kill_valid),
      .kill_mask       (kill_mask),
      .resolve_mask    (resolve_mask),
      .tag_clear       (tag_clear),
      .tag_misspeculate(tag_misspeculate),
      .ex_valid        (ex_valid),
      .ex_issued       (ex_issued),
      .ex_mop          (ex_mop),
      .ex_br_mask      (ex_br_mask),
      .ex_vector       (ex_vector),
      .ex_src1         (ex_src1),
      .ex_src2         (ex_src2)
  );

  assign wb_valid = {load_wb_valid, int_wb_valid};
  assign wb_preg  = {load_wb_preg, int_wb_preg};
  assign wb_data  = {load_wb_data, int_wb_data};

  // ---------------------------------------------------------------------------
  // INTEGER CLUSTER
  // ---------------------------------------------------------------------------
  ooe_int_cluster #(
      .NUM_TAGS(NUM_TAGS)
  ) u_int_cluster (
      .clk                (gclk),
      .rst_n              (rst_n),
      .ex_valid           (ex_valid[4:0]),
      .ex_issued          (ex_issued[4:0]),
      .ex_mop             (ex_mop[5*`OOE_MOP_W-1:0]),
      .ex_br_mask         (ex_br_mask[5*`OOE_BRMASK_W-1:0]),
      .ex_src1            (ex_src1[5*`OOE_XLEN-1:0]),
      .ex_src2            (ex_src2[5*`OOE_XLEN-1:0]),
      .ex_vector          (ex_vector[5*NUM_TAGS-1:0]),
      .tag_clear          (tag_clear),
      .tag_misspeculate   (tag_misspeculate),
      .tag_owned          (tag_owned),
      .flush_valid        (flush_valid),
      .kill_valid         (kill_valid),
      .kill_mask          (kill_mask),
      .resolve_mask       (resolve_mask),
      .wb_valid           (int_wb_valid),
      .wb_forward         (int_wb_forward),
      .wb_preg            (int_wb_preg),
      .wb_data            (int_wb_data),
      .cmpl_valid         (int_cmpl_valid),
      .cmpl_rob           (int_cmpl_rob),
      .cmpl_exc           (int_cmpl_exc),
      .cmpl_cause         (int_cmpl_cause),
      .cmpl_tval          (int_cmpl_tval),
      .div_select_valid   (select_valid[4]),
      .div_inhibit        (div_inhibit),
      .div_announce_valid (div_announce_valid),
      .div_announce_preg  (div_announce_preg),
      .csr_req_valid      (csr_req_valid),
      .csr_req_addr       (csr_req_addr),
      .csr_req_func       (csr_req_func),
      .csr_req_wdata      (csr_req_wdata),
      .csr_resp_rdata     (csr_resp_rdata),
      .csr_resp_illegal   (csr_resp_illegal),
      .bru_write_valid    (bru_write_valid),
      .bru_write_ckpt     (bru_write_ckpt),
      .bru_write_npc      (bru_write_npc),
      .branch_verified    (branch_verified),
      .branch_reissued    (branch_reissued),
      .brk_kill_valid     (kill_valid),
      .brk_kill_mask      (kill_mask),
      .brk_kill_ckpt      (kill_ckpt),
      .brk_kill_rob       (kill_rob),
      .brk_redirect_pc    (kill_redirect_pc),
      .brk_resolve_mask   (resolve_mask),
      .branch_fire_pending(branch_fire_pending),
      .m_branch_valid     (unit_m_branch_valid),
      .m_branch_pc        (m_branch_pc),
      .m_branch_taken     (m_branch_taken),
      .m_branch_target    (m_branch_target),
      .m_branch_mispredict(m_branch_mispredict),
      .m_branch_kind      (m_branch_kind)
  );

  // ---------------------------------------------------------------------------
  // LOAD-STORE UNIT AND DATA CACHE
  // ---------------------------------------------------------------------------
  ooe_lsu #(
      .NUM_TAGS(NUM_TAGS)
  ) u_lsu (
      .clk                 (gclk),
      .rst_n               (rst_n),
      .lq_alloc_count      (lq_alloc_count),
      .sq_alloc_count      (sq_alloc_count),
      .ckpt_take_valid     (ckpt_take_valid),
      .ckpt_take_id        (ckpt_take_id),
      .lq_tail             (lq_tail),
      .sq_tail             (sq_tail),
      .lq_free_count       (lq_free_count),
      .sq_free_count       (sq_free_count),
      .lq_alloc_predicted  (lq_alloc_predicted),
      .lq_alloc_fill_allow (lq_alloc_fill_allow),
      .lq_alloc_lap_entry  (lq_alloc_lap_entry),
      .lq_alloc_lap_valid  (lq_alloc_lap_valid),
      .lq_alloc_lap_addr   (lq_alloc_lap_addr),
      .lq_alloc_dst_preg   (lq_alloc_dst_preg),
      .lq_alloc_own_tag    (lq_alloc_own_tag),
      .lq_alloc_func       (lq_alloc_func),
      .lq_alloc_sq         (lq_alloc_sq),
      .lq_alloc_br_mask    (tag_request_mask),
      .lq_alloc_wait_valid (lq_alloc_wait_valid),
      .lq_alloc_wait_sq    (lq_alloc_wait_sq),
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
      .ex_valid            (ex_valid[6:5]),
      .issue_own_valid     (mq_issue_own_valid[0]),
      .issue_own_tag       (mq_issue_own_tag[TAG_W-1:0]),
      .ex_mop              (ex_mop[7*`OOE_MOP_W-1:5*`OOE_MOP_W]),
      .ex_br_mask          (ex_br_mask[7*`OOE_BRMASK_W-1:5*`OOE_BRMASK_W]),
      .ex_src1             (ex_src1[7*`OOE_XLEN-1:5*`OOE_XLEN]),
      .ex_src2             (ex_src2[7*`OOE_XLEN-1:5*`OOE_XLEN]),
      .ex_vector           (ex_vector[7*NUM_TAGS-1:5*NUM_TAGS]),
      .load_select_inhibit (load_select_inhibit),
      .flush_valid         (flush_valid),
      .kill_valid          (kill_valid),
      .kill_mask           (kill_mask),
      .kill_ckpt           (kill_ckpt),
      .resolve_mask        (resolve_mask),
      .wb_valid            (load_wb_valid),
      .wb_forward          (load_wb_forward),
      .wb_preg             (load_wb_preg),
      .wb_data             (load_wb_data),
      .announce_valid      (load_announce_valid),
      .announce_preg       (load_announce_preg),
      .tag_clear           (tag_clear),
      .tag_misspeculate    (tag_misspeculate),
      .report_valid        (report_valid),
      .report_pass         (report_pass),
      .report_tag          (report_tag),
      .cmpl_valid          (lsu_cmpl_valid),
      .cmpl_rob            (lsu_cmpl_rob),
      .cmpl_exc            (lsu_cmpl_exc),
      .cmpl_cause          (lsu_cmpl_cause),
      .cmpl_tval           (lsu_cmpl_tval),
      .commit_load_count   (commit_load_count),
      .commit_store_count  (commit_store_count),
      .sq_drained          (sq_drained),
      .order_flush_valid   (order_flush_valid),
      .order_flush_rob     (order_flush_rob),
      .order_train_valid   (order_train_valid),
      .order_train_load_pc (order_train_load_pc),
      .order_train_store_pc(order_train_store_pc),
      .store_exec_valid    (store_exec_valid),
      .store_exec_sq_index (store_exec_sq_index),
      .kill_sq_mask        (kill_sq_mask),
      .lq_window_addr      (lq_window_addr),
      .lq_window_size      (lq_window_size),
      .sq_window_addr      (sq_window_addr),
      .sq_window_size      (sq_window_size),
      .sq_window_data      (sq_window_data),
      .sq_window_write     (sq_window_write),
      .dc_load_valid       (dc_load_valid),
      .dc_load_addr        (dc_load_addr),
      .dc_load_no_fill     (dc_load_no_fill),
      .dc_load_dc1_hit     (dc_load_dc1_hit),
      .dc_load_resp_valid  (dc_load_resp_valid),
      .dc_load_resp_status (dc_load_resp_status),
      .dc_load_resp_data   (dc_load_resp_data),
      .dc_load_resp_mshr   (dc_load_resp_mshr),
      .dc_store_valid      (dc_store_valid),
      .dc_store_ready      (dc_store_ready),
      .dc_store_addr       (dc_store_addr),
      .dc_store_data       (dc_store_data),
      .dc_store_mask       (dc_store_mask),
      .dc_fill_valid       (dc_fill_valid),
      .dc_fill_mshr        (dc_fill_mshr),
      .dc_fill_error       (dc_fill_error),
      .dc_mshr_free        (dc_mshr_free),
      .dc_starve           (dc_starve)
  );

  ooe_dcache #(
      .NUM_MSHRS(NUM_MSHRS)
  ) u_dcache (
      .clk              (gclk),
      .rst_n            (rst_n),
      .load_valid       (dc_load_valid),
      .load_addr        (dc_load_addr),
      .load_no_fill     (dc_load_no_fill),
      .lead_valid       (lead_valid),
      .lead_line        (lead_line),
      .load_dc1_hit     (dc_load_dc1_hit),
      .load_resp_valid  (dc_load_resp_valid),
      .load_resp_status (dc_load_resp_status),
      .load_resp_data   (dc_load_resp_data),
      .load_resp_mshr   (dc_load_resp_mshr),
      .store_valid      (dc_store_valid),
      .store_ready      (dc_store_ready),
      .store_addr       (dc_store_addr),
      .store_data       (dc_store_data),
      .store_mask       (dc_store_mask),
      .fill_valid       (dc_fill_valid),
      .fill_mshr        (dc_fill_mshr),
      .fill_error       (dc_fill_error),
      .mshr_free        (dc_mshr_free),
      .starve           (dc_starve),
      .clean_req        (dcache_clean_req),
      .clean_done       (dcache_clean_done),
      .busy             (dcache_busy),
      .idle             (dcache_idle),
      .write_error_event(write_error_event),
      .fill_error_event (fill_error_event),
      .m_axi_arvalid    (unit_m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (unit_m_axi_rready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_awvalid    (unit_m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_wvalid     (unit_m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (unit_m_axi_bready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp)
  );

  // ---------------------------------------------------------------------------
  // COUNTER EVENTS
  // ---------------------------------------------------------------------------

  // A load that owns a tag is counted when its memory-queue row is written.
  // Its tag is remembered as predicted so that a passing check can be counted.
  reg     [`OOE_WIDTH-1:0] event_predicted_slots;
  reg     [`OOE_WIDTH-1:0] event_tagged_slots;
  reg     [  NUM_TAGS-1:0] tag_predicted_reg;
  reg     [  NUM_TAGS-1:0] tag_predicted_next;
  integer                  tagged_slot;

  always @(*) begin
    tag_predicted_next = tag_predicted_reg;
    for (tagged_slot = 0; tagged_slot < `OOE_WIDTH; tagged_slot = tagged_slot + 1) begin
      event_tagged_slots[tagged_slot] = mq_insert_valid[tagged_slot] &
          insert_own_valid[tagged_slot];
      event_predicted_slots[tagged_slot] = event_tagged_slots[tagged_slot] &
          insert_mop[tagged_slot*`OOE_MOP_W+`OOE_MOP_PREDICTED];
      if (event_tagged_slots[tagged_slot]) begin
        tag_predicted_next[insert_own_tag[tagged_slot*TAG_W+:TAG_W]] =
            event_predicted_slots[tagged_slot];
      end
    end
  end

  always @(posedge gclk) begin
    if (!rst_n) tag_predicted_reg <= {NUM_TAGS{1'b0}};
    else if (event_tagged_slots != {`OOE_WIDTH{1'b0}}) tag_predicted_reg <= tag_predicted_next;
  end

  wire [1:0] event_predict_pass_count = {
    1'b0, report_valid & report_pass & tag_predicted_reg[report_tag]
  };
  wire event_order_flush = unit_m_redirect_valid & (m_redirect_reason == `OOE_RDR_ORDER);
  wire [1:0] event_throttle_level = throttle_level;

  reg [2:0] event_issue_count;
  reg [7:0] event_reissue_count;
  reg [5:0] event_misspeculate_count;
  reg [2:0] event_hit_spec_count;
  reg [2:0] event_predicted_count;
  integer event_port;
  integer event_row;
  integer event_tag;
  integer event_slot;

  // Issues are counted from the issue registers, which keeps the select rows
  // off this path. A row is bound to one port, so the ports issued in a cycle
  // are the rows selected in the cycle before, and the CSR block does not
  // register this count again.
  always @(*) begin
    event_issue_count = 3'd0;
    for (event_port = 0; event_port < `OOE_NUM_PORTS; event_port = event_port + 1) begin
      event_issue_count = event_issue_count + {2'd0, issue_issued[event_port]};
    end
  end

  always @(*) begin
    event_reissue_count = 8'd0;
    for (event_row = 0; event_row < INT_IQ_DEPTH; event_row = event_row + 1) begin
      event_reissue_count = event_reissue_count + {7'd0, iq0_reissue_rows[event_row]} +
          {7'd0, iq1_reissue_rows[event_row]};
    end
    for (event_row = 0; event_row < MEM_IQ_DEPTH; event_row = event_row + 1) begin
      event_reissue_count = event_reissue_count + {7'd0, mq_reissue_rows[event_row]};
    end
  end

  always @(*) begin
    event_misspeculate_count = 6'd0;
    for (event_tag = 0; event_tag < NUM_TAGS; event_tag = event_tag + 1) begin
      event_misspeculate_count = event_misspeculate_count + {5'd0, tag_misspeculate[event_tag]};
    end
  end

  always @(*) begin
    event_hit_spec_count  = 3'd0;
    event_predicted_count = 3'd0;
    for (event_slot = 0; event_slot < `OOE_WIDTH; event_slot = event_slot + 1) begin
      event_hit_spec_count  = event_hit_spec_count +
          {2'd0, event_tagged_slots[event_slot] & ~event_predicted_slots[event_slot]};
      event_predicted_count = event_predicted_count + {2'd0, event_predicted_slots[event_slot]};
    end
  end

  // nothing retires while the data cache is busy
  wire [31:0] event_rob_free = {{(32 - `OOE_ROB_IDX_W) {1'b0}}, rob_free_count};
  wire                                     event_miss_stall = (commit_valid == {`OOE_WIDTH{1'b0}}) &
      (event_rob_free != ROB_DEPTH) & dcache_busy;

  // ---------------------------------------------------------------------------
  // REORDER BUFFER, RETIRE AND CSRS
  // ---------------------------------------------------------------------------
  ooe_commit #(
      .ROB_DEPTH(ROB_DEPTH)
  ) u_commit (
      .clk(gclk),
      .rst_n(rst_n),
      .rob_alloc_count(rob_alloc_count),
      .rob_tail(rob_tail),
      .rob_free_count(rob_free_count),
      .rob_write_valid(rob_write_valid),
      .rob_write_idx(rob_write_idx),
      .rob_write_entry(rob_write_entry),
      .cmpl_valid({lsu_cmpl_valid, int_cmpl_valid}),
      .cmpl_rob({lsu_cmpl_rob, int_cmpl_rob}),
      .cmpl_exc({lsu_cmpl_exc, int_cmpl_exc}),
      .cmpl_cause({lsu_cmpl_cause, int_cmpl_cause}),
      .cmpl_tval({lsu_cmpl_tval, int_cmpl_tval}),
      .issue_valid(issue_valid),
      .issue_rob(issue_rob),
      .order_flush_valid(order_flush_valid),
      .order_flush_rob(order_flush_rob),
      .kill_valid(kill_valid),
      .kill_rob(kill_rob),
      .kill_redirect_pc(kill_redirect_pc),
      .head_rob(head_rob),
      .head_busy(iq0_retire_busy | iq1_retire_busy | mq_retire_busy),
      .branch_fire_pending(branch_fire_pending),
      .flush_valid(flush_valid),
      .m_redirect_valid(unit_m_redirect_valid),
      .m_redirect_pc(m_redirect_pc),
      .m_redirect_reason(m_redirect_reason),
      .rob_head(rob_head),
      .head_exec_enable(head_exec_enable),
      .commit_valid(commit_valid),
      .commit_rd(commit_rd),
      .commit_dst_valid(commit_dst_valid),
      .commit_dst_preg(commit_dst_preg),
      .commit_stale_preg(commit_stale_preg),
      .commit_load_count(commit_load_count),
      .commit_store_count(commit_store_count),
      .csr_req_valid(csr_req_valid),
      .csr_req_addr(csr_req_addr),
      .csr_req_func(csr_req_func),
      .csr_req_wdata(csr_req_wdata),
      .csr_resp_rdata(csr_resp_rdata),
      .csr_resp_illegal(csr_resp_illegal),
      .spec_ctl(spec_ctl),
      .sq_drained(sq_drained),
      .dcache_idle(dcache_idle),
      .dcache_clean_req(dcache_clean_req),
      .dcache_clean_done(dcache_clean_done),
      .write_error_event(write_error_event),
      .fill_error_event(fill_error_event),
      .event_issue_count(event_issue_count),
      .event_reissue_count(event_reissue_count),
      .event_misspeculate_count(event_misspeculate_count),
      .event_hit_spec_count(event_hit_spec_count),
      .event_predicted_count(event_predicted_count),
      .event_predict_pass_count(event_predict_pass_count),
      .event_order_flush(event_order_flush),
      .event_throttle_level(event_throttle_level),
      .event_miss_stall(event_miss_stall),
      .trace_rf_read_en(trace_rf_read_en),
      .trace_rf_read_preg(trace_rf_read_preg),
      .trace_rf_read_data(rf_read_data[`OOE_NUM_RF_PORTS*`OOE_XLEN-1:`OOE_NUM_RF_READ*`OOE_XLEN]),
      .lq_window_addr(lq_window_addr),
      .lq_window_size(lq_window_size),
      .sq_window_addr(sq_window_addr),
      .sq_window_size(sq_window_size),
      .sq_window_data(sq_window_data),
      .sq_window_write(sq_window_write),
      .irq_external(irq_external),
      .irq_timer(irq_timer),
      .irq_software(irq_software),
      .mtime(mtime),
      .sleep_request(sleep_request),
      .wake_mask(wake_mask),
      .bus_error_pending(bus_error_pending),
      .m_trace_valid(unit_m_trace_valid),
      .m_trace_pc(m_trace_pc),
      .m_trace_insn(m_trace_insn),
      .m_trace_priv(m_trace_priv),
      .m_trace_rd_valid(m_trace_rd_valid),
      .m_trace_rd(m_trace_rd),
      .m_trace_rd_value(m_trace_rd_value),
      .m_trace_mem_valid(m_trace_mem_valid),
      .m_trace_mem_write(m_trace_mem_write),
      .m_trace_mem_addr(m_trace_mem_addr),
      .m_trace_mem_size(m_trace_mem_size),
      .m_trace_mem_wdata(m_trace_mem_wdata),
      .m_trace_trap_valid(m_trace_trap_valid),
      .m_trace_trap_interrupt(m_trace_trap_interrupt),
      .m_trace_trap_cause(m_trace_trap_cause),
      .m_trace_trap_tval(m_trace_trap_tval)
  );

  // ---------------------------------------------------------------------------
  // SLEEP CONTROL
  // ---------------------------------------------------------------------------
  ooe_sleep_ctrl u_sleep_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .sleep_request      (sleep_request),
      .flush_valid        (flush_valid),
      .dcache_idle        (dcache_idle),
      .wake_mask          (wake_mask),
      .irq_external       (irq_external),
      .irq_timer          (irq_timer),
      .irq_software       (irq_software),
      .bus_error_pending  (bus_error_pending),
      .engine_clock_enable(engine_clock_enable),
      .sleep              (unit_sleep)
  );

endmodule
