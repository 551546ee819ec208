// Directed self-checking testbench of the load-store unit.
`include "ooe_defs.vh"

module ooe_lsu_tb;

  localparam NUM_MSHRS = 2;
  localparam MEM_BYTES = 4096;
  localparam ROB_DEPTH = 128;
  localparam logic [63:0] BASE = 64'h0000_0000_8000_0000;
  localparam logic [63:0] FAR = 64'h0000_0100_0000_0000;  // bit 40 set

  typedef enum int {
    K_LD,
    K_ST,
    K_LR,
    K_SC,
    K_AMO,
    K_BR
  } kind_e;

  typedef struct {
    kind_e kind;
    logic [5:0] func;
    bit word;
    logic [63:0] addr;
    logic [31:0] imm;
    logic [63:0] data;
    logic [63:0] stale_data;  // store data of an issue that its misspeculate kills
    bit rd_valid;
    bit wrong;
    int wrong_len;
    bit mispredict;
    int resolve_delay;
    bit flush_before;
    bit exp_exc;
    logic [4:0] exp_cause;
    logic [63:0] exp_result;
    bit exp_write;
    logic [63:0] exp_wdata;
    int gen;
    bit alloc;
    bit issued;
    bit done;
    bit committed;
    bit dead;
    bit announced;
    int rob;
    int lq;
    int sq;
    logic [11:0] mask;
    int preg;
    int alloc_cycle;
    int ckpt;
    int ready_cycle;
    bit shadow;
    // address prediction
    bit predicted;
    bit lap_valid;
    logic [63:0] pred_addr;
    bit lap_trained;  // an issue of this instance has trained the LAP
    logic [63:0] exp_pa;
    int tag;
    logic [15:0] vector;
    int clear_delay;
    int kill_stage;
    int issue_delay;
    int select_cycle;
    int ag_cycle;
    int kill_cycle;
    int announce_count;
    bit wb_seen;
    logic [63:0] last_wb;
    int clear_cycle;
    int pre_announce;
    int access_cycle;
    int fixed_delay;  // issue delay after rename, random when negative
    int wait_on;  // store named by the store-set wait, none when negative
    int first_ag_cycle;
    bit marked;
    bit no_fill;  // the predicted access must not start a line fill
    bit expect_miss;  // the load's own read must miss
    bit shared_pc;  // takes the pc of op pc_owner
    int pc_owner;
    bit dropped;  // a wrong check of the same LAP entry dropped the unsent access
    bit cancelled;  // a select with the load's tag cancelled the unsent access
  } op_t;

  typedef struct {
    bit valid;
    int op;
    int gen;
  } slot_t;

  // ---------------------------------------------------------------------------
  // DUT AND CACHE MODEL
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [2:0] lq_alloc_count, sq_alloc_count;
  logic ckpt_take_valid;
  logic [3:0] ckpt_take_id;
  wire [5:0] lq_tail;
  wire [4:0] sq_tail;
  wire [6:0] lq_free_count;
  wire [5:0] sq_free_count;
  logic [1:0] ex_valid;
  logic [2*`OOE_MOP_W-1:0] ex_mop;
  logic [23:0] ex_br_mask;
  logic [127:0] ex_src1, ex_src2;
  wire load_select_inhibit;
  logic flush_valid, kill_valid;
  logic [11:0] kill_mask, resolve_mask;
  logic [3:0] kill_ckpt;
  wire wb_valid;
  wire wb_forward;
  wire [7:0] wb_preg;
  wire [63:0] wb_data;
  wire announce_valid;
  wire [7:0] announce_preg;
  wire [1:0] cmpl_valid;
  wire [15:0] cmpl_rob;
  wire [1:0] cmpl_exc;
  wire [9:0] cmpl_cause;
  wire [127:0] cmpl_tval;
  logic [2:0] commit_load_count, commit_store_count;
  wire sq_drained;
  wire [4*40-1:0] lq_window_addr, sq_window_addr;
  wire [7:0] lq_window_size, sq_window_size;
  wire [255:0] sq_window_data;
  wire [  3:0] sq_window_write;
  wire dc_load_valid, dc_load_dc1_hit, dc_load_resp_valid;
  wire [39:0] dc_load_addr, dc_store_addr;
  wire [1:0] dc_load_resp_status;
  wire [63:0] dc_load_resp_data, dc_store_data;
  wire [3:0] dc_load_resp_mshr, dc_fill_mshr;
  wire dc_store_valid, dc_store_ready;
  wire [7:0] dc_store_mask;
  wire dc_fill_valid, dc_fill_error, dc_mshr_free, dc_starve;
  logic [3:0] lq_alloc_predicted, lq_alloc_lap_valid, lq_alloc_fill_allow;
  logic [4*`OOE_LAP_ENTRY_W-1:0] lq_alloc_lap_entry;
  wire dc_load_no_fill;
  logic [4*40-1:0] lq_alloc_lap_addr;
  logic [4*8-1:0] lq_alloc_dst_preg;
  logic [4*4-1:0] lq_alloc_own_tag;
  logic [4*3-1:0] lq_alloc_func;
  logic [4*5-1:0] lq_alloc_sq;
  logic [11:0] lq_alloc_br_mask;
  logic issue_own_valid;
  logic [3:0] issue_own_tag;
  logic [31:0] ex_vector;
  logic [15:0] tag_clear, tag_misspeculate;
  wire report_valid, report_pass;
  wire [3:0] report_tag;
  wire lap_train_valid, hit_train_valid, hit_train_hit, addr_train_valid, addr_train_correct;
  wire train_speculated, train_predicted;
  wire [63:0] lap_train_pc, hit_train_pc, addr_train_pc;
  wire [39:0] lap_train_addr;
  wire [5:0] lap_train_lq_index;
  logic [3:0] lq_alloc_wait_valid;
  logic [19:0] lq_alloc_wait_sq;
  wire order_flush_valid, order_train_valid, store_exec_valid;
  wire [7:0] order_flush_rob;
  wire [63:0] order_train_load_pc, order_train_store_pc;
  wire [4:0] store_exec_sq_index;
  wire [31:0] kill_sq_mask;

  ooe_lsu u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .lq_alloc_count     (lq_alloc_count),
      .sq_alloc_count     (sq_alloc_count),
      .ckpt_take_valid    (ckpt_take_valid),
      .ckpt_take_id       (ckpt_take_id),
      .lq_tail            (lq_tail),
      .sq_tail            (sq_tail),
      .lq_free_count      (lq_free_count),
      .sq_free_count      (sq_free_count),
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
      .ex_vector          (ex_vector),
      .tag_misspeculate   (tag_misspeculate),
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
      .lq_alloc_wait_valid(lq_alloc_wait_valid),
      .lq_alloc_wait_sq   (lq_alloc_wait_sq),
      .ex_valid           (ex_valid),
      .issue_own_valid    (issue_own_valid),
      .issue_own_tag      (issue_own_tag),
      .ex_mop             (ex_mop),
      .ex_br_mask         (ex_br_mask),
      .ex_src1            (ex_src1),
      .ex_src2            (ex_src2),
      .load_select_inhibit(load_select_inhibit),
      .flush_valid        (flush_valid),
      .kill_valid         (kill_valid),
      .kill_mask          (kill_mask),
      .kill_ckpt          (kill_ckpt),
      .resolve_mask       (resolve_mask),
      .wb_valid           (wb_valid),
      .wb_forward         (wb_forward),
      .wb_preg            (wb_preg),
      .wb_data            (wb_data),
      .announce_valid     (announce_valid),
      .announce_preg      (announce_preg),
      .tag_clear          (tag_clear),
      .report_valid       (report_valid),
      .report_pass        (report_pass),
      .report_tag         (report_tag),
      .cmpl_valid         (cmpl_valid),
      .cmpl_rob           (cmpl_rob),
      .cmpl_exc           (cmpl_exc),
      .cmpl_cause         (cmpl_cause),
      .cmpl_tval          (cmpl_tval),
      .commit_load_count  (commit_load_count),
      .commit_store_count (commit_store_count),
      .sq_drained         (sq_drained),
      .order_flush_valid  (order_flush_valid),
      .order_flush_rob    (order_flush_rob),
      .order_train_valid  (order_train_valid),
      .order_train_load_pc(order_train_load_pc),
      .order_train_store_pc(order_train_store_pc),
      .store_exec_valid   (store_exec_valid),
      .store_exec_sq_index(store_exec_sq_index),
      .kill_sq_mask       (kill_sq_mask),
      .lq_window_addr     (lq_window_addr),
      .lq_window_size     (lq_window_size),
      .sq_window_addr     (sq_window_addr),
      .sq_window_size     (sq_window_size),
      .sq_window_data     (sq_window_data),
      .sq_window_write    (sq_window_write),
      .dc_load_valid      (dc_load_valid),
      .dc_load_addr       (dc_load_addr),
      .dc_load_no_fill    (dc_load_no_fill),
      .dc_load_dc1_hit    (dc_load_dc1_hit),
      .dc_load_resp_valid (dc_load_resp_valid),
      .dc_load_resp_status(dc_load_resp_status),
      .dc_load_resp_data  (dc_load_resp_data),
      .dc_load_resp_mshr  (dc_load_resp_mshr),
      .dc_store_valid     (dc_store_valid),
      .dc_store_ready     (dc_store_ready),
      .dc_store_addr      (dc_store_addr),
      .dc_store_data      (dc_store_data),
      .dc_store_mask      (dc_store_mask),
      .dc_fill_valid      (dc_fill_valid),
      .dc_fill_mshr       (dc_fill_mshr),
      .dc_fill_error      (dc_fill_error),
      .dc_mshr_free       (dc_mshr_free),
      .dc_starve          (dc_starve)
  );

  ooe_lsu_tb_dcache #(
      .NUM_MSHRS(NUM_MSHRS),
      .MEM_BYTES(MEM_BYTES)
  ) u_cache (
      .clk             (clk),
      .rst_n           (rst_n),
      .load_valid      (dc_load_valid),
      .load_addr       (dc_load_addr),
      .load_no_fill    (dc_load_no_fill),
      .load_dc1_hit    (dc_load_dc1_hit),
      .load_resp_valid (dc_load_resp_valid),
      .load_resp_status(dc_load_resp_status),
      .load_resp_data  (dc_load_resp_data),
      .load_resp_mshr  (dc_load_resp_mshr),
      .store_valid     (dc_store_valid),
      .store_ready     (dc_store_ready),
      .store_addr      (dc_store_addr),
      .store_data      (dc_store_data),
      .store_mask      (dc_store_mask),
      .fill_valid      (dc_fill_valid),
      .fill_mshr       (dc_fill_mshr),
      .fill_error      (dc_fill_error),
      .mshr_free       (dc_mshr_free),
      .starve          (dc_starve)
  );

  // ---------------------------------------------------------------------------
  // TEST STATE
  // ---------------------------------------------------------------------------
  op_t prog[$];
  byte unsigned init_mem[MEM_BYTES];
  byte unsigned ref_mem[MEM_BYTES];
  int errors;
  int passed;
  int failed;
  string test_name;
  int cycle;

  // issue knobs
  int in_order_percent;
  int store_delay_max;
  int load_delay_max;
  int wait_percent;

  // run state
  int rename_ptr;
  int commit_ptr;
  int rob_tail;
  int preg_next;
  bit [11:0] ckpt_busy;
  bit [11:0] ckpt_mispredict;  // held by a branch that will redirect
  int rob_map[ROB_DEPTH];
  int preg_map[`OOE_NUM_PREGS];
  bit preg_busy[`OOE_NUM_PREGS];
  slot_t load_line[2];
  slot_t store_line[2];
  bit flush_pending;
  int flush_restart;
  int last_progress;
  int announce_at[$];
  int announce_preg_at[$];
  bit store_prev_stall;
  logic [39:0] store_prev_addr;
  logic [63:0] store_prev_data;
  logic [7:0] store_prev_mask;
  int last_store;
  int order_marks;
  int order_flushes;

  // ordering case probe, read before the program is dropped
  int probe_store = -1;
  int probe_load = -1;
  int probe_younger = -1;
  int prog_distance;
  bit order_overlap;
  bit order_younger_source;
  bit order_waited;
  int order_marks_seen;
  int order_flushes_seen;
  logic [31:0] kill_sq_expect;
  logic [31:0] kill_sq_expect_prev;
  int trap_store_sq;  // entry of a trapping store, emptied by its flush

  // tag broadcasts scheduled by the tests
  typedef struct {
    int cycle;
    int tag;
    bit misspeculate;
    int op;
  } tag_event_t;
  tag_event_t tag_events[$];
  int ag_op_now;
  int ag_op_prev;
  bit expect_hits;
  int train_lap, train_hit, train_addr, train_repeat, report_count, report_passes;
  int lq_map[48];

  // drop case probe: the first ops of the shared pc and of the other pcs
  int access_probe_b = -1;
  int access_probe_c = -1;

  // per-test expectations on predicted loads
  int expect_delivered;  // 1 every predicted access delivers, 0 none does, -1 either
  int expect_requests;  // data-cache load requests of the test, -1 unchecked
  int expect_no_fill_misses;  // misses that took no MSHR, -1 unchecked

  task automatic fail(input string msg);
    errors++;
    if (errors <= 10) $display("[%0d] %s: ERROR %s", cycle, test_name, msg);
  endtask

  // ---------------------------------------------------------------------------
  // PROGRAM BUILDING
  // ---------------------------------------------------------------------------
  function automatic op_t blank_op(input kind_e kind);
    op_t op;
    op = '{kind: K_LD, default: 0};
    op.kind = kind;
    op.tag = -1;
    op.rd_valid = 1'b1;
    op.imm = 32'($urandom_range(64)) - 32'd32;
    op.fixed_delay = -1;
    op.wait_on = -1;
    return op;
  endfunction

  task automatic push_ld(input logic [5:0] func, input logic [63:0] addr);
    op_t op = blank_op(K_LD);
    op.func = func;
    op.addr = addr;
    prog.push_back(op);
  endtask

  // a load with an address prediction, issued issue_delay cycles after rename
  task automatic push_pred(input logic [5:0] func, input logic [63:0] addr,
                           input logic [63:0] pred_addr, input int tag, input int issue_delay);
    op_t op = blank_op(K_LD);
    op.func = func;
    op.addr = addr;
    op.predicted = 1'b1;
    op.lap_valid = 1'b1;
    op.pred_addr = pred_addr;
    op.tag = tag;
    op.issue_delay = issue_delay;
    prog.push_back(op);
  endtask

  task automatic push_st(input logic [5:0] func, input logic [63:0] addr, input logic [63:0] data);
    op_t op = blank_op(K_ST);
    op.func = func;
    op.addr = addr;
    op.data = data;
    op.rd_valid = 1'b0;
    prog.push_back(op);
  endtask

  task automatic push_atomic(input kind_e kind, input logic [5:0] func, input bit word,
                             input logic [63:0] addr, input logic [63:0] data);
    op_t op = blank_op(kind);
    op.func = func;
    op.word = word;
    op.addr = addr;
    op.data = data;
    op.imm  = 32'd0;
    prog.push_back(op);
  endtask

  task automatic push_br(input bit mispredict, input int delay);
    op_t op = blank_op(K_BR);
    op.mispredict = mispredict;
    op.resolve_delay = delay;
    op.rd_valid = 1'b0;
    prog.push_back(op);
  endtask

  // mark the last count ops as the wrong path of the branch before them
  task automatic mark_wrong(input int count);
    int first = prog.size() - count;
    prog[first-1].wrong_len = count;
    for (int i = first; i < prog.size(); i++) prog[i].wrong = 1'b1;
  endtask

  function automatic logic [63:0] rand64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [63:0] rand_addr(input int size_log2, input int span);
    int offset = $urandom_range(span - 1);
    offset = offset & ~((1 << size_log2) - 1);
    return BASE + 64'(offset);
  endfunction

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL, program order
  // ---------------------------------------------------------------------------
  function automatic int size_of(input op_t op);
    if (op.kind == K_LD || op.kind == K_ST) return int'(op.func[1:0]);
    return op.word ? 2 : 3;
  endfunction

  function automatic logic [63:0] ref_read(input logic [63:0] addr, input int size_log2);
    logic [63:0] value = 0;
    for (int b = 0; b < (1 << size_log2); b++) value[b*8+:8] = ref_mem[int'(addr[11:0])+b];
    return value;
  endfunction

  task automatic ref_write(input logic [63:0] addr, input int size_log2, input logic [63:0] value);
    for (int b = 0; b < (1 << size_log2); b++) ref_mem[int'(addr[11:0])+b] = value[b*8+:8];
  endtask

  function automatic logic [63:0] extend(input logic [63:0] value, input int size_log2,
                                         input bit unsigned_load);
    case (size_log2)
      0: return unsigned_load ? {56'd0, value[7:0]} : {{56{value[7]}}, value[7:0]};
      1: return unsigned_load ? {48'd0, value[15:0]} : {{48{value[15]}}, value[15:0]};
      2: return unsigned_load ? {32'd0, value[31:0]} : {{32{value[31]}}, value[31:0]};
      default: return value;
    endcase
  endfunction

  task automatic run_reference();
    bit resv_valid = 0;
    logic [63:0] resv_addr = 0;
    bit resv_word = 0;
    for (int i = 0; i < MEM_BYTES; i++) ref_mem[i] = init_mem[i];
    for (int i = 0; i < prog.size(); i++) begin
      op_t op = prog[i];
      int  size_log2;
      bit misaligned, far, bad;
      logic [63:0] old_value, new_value, a, b;
      if (op.wrong || op.kind == K_BR) continue;
      if (op.flush_before) resv_valid = 0;
      size_log2 = size_of(op);
      misaligned = (op.addr & ((64'd1 << size_log2) - 1)) != 0;
      far = op.addr[63:40] != 0;
      bad = u_cache.bad_line[op.addr[11:6]];
      op.exp_exc = misaligned || far || (bad && op.kind != K_ST && op.kind != K_SC);
      if (op.kind == K_LD || op.kind == K_LR)
        op.exp_cause = misaligned ? `OOE_EXC_LOAD_MISALIGNED : `OOE_EXC_LOAD_ACCESS;
      else op.exp_cause = misaligned ? `OOE_EXC_STORE_MISALIGNED : `OOE_EXC_STORE_ACCESS;
      if (op.exp_exc) begin
        resv_valid = 0;
        prog[i] = op;
        continue;
      end
      old_value = ref_read(op.addr, size_log2);
      case (op.kind)
        K_LD: begin
          op.exp_result = extend(old_value, size_log2, op.func[2]);
          if (op.predicted) op.exp_pa = extend(ref_read(op.pred_addr, size_log2), size_log2,
                                               op.func[2]);
        end
        K_ST: begin
          ref_write(op.addr, size_log2, op.data);
          op.exp_write = 1;
          op.exp_wdata = extend(op.data, size_log2, 1);
        end
        K_LR: begin
          op.exp_result = extend(old_value, size_log2, 0);
          resv_valid = 1;
          resv_addr = op.addr;
          resv_word = op.word;
        end
        K_SC: begin
          op.exp_write  = resv_valid && resv_addr == op.addr && resv_word == op.word;
          op.exp_result = op.exp_write ? 0 : 1;
          op.exp_wdata  = extend(op.data, size_log2, 1);
          if (op.exp_write) ref_write(op.addr, size_log2, op.data);
          resv_valid = 0;
        end
        K_AMO: begin
          a = extend(old_value, size_log2, 0);
          b = extend(op.data, size_log2, 0);
          op.exp_result = a;
          case (op.func)
            `OOE_AMO_ADD: new_value = a + b;
            `OOE_AMO_SWAP: new_value = b;
            `OOE_AMO_XOR: new_value = a ^ b;
            `OOE_AMO_OR: new_value = a | b;
            `OOE_AMO_AND: new_value = a & b;
            `OOE_AMO_MIN: new_value = $signed(a) < $signed(b) ? a : b;
            `OOE_AMO_MAX: new_value = $signed(a) < $signed(b) ? b : a;
            `OOE_AMO_MINU: new_value = extend(a, size_log2, 1) < extend(b, size_log2, 1) ? a : b;
            default: new_value = extend(a, size_log2, 1) < extend(b, size_log2, 1) ? b : a;
          endcase
          op.exp_write = 1;
          op.exp_wdata = extend(new_value, size_log2, 1);
          ref_write(op.addr, size_log2, new_value);
        end
        default: ;
      endcase
      prog[i] = op;
    end
  endtask

  // ---------------------------------------------------------------------------
  // MICRO-OP ENCODING
  // ---------------------------------------------------------------------------
  function automatic logic [63:0] pc_of(input int index);
    if (prog[index].shared_pc) return 64'h1000 + 64'(prog[index].pc_owner * 4);
    return 64'h1000 + 64'(index * 4);
  endfunction

  function automatic bit same_lap_entry(input int a, input int b);
    logic [63:0] pc_a = pc_of(a);
    logic [63:0] pc_b = pc_of(b);
    return pc_a[11:2] == pc_b[11:2];
  endfunction

  function automatic logic [`OOE_MOP_W-1:0] encode(input int index);
    logic [`OOE_MOP_W-1:0] mop = 0;
    op_t op = prog[index];
    case (op.kind)
      K_LD: mop[`OOE_MOP_OPC_MSB:`OOE_MOP_OPC_LSB] = `OOE_OPC_LOAD;
      K_ST: mop[`OOE_MOP_OPC_MSB:`OOE_MOP_OPC_LSB] = `OOE_OPC_STORE;
      default: mop[`OOE_MOP_OPC_MSB:`OOE_MOP_OPC_LSB] = `OOE_OPC_AMO;
    endcase
    mop[`OOE_MOP_FUNC_MSB:`OOE_MOP_FUNC_LSB] = op.func;
    mop[`OOE_MOP_WORD] = op.word;
    mop[`OOE_MOP_IMM_MSB:`OOE_MOP_IMM_LSB] = op.imm;
    mop[`OOE_MOP_DST_MSB:`OOE_MOP_DST_LSB] = 8'(op.preg);
    mop[`OOE_MOP_DST_VALID] = op.rd_valid;
    mop[`OOE_MOP_ROB_MSB:`OOE_MOP_ROB_LSB] = 8'(op.rob);
    mop[`OOE_MOP_LQ_MSB:`OOE_MOP_LQ_LSB] = 6'(op.lq);
    mop[`OOE_MOP_SQ_MSB:`OOE_MOP_SQ_LSB] = 5'(op.sq);
    mop[`OOE_MOP_HEAD_ONLY] = op.kind == K_LR || op.kind == K_SC || op.kind == K_AMO;
    mop[`OOE_MOP_PC_MSB:`OOE_MOP_PC_LSB] = pc_of(index);
    mop[`OOE_MOP_PREDICTED] = op.predicted;
    return mop;
  endfunction

  // byte ranges of two accesses meet
  function automatic bit overlaps(input int a, input int b);
    longint a_lo = longint'(prog[a].addr);
    longint b_lo = longint'(prog[b].addr);
    return a_lo < b_lo + (1 << size_of(prog[b])) && b_lo < a_lo + (1 << size_of(prog[a]));
  endfunction

  function automatic bit is_load(input kind_e kind);
    return kind == K_LD || kind == K_LR;
  endfunction

  function automatic bit is_store(input kind_e kind);
    return kind == K_ST || kind == K_SC || kind == K_AMO;
  endfunction

  // an older overlapping store had no address when the predicted access of op
  // a reached its address stage
  function automatic bit store_unknown_at_access(input int a);
    for (int j = 0; j < a; j++) begin
      if (is_store(prog[j].kind) && !prog[j].wrong && overlaps(a, j) &&
          (prog[j].ag_cycle == 0 || prog[a].access_cycle == 0 ||
           prog[j].ag_cycle >= prog[a].access_cycle))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // An older overlapping store whose address came after the predicted access of op a
  // and whose ordering check (a cycle after its address stage) marked the delivered
  // data stale before the verifying address stage. That issue then reads the arrays
  // again instead of skipping them.
  function automatic bit stale_at_verify(input int a);
    if (prog[a].access_cycle == 0 || prog[a].pre_announce == 0) return 1'b0;
    for (int j = 0; j < a; j++) begin
      if (is_store(prog[j].kind) && !prog[j].wrong && overlaps(a, j) &&
          prog[j].ag_cycle > prog[a].access_cycle && prog[j].ag_cycle + 2 <= prog[a].ag_cycle)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // some older store overlaps op a
  function automatic bit older_overlapping_store(input int a);
    for (int j = 0; j < a; j++) begin
      if (is_store(prog[j].kind) && !prog[j].wrong && overlaps(a, j)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // RECOVERY BOOKKEEPING
  // ---------------------------------------------------------------------------
  task automatic squash(input int index);
    if (prog[index].alloc && !prog[index].committed) begin
      prog[index].dead = 1'b1;
      if (prog[index].preg != 0) preg_busy[prog[index].preg] = 1'b0;
      if (prog[index].kind == K_BR && !prog[index].done) ckpt_busy[prog[index].ckpt] = 1'b0;
    end
  endtask

  task automatic reopen(input int index);
    if (!prog[index].committed) begin
      prog[index].alloc = 1'b0;
      prog[index].issued = 1'b0;
      prog[index].done = 1'b0;
      prog[index].dead = 1'b0;
      prog[index].announced = 1'b0;
      prog[index].marked = 1'b0;
      prog[index].wb_seen = 1'b0;
      prog[index].ag_cycle = 0;
      prog[index].gen++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // ONE CYCLE
  // ---------------------------------------------------------------------------
  task automatic drive_cycle();
    int loads, stores, taken, slot_op;
    bit kill_now;
    int kill_branch;
    int candidates  [$];
    int choice;

    lq_alloc_count = 0;
    sq_alloc_count = 0;
    ckpt_take_valid = 0;
    ckpt_take_id = 0;
    ex_valid = 0;
    ex_mop = 0;
    ex_br_mask = 0;
    ex_src1 = 0;
    ex_src2 = 0;
    flush_valid = 0;
    kill_valid = 0;
    kill_mask = 0;
    kill_ckpt = 0;
    resolve_mask = 0;
    commit_load_count = 0;
    commit_store_count = 0;
    lq_alloc_predicted = 0;
    lq_alloc_fill_allow = 0;
    lq_alloc_lap_entry = 0;
    lq_alloc_lap_valid = 0;
    lq_alloc_lap_addr = 0;
    lq_alloc_dst_preg = 0;
    lq_alloc_own_tag = 0;
    lq_alloc_func = 0;
    lq_alloc_sq = 0;
    lq_alloc_br_mask = 0;
    issue_own_valid = 0;
    issue_own_tag = 0;
    ex_vector = 0;
    tag_clear = 0;
    tag_misspeculate = 0;
    ag_op_now = -1;

    // Tag broadcasts reach every holder. A misspeculate reissues the issued,
    // unfinished holders as the VIQ would.
    for (int e = 0; e < tag_events.size(); e++) begin
      if (tag_events[e].cycle == cycle) begin
        int t = tag_events[e].tag;
        tag_clear[t] = 1'b1;
        if (tag_events[e].misspeculate) tag_misspeculate[t] = 1'b1;
        for (int i = commit_ptr; i < rename_ptr; i++) begin
          if (!prog[i].alloc || prog[i].dead || !prog[i].vector[t]) continue;
          prog[i].vector[t] = 1'b0;
          if (!tag_events[e].misspeculate) begin
            if (prog[i].vector == 0) prog[i].clear_cycle = cycle;
          end else if (prog[i].issued && (!prog[i].done || is_store(prog[i].kind))) begin
            // A completed store still holds its row until its tags resolve, so it
            // reissues as well.
            prog[i].kill_cycle = cycle;
            prog[i].issued = 1'b0;
            prog[i].done = 1'b0;
            prog[i].gen++;
            prog[i].ready_cycle = cycle + 2;
          end
        end
      end
    end

    // register read of the load selected last cycle
    if (load_line[0].valid && prog[load_line[0].op].gen == load_line[0].gen &&
        prog[load_line[0].op].predicted && !prog[load_line[0].op].dead) begin
      issue_own_valid = 1'b1;
      issue_own_tag   = 4'(prog[load_line[0].op].tag);
    end

    lq_alloc_wait_valid = 0;
    lq_alloc_wait_sq = 0;
    kill_sq_expect_prev = kill_sq_expect;
    kill_sq_expect = 0;

    // flush decided last cycle
    if (flush_pending) begin
      flush_valid   = 1'b1;
      flush_pending = 1'b0;
      for (int i = commit_ptr; i < prog.size(); i++)
      if (prog[i].alloc && !prog[i].committed && !prog[i].dead && is_store(prog[i].kind))
        kill_sq_expect[prog[i].sq] = 1'b1;
      if (trap_store_sq >= 0) kill_sq_expect[trap_store_sq] = 1'b1;
      trap_store_sq = -1;
      for (int i = commit_ptr; i < prog.size(); i++) squash(i);
      for (int i = commit_ptr; i < prog.size(); i++) reopen(i);
      rename_ptr = flush_restart;
      ckpt_busy  = 0;
    end

    // branch resolution, one a cycle
    kill_now = 1'b0;
    kill_branch = -1;
    if (!flush_valid) begin
      for (int i = commit_ptr; i < rename_ptr && kill_branch < 0; i++) begin
        if (prog[i].kind == K_BR && prog[i].alloc && !prog[i].dead && !prog[i].done &&
            cycle >= prog[i].alloc_cycle + prog[i].resolve_delay)
          kill_branch = i;
      end
    end
    if (kill_branch >= 0) begin
      int k = prog[kill_branch].ckpt;
      prog[kill_branch].done = 1'b1;
      if (prog[kill_branch].mispredict) begin
        kill_now   = 1'b1;
        kill_valid = 1'b1;
        kill_mask  = 12'(1 << k);
        kill_ckpt  = 4'(k);
        for (int i = kill_branch + 1; i < rename_ptr; i++) begin
          if (prog[i].alloc && prog[i].mask[k]) begin
            if (is_store(prog[i].kind)) kill_sq_expect[prog[i].sq] = 1'b1;
            squash(i);
            reopen(i);
          end
        end
        rename_ptr = kill_branch + 1 + prog[kill_branch].wrong_len;
        rob_tail   = (prog[kill_branch].rob + 1) % ROB_DEPTH;
      end else begin
        resolve_mask = 12'(1 << k);
        for (int i = 0; i < prog.size(); i++) prog[i].mask[k] = 1'b0;
      end
      ckpt_busy[k] = 1'b0;
    end

    // commit in order
    if (!flush_valid && !flush_pending) begin
      int retired = 0;
      loads  = 0;
      stores = 0;
      while (commit_ptr < prog.size() && retired < 4) begin
        op_t op = prog[commit_ptr];
        if (op.wrong) begin
          commit_ptr++;
          continue;
        end
        if (!op.alloc || op.dead) break;
        if (op.flush_before) begin
          prog[commit_ptr].flush_before = 1'b0;
          flush_pending = 1'b1;
          flush_restart = commit_ptr;
          break;
        end
        if (!op.done) break;
        if (is_store(op.kind) && op.vector != 0) break;
        if (op.marked) begin
          // refetch the marked load and everything younger
          flush_pending = 1'b1;
          flush_restart = commit_ptr;
          order_flushes++;
          break;
        end
        if (op.kind != K_BR && op.exp_exc) begin
          if (is_store(op.kind)) trap_store_sq = op.sq;
          flush_pending = 1'b1;
          flush_restart = commit_ptr + 1;
          prog[commit_ptr].committed = 1'b1;
          if (op.preg != 0) preg_busy[op.preg] = 1'b0;
          commit_ptr++;
          last_progress = cycle;
          break;
        end
        if (is_load(op.kind)) begin
          if (lq_window_addr[loads*40+:40] !== op.addr[39:0] ||
              lq_window_size[loads*2+:2] !== 2'(size_of(
                  op
              )))
            fail($sformatf(
                 "load window slot %0d: %h/%0d, expected %h/%0d",
                 loads,
                 lq_window_addr[loads*40+:40],
                 lq_window_size[loads*2+:2],
                 op.addr[39:0],
                 size_of(
                     op
                 )
                 ));
          loads++;
        end
        if (is_store(op.kind)) begin
          if (sq_window_addr[stores*40+:40] !== op.addr[39:0] ||
              sq_window_size[stores*2+:2] !== 2'(size_of(
                  op
              )) || sq_window_write[stores] !== op.exp_write ||
                  (op.exp_write && sq_window_data[stores*64+:64] !== op.exp_wdata))
            fail($sformatf(
                 "store window slot %0d: %h/%0d/%b/%h, expected %h/%0d/%b/%h",
                 stores,
                 sq_window_addr[stores*40+:40],
                 sq_window_size[stores*2+:2],
                 sq_window_write[stores],
                 sq_window_data[stores*64+:64],
                 op.addr[39:0],
                 size_of(
                     op
                 ),
                 op.exp_write,
                 op.exp_wdata
                 ));
          stores++;
        end
        if (op.preg != 0 && !op.shadow && (!op.wb_seen || op.last_wb !== op.exp_result))
          fail($sformatf(
               "op %0d (%s %h) retires data %h, expected %h", commit_ptr, op.kind.name(),
               op.addr, op.last_wb, op.exp_result));
        prog[commit_ptr].committed = 1'b1;
        if (op.preg != 0) preg_busy[op.preg] = 1'b0;
        commit_ptr++;
        retired++;
        last_progress = cycle;
      end
      commit_load_count  = 3'(loads);
      commit_store_count = 3'(stores);
    end

    // address stage of ops selected two cycles ago
    for (int port = 0; port < 2; port++) begin
      slot_t slot = port == 0 ? load_line[1] : store_line[1];
      if (slot.valid && prog[slot.op].gen == slot.gen && !prog[slot.op].dead && !flush_valid) begin
        op_t op = prog[slot.op];
        logic [63:0] base = op.addr - {{32{op.imm[31]}}, op.imm};
        ex_valid[port] = 1'b1;
        ex_mop[port*`OOE_MOP_W+:`OOE_MOP_W] = encode(slot.op);
        ex_br_mask[port*12+:12] = op.mask;
        ex_src1[port*64+:64] = (op.kind == K_LD || op.kind == K_ST) ? base : op.addr;
        ex_src2[port*64+:64] = (port == 1 && op.kill_stage > 0) ? op.stale_data : op.data;
        prog[slot.op].ag_cycle = cycle;
        if (prog[slot.op].first_ag_cycle == 0) prog[slot.op].first_ag_cycle = cycle;
        if (port == 0) ag_op_now = slot.op;
        ex_vector[port*16+:16] = op.vector;
        for (int t = 0; t < 16; t++) begin
          if (op.vector[t] && op.kill_stage > 0)
            tag_events.push_back('{cycle + op.kill_stage, t, 1'b1, slot.op});
          else if (op.vector[t] && op.clear_delay > 0)
            tag_events.push_back('{cycle + op.clear_delay, t, 1'b0, slot.op});
        end
        prog[slot.op].kill_stage = 0;
      end
    end
    load_line[1] = load_line[0];
    store_line[1] = store_line[0];
    load_line[0].valid = 1'b0;
    store_line[0].valid = 1'b0;

    // select
    for (int port = 0; port < 2; port++) begin
      if (port == 0 && load_select_inhibit) continue;
      candidates.delete();
      for (int i = commit_ptr; i < rename_ptr; i++) begin
        op_t op = prog[i];
        bit head_only = op.kind == K_LR || op.kind == K_SC || op.kind == K_AMO;
        bit on_port = port == 0 ? (op.kind == K_LD || op.kind == K_LR) :
            (op.kind == K_ST || op.kind == K_SC || op.kind == K_AMO);
        if (!on_port || !op.alloc || op.issued || op.dead) continue;
        if (cycle < op.ready_cycle) continue;
        if (head_only && (i != commit_ptr || flush_pending)) continue;
        candidates.push_back(i);
      end
      if (candidates.size() == 0) continue;
      choice = ($urandom_range(99) < in_order_percent) ? 0 : $urandom_range(candidates.size() - 1);
      slot_op = candidates[choice];
      prog[slot_op].issued = 1'b1;
      prog[slot_op].select_cycle = cycle;
      if (port == 0) load_line[0] = '{1'b1, slot_op, prog[slot_op].gen};
      else store_line[0] = '{1'b1, slot_op, prog[slot_op].gen};
    end

    // rename
    if (!flush_valid && !kill_now) begin
      loads  = 0;
      stores = 0;
      taken  = 0;
      lq_alloc_br_mask = ckpt_busy;
      while (rename_ptr < prog.size() && taken < 4) begin
        op_t op = prog[rename_ptr];
        if (is_load(op.kind) && int'(lq_free_count) <= loads) break;
        if (is_store(op.kind) && int'(sq_free_count) <= stores) break;
        if (op.kind == K_BR && ckpt_busy == 12'hfff) break;
        if (rename_ptr - commit_ptr >= 100) break;
        op.alloc = 1'b1;
        op.issued = 1'b0;
        op.done = 1'b0;
        op.dead = 1'b0;
        op.lap_trained = 1'b0;
        op.alloc_cycle = cycle;
        op.rob = rob_tail;
        rob_map[rob_tail] = rename_ptr;
        rob_tail = (rob_tail + 1) % ROB_DEPTH;
        op.lq = (int'(lq_tail) + loads) % 48;
        op.sq = (int'(sq_tail) + stores) % 32;
        op.mask = ckpt_busy;
        op.shadow = op.wrong || ((ckpt_busy & ckpt_mispredict) != 0);
        op.ready_cycle = cycle + 2 + (op.fixed_delay >= 0 ? op.fixed_delay :
            $urandom_range(is_store(op.kind) ? store_delay_max : load_delay_max));
        if (op.issue_delay > 0) op.ready_cycle = cycle + op.issue_delay;
        op.select_cycle = 0;
        op.announce_count = 0;
        op.pre_announce = 0;
        op.access_cycle = 0;
        op.dropped = 1'b0;
        op.cancelled = 1'b0;
        op.clear_cycle = 0;
        op.kill_cycle = 0;
        op.wb_seen = 1'b0;
        if (is_load(op.kind)) lq_map[op.lq] = rename_ptr;
        if (op.kind == K_LD && op.wait_on < 0 && last_store >= 0 && last_store < rename_ptr &&
            prog[last_store].alloc && $urandom_range(99) < wait_percent)
          op.wait_on = last_store;
        if (is_load(op.kind) && op.wait_on >= 0 && prog[op.wait_on].alloc) begin
          lq_alloc_wait_valid[loads] = 1'b1;
          lq_alloc_wait_sq[loads*5+:5] = 5'(prog[op.wait_on].sq);
        end
        op.preg = 0;
        if (op.rd_valid && op.kind != K_ST && op.kind != K_BR) begin
          while (preg_busy[preg_next])
          preg_next = preg_next == `OOE_NUM_PREGS - 1 ? 1 : preg_next + 1;
          op.preg = preg_next;
          preg_map[preg_next] = rename_ptr;
          preg_busy[preg_next] = 1'b1;
          preg_next = preg_next == `OOE_NUM_PREGS - 1 ? 1 : preg_next + 1;
        end
        if (is_load(op.kind)) begin
          logic [63:0] pc = pc_of(rename_ptr);
          lq_alloc_predicted[loads] = op.predicted;
          lq_alloc_fill_allow[loads] = op.predicted && !op.no_fill;
          lq_alloc_lap_entry[loads*`OOE_LAP_ENTRY_W+:`OOE_LAP_ENTRY_W] = pc[11:2];
          lq_alloc_lap_valid[loads] = op.lap_valid;
          lq_alloc_lap_addr[loads*40+:40] = op.pred_addr[39:0];
          lq_alloc_dst_preg[loads*8+:8] = 8'(op.preg);
          lq_alloc_own_tag[loads*4+:4] = 4'(op.tag);
          lq_alloc_func[loads*3+:3] = op.func[2:0];
          lq_alloc_sq[loads*5+:5] = 5'(op.sq);
          loads++;
        end
        if (is_store(op.kind)) stores++;
        if (is_store(op.kind)) last_store = rename_ptr;
        prog[rename_ptr] = op;
        rename_ptr++;
        taken++;
        if (op.kind == K_BR) begin
          for (int k = `OOE_NUM_CKPT - 1; k >= 0; k--)
          if (!ckpt_busy[k]) prog[rename_ptr-1].ckpt = k;
          ckpt_busy[prog[rename_ptr-1].ckpt] = 1'b1;
          ckpt_mispredict[prog[rename_ptr-1].ckpt] = op.mispredict;
          ckpt_take_valid = 1'b1;
          ckpt_take_id = 4'(prog[rename_ptr-1].ckpt);
          break;
        end
      end
      lq_alloc_count = 3'(loads);
      sq_alloc_count = 3'(stores);
    end
  endtask

  function automatic bit in_kill_window(input int i);
    return prog[i].kill_cycle > 0 && cycle >= prog[i].kill_cycle &&
        cycle <= prog[i].kill_cycle + 3;
  endfunction

  function automatic bit trap_of(input int i);
    return prog[i].addr[63:40] != 0 || (prog[i].addr & ((64'd1 << size_of(prog[i])) - 1)) != 0;
  endfunction

  task automatic observe_cycle();
    // announcements
    if (announce_valid) begin
      int i = preg_map[announce_preg];
      if (prog[i].dead || !prog[i].alloc || prog[i].preg != int'(announce_preg))
        fail($sformatf("announcement of preg %0d with no live load", announce_preg));
      if (in_kill_window(i)) fail($sformatf("op %0d announced after its misspeculate", i));
      if (prog[i].predicted && prog[i].select_cycle > 0 && cycle > prog[i].select_cycle &&
          cycle <= prog[i].select_cycle + 2)
        fail($sformatf("predicted access of op %0d announced after its row was selected", i));
      if (prog[i].select_cycle == 0 || cycle <= prog[i].select_cycle) prog[i].pre_announce++;
      else if (prog[i].predicted && (prog[i].pred_addr != prog[i].addr || prog[i].pre_announce == 0) &&
               prog[i].vector != 0 && prog[i].clear_cycle == 0)
        fail($sformatf("real data of op %0d announced before its vector emptied", i));
      else if (prog[i].predicted && prog[i].pred_addr != prog[i].addr && prog[i].clear_cycle > 0 &&
               cycle < prog[i].clear_cycle)
        fail($sformatf("real data of op %0d announced before its vector emptied", i));
      prog[i].announce_count++;
      announce_at.push_back(cycle);
      announce_preg_at.push_back(int'(announce_preg));
    end
    while (announce_at.size() > 0 && announce_at[0] < cycle - 2) begin
      void'(announce_at.pop_front());
      void'(announce_preg_at.pop_front());
    end

    // The bypass sees a result before the result stage's kill. A forwarded
    // result that is not written must belong to a load that this cycle's
    // recovery kills.
    if (wb_valid && !wb_forward) fail($sformatf("load bus write of preg %0d not forwarded", wb_preg));
    if (wb_forward && !wb_valid) begin
      int i = preg_map[wb_preg];
      if (prog[i].alloc && !prog[i].dead && prog[i].kill_cycle != cycle)
        fail($sformatf("load bus forwarded preg %0d of op %0d, which nothing killed", wb_preg, i));
    end

    // result bus
    if (wb_valid) begin
      int i = preg_map[wb_preg];
      bit found = 0;
      foreach (announce_at[j])
      if (announce_at[j] == cycle - 2 && announce_preg_at[j] == int'(wb_preg)) found = 1;
      if (!found) fail($sformatf("load bus write of preg %0d without an announcement", wb_preg));
      if (in_kill_window(i)) fail($sformatf("op %0d written after its misspeculate", i));
      prog[i].wb_seen = 1'b1;
      prog[i].last_wb = wb_data;
      if (prog[i].dead || !prog[i].alloc)
        fail($sformatf("load bus write of dead preg %0d", wb_preg));
      else begin
        // Queue-issued data is checked at commit, because a load that ran
        // ahead of an older store is marked and fetched again. A predicted
        // access ignores older stores whose address is unknown, as every load
        // does, so its data is checked here only when no older overlapping
        // store was still without an address at the access. Stale data is
        // made good by the verifying issue or the ordering check, and the
        // commit check covers it.
        if (prog[i].predicted && !prog[i].shadow &&
            (prog[i].select_cycle == 0 || cycle - 2 <= prog[i].select_cycle) &&
            wb_data !== prog[i].exp_pa && wb_data !== prog[i].exp_result &&
            !store_unknown_at_access(i))
        begin
          int older = -1;
          for (int j = i - 1; j >= commit_ptr && older < 0; j--)
          if (is_store(prog[j].kind) && !prog[j].wrong && overlaps(i, j)) older = j;
          fail($sformatf(
               "predicted access of op %0d (AG %0d): data %h, expected %h; older store %0d AG %0d",
               i, prog[i].access_cycle, wb_data, prog[i].exp_pa, older,
               older >= 0 ? prog[older].ag_cycle : 0));
        end
        // An older overlapping store whose address was known before the load's
        // search is the only source of the load's data, and a load may forward
        // only from a store whose vector is empty.
        for (int j = commit_ptr; j < i; j++) begin
          if (is_store(prog[j].kind) && !prog[j].wrong && prog[j].alloc && !prog[j].dead &&
              prog[j].vector != 0 && overlaps(i, j) && prog[j].ag_cycle > 0 &&
              prog[j].ag_cycle + 2 <= prog[i].ag_cycle)
            fail($sformatf("op %0d delivered while older store %0d holds tags %h", i, j,
                           prog[j].vector));
        end
        if (prog[i].wait_on >= 0) begin
          op_t held = prog[prog[i].wait_on];
          if (held.alloc && !held.dead && !held.committed &&
              (!held.issued || held.ag_cycle == 0 || held.ag_cycle > cycle - 3))
            fail($sformatf("op %0d delivered before the address of the store it waits for", i));
        end
        if ($test$plusargs("debug") && !prog[i].shadow && wb_data !== prog[i].exp_result) begin
          for (int j = 0; j < i + 30 && j < prog.size(); j++)
          if (prog[j].addr[39:3] == prog[i].addr[39:3])
            $display(
                "   op %0d %s wrong %0d dead %0d alloc %0d sq %0d data %h committed %0d gen %0d",
                j,
                prog[j].kind.name(),
                prog[j].wrong,
                prog[j].dead,
                prog[j].alloc,
                prog[j].sq,
                prog[j].data,
                prog[j].committed,
                prog[j].gen
            );
          $display("   load lq %0d sq %0d sqfull %0d; sq head %0d tail %0d", prog[i].lq,
                   prog[i].sq, u_dut.u_load.u_load_queue.sq_full_reg[prog[i].lq],
                   u_dut.u_store_queue.head_reg, u_dut.u_store_queue.tail_reg);
        end
      end
    end

    // completions
    for (int port = 0; port < 2; port++) begin
      if (cmpl_valid[port]) begin
        int i = rob_map[cmpl_rob[port*8+:8]];
        if (port == 0 && in_kill_window(i))
          fail($sformatf("op %0d completed after its misspeculate", i));
        if (prog[i].dead || !prog[i].alloc) fail($sformatf("completion of dead op %0d", i));
        else if (prog[i].done) fail($sformatf("op %0d completed twice", i));
        else begin
          prog[i].done = 1'b1;
          if (!prog[i].shadow) begin
            if (cmpl_exc[port] !== prog[i].exp_exc)
              fail($sformatf(
                   "op %0d (%s %h): exc %b, expected %b",
                   i,
                   prog[i].kind.name(),
                   prog[i].addr,
                   cmpl_exc[port],
                   prog[i].exp_exc
                   ));
            else if (prog[i].exp_exc && (cmpl_cause[port*5+:5] !== prog[i].exp_cause ||
                                         cmpl_tval[port*64+:64] !== prog[i].addr))
              fail($sformatf(
                   "op %0d: cause %0d tval %h, expected %0d %h",
                   i,
                   cmpl_cause[port*5+:5],
                   cmpl_tval[port*64+:64],
                   prog[i].exp_cause,
                   prog[i].addr
                   ));
          end
        end
      end
    end

    // A select cancels every unsent access that holds its tag, also one of another load.
    if (issue_own_valid) begin
      for (int j = commit_ptr; j < rename_ptr; j++)
      if (prog[j].predicted && prog[j].alloc && !prog[j].dead && prog[j].alloc_cycle != cycle &&
          prog[j].tag == int'(issue_own_tag))
        prog[j].cancelled = 1'b1;
    end

    // predicted access is never sent once the row is selected
    if (u_dut.u_load.access_take) begin
      int i = lq_map[u_dut.u_load.access_idx];
      if (!prog[i].predicted) fail($sformatf("predicted access for unpredicted op %0d", i));
      if (prog[i].select_cycle > 0 && cycle > prog[i].select_cycle)
        fail($sformatf("predicted access of op %0d sent after its row was selected", i));
      prog[i].access_cycle = cycle;
      if (!dc_load_valid || dc_load_no_fill !== prog[i].no_fill)
        fail($sformatf("predicted access of op %0d: request %b, no-fill %b, expected %b", i,
                       dc_load_valid, dc_load_no_fill, prog[i].no_fill));
    end else if (dc_load_valid && dc_load_no_fill) begin
      fail("no-fill request from a load that is not a predicted access");
    end

    // check reports, one per verifying issue, pass exactly when the address matches
    if (report_valid) begin
      int i = ag_op_prev;
      if (i < 0 || !prog[i].predicted) fail("check report from a load that owns no tag");
      else begin
        report_count++;
        if (report_pass) report_passes++;
        // On a matching address the check may still fail when an older
        // overlapping store is in the store queue, because the predicted
        // access could not have seen it, and when no predicted access
        // delivered and the load's own read missed.
        if (report_pass ? (prog[i].pred_addr[39:0] != prog[i].addr[39:0]) :
            ((prog[i].pred_addr[39:0] == prog[i].addr[39:0]) && !older_overlapping_store(i) &&
             prog[i].pre_announce > 0))
          fail($sformatf("op %0d: report pass %b, addresses %h and %h", i, report_pass,
                         prog[i].pred_addr, prog[i].addr));
        if (report_tag !== 4'(prog[i].tag))
          fail($sformatf("op %0d: report tag %0d, expected %0d", i, report_tag, prog[i].tag));
        // A wrong check drops the unsent, uncancelled accesses of its own LAP entry.
        if (prog[i].pred_addr[39:0] != prog[i].addr[39:0] || trap_of(i)) begin
          for (int j = commit_ptr; j < rename_ptr; j++) begin
            if (j != i && prog[j].predicted && prog[j].alloc && !prog[j].dead &&
                prog[j].alloc_cycle != cycle && same_lap_entry(i, j) &&
                prog[j].access_cycle == 0 && !prog[j].cancelled && !prog[j].dropped) begin
              prog[j].dropped = 1'b1;
              count_access_dropped++;
            end
          end
        end
      end
    end else if (ag_op_prev >= 0 && prog[ag_op_prev].predicted && prog[ag_op_prev].kill_cycle != cycle &&
                 !flush_valid && !kill_valid)
      fail($sformatf("op %0d: no check report", ag_op_prev));

    // training from the queue-issued load in DC1
    if (ag_op_prev >= 0 && prog[ag_op_prev].kind == K_LD && prog[ag_op_prev].kill_cycle != cycle &&
        (flush_valid || kill_valid)) begin
      if (lap_train_valid && lap_train_pc !== pc_of(ag_op_prev))
        fail($sformatf("op %0d: address training pc %h", ag_op_prev, lap_train_pc));
      if (lap_train_valid && lap_train_lq_index !== 6'(prog[ag_op_prev].lq))
        fail($sformatf("op %0d: address training entry %0d", ag_op_prev, lap_train_lq_index));
      if (lap_train_valid) prog[ag_op_prev].lap_trained = 1'b1;
    end else if (ag_op_prev >= 0 && prog[ag_op_prev].kind == K_LD &&
                 prog[ag_op_prev].kill_cycle != cycle) begin
      int i = ag_op_prev;
      bit skip = prog[i].predicted && prog[i].pred_addr == prog[i].addr && prog[i].pre_announce > 0 &&
          !stale_at_verify(i);
      bit trap = trap_of(i);
      bit useful = prog[i].pred_addr[39:0] == prog[i].addr[39:0] &&
          (!prog[i].predicted || prog[i].pre_announce > 0 || prog[i].dropped);
      if (!lap_train_valid || lap_train_pc !== pc_of(i) || lap_train_addr !== prog[i].addr[39:0])
        fail($sformatf("op %0d: address training %b %h %h", i, lap_train_valid, lap_train_pc,
                       lap_train_addr));
      if (lap_train_valid && lap_train_lq_index !== 6'(prog[i].lq))
        fail($sformatf("op %0d: address training entry %0d, expected %0d", i, lap_train_lq_index,
                       prog[i].lq));
      if (lap_train_valid && prog[i].lap_trained) train_repeat++;
      if (lap_train_valid) prog[i].lap_trained = 1'b1;
      if (hit_train_valid !== !(skip || trap) ||
          (hit_train_valid && hit_train_pc !== pc_of(i)))
        fail($sformatf("op %0d: hit training %b, expected %b", i, hit_train_valid, !(skip || trap)));
      if (hit_train_valid && expect_hits && !hit_train_hit)
        fail($sformatf("op %0d: hit training reports a miss", i));
      if (hit_train_valid && prog[i].expect_miss && hit_train_hit)
        fail($sformatf("op %0d: its own read hits a line that no access may have filled", i));
      if (addr_train_valid !== prog[i].lap_valid ||
          (addr_train_valid && (addr_train_pc !== pc_of(i) || addr_train_correct !== useful)))
        fail($sformatf("op %0d: predictor training %b/%b", i, addr_train_valid,
                       addr_train_correct));
      if ((hit_train_valid || addr_train_valid) && train_predicted !== prog[i].predicted)
        fail($sformatf("op %0d: training marks the load predicted %b", i, train_predicted));
      if (lap_train_valid) train_lap++;
      if (hit_train_valid) train_hit++;
      if (addr_train_valid) train_addr++;
    end else if (lap_train_valid || hit_train_valid || addr_train_valid) begin
      fail("training without a queue-issued load in DC1");
    end
    ag_op_prev = ag_op_now;

    // ordering marks
    if (order_flush_valid) begin
      int i = rob_map[order_flush_rob];
      int j = int'((order_train_store_pc - 64'h1000) >> 2);
      order_marks++;
      if (!order_train_valid) fail("ordering mark without training");
      if (prog[i].dead || !prog[i].alloc || prog[i].kind != K_LD)
        fail($sformatf("ordering mark on op %0d, which is no live load", i));
      else if (order_train_load_pc !== pc_of(i))
        fail($sformatf("ordering training load pc %h for op %0d", order_train_load_pc, i));
      else if (j < 0 || j >= i || !is_store(prog[j].kind) || !overlaps(i, j))
        fail($sformatf("ordering training store pc %h for load op %0d", order_train_store_pc, i));
      else prog[i].marked = 1'b1;
    end else if (order_train_valid) fail("ordering training without a mark");

    // store address events, one a cycle after the store's address stage
    if (store_exec_valid) begin
      bit found = 0;
      for (int i = commit_ptr; i < rename_ptr; i++)
      if (prog[i].alloc && !prog[i].dead && is_store(prog[i].kind) &&
          prog[i].sq == int'(store_exec_sq_index) && prog[i].ag_cycle == cycle - 1)
        found = 1;
      if (!found) fail($sformatf("store event for entry %0d with no store", store_exec_sq_index));
    end

    // entries emptied by the kill or flush of the last cycle
    if (kill_sq_mask !== kill_sq_expect_prev)
      fail($sformatf("kill mask %h, expected %h", kill_sq_mask, kill_sq_expect_prev));

    // store port holds its payload until accepted
    if (store_prev_stall && (!dc_store_valid || dc_store_addr !== store_prev_addr ||
                             dc_store_data !== store_prev_data || dc_store_mask !== store_prev_mask))
      fail("store port payload changed before ready");
    store_prev_stall = dc_store_valid && !dc_store_ready;
    store_prev_addr  = dc_store_addr;
    store_prev_data  = dc_store_data;
    store_prev_mask  = dc_store_mask;
  endtask

  // ---------------------------------------------------------------------------
  // TEST RUNNER
  // ---------------------------------------------------------------------------
  task automatic run_test(input string name);
    int limit;
    int requests_before = u_cache.load_count;
    int no_fill_before = u_cache.no_fill_misses;
    test_name = name;
    errors = 0;
    for (int i = 0; i < MEM_BYTES; i++) u_cache.mem[i] = init_mem[i];
    run_reference();
    rename_ptr = 0;
    commit_ptr = 0;
    ckpt_busy = 0;
    flush_pending = 0;
    last_store = -1;
    trap_store_sq = -1;
    order_marks = 0;
    order_flushes = 0;
    kill_sq_expect = 0;
    kill_sq_expect_prev = 0;
    load_line[0].valid = 0;
    load_line[1].valid = 0;
    store_line[0].valid = 0;
    store_line[1].valid = 0;
    last_progress = cycle;
    limit = 0;
    tag_events.delete();
    ag_op_prev = -1;
    ag_op_now = -1;
    for (int i = 0; i < `OOE_NUM_PREGS; i++) preg_busy[i] = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    cycle += 3;
    while (commit_ptr < prog.size() || flush_pending) begin
      @(negedge clk);
      cycle++;
      drive_cycle();
      #1;
      observe_cycle();
      while (commit_ptr < prog.size() && prog[commit_ptr].wrong) commit_ptr++;
      if (cycle - last_progress > 3000) begin
        fail($sformatf(
             "no commit for 3000 cycles at op %0d (%s)",
             commit_ptr,
             commit_ptr < prog.size() ? prog[commit_ptr].kind.name() : "end"
             ));
        if (commit_ptr < prog.size()) begin
          op_t op = prog[commit_ptr];
          $display("  op alloc %0d issued %0d done %0d lq %0d sq %0d addr %h rob %0d", op.alloc,
                   op.issued, op.done, op.lq, op.sq, op.addr, op.rob);
          $display("  lq state %0d, sq head %0d tail %0d commit %0d",
                   u_dut.u_load.u_load_queue.state_reg[op.lq], u_dut.u_store_queue.head_reg,
                   u_dut.u_store_queue.tail_reg, u_dut.u_store_queue.commit_reg);
        end
        break;
      end
    end

    // drain and compare memory
    u_cache.store_hold = 1'b0;
    u_cache.ready_percent = 100;
    repeat (200) begin
      @(negedge clk);
      cycle++;
      drive_cycle();
      #1;
      observe_cycle();
      if (sq_drained && !dc_store_valid) limit++;
      if (limit > 4) break;
    end
    if (!sq_drained) fail("store queue did not drain");
    if (lq_free_count != 48 || sq_free_count != 32)
      fail($sformatf(
           "queues not empty at the end: lq free %0d, sq free %0d", lq_free_count, sq_free_count));
    for (int i = 0; i < MEM_BYTES; i++) begin
      if (u_cache.mem[i] != ref_mem[i]) begin
        fail($sformatf("memory byte %h is %h, expected %h", i, u_cache.mem[i], ref_mem[i]));
        break;
      end
    end
    for (int i = 0; i < MEM_BYTES; i++) init_mem[i] = ref_mem[i];

    foreach (prog[i]) begin
      if (prog[i].predicted && !prog[i].wrong && expect_delivered >= 0 &&
          !(expect_delivered == 0 && store_unknown_at_access(i)) &&
          (prog[i].pre_announce > 0) != (expect_delivered == 1))
        fail($sformatf("op %0d: %0d predicted-access announcements, expected delivery %0d", i,
                       prog[i].pre_announce, expect_delivered));
    end
    if (expect_requests >= 0 && u_cache.load_count - requests_before != expect_requests)
      fail($sformatf("%0d data-cache load requests, expected %0d",
                     u_cache.load_count - requests_before, expect_requests));
    if (expect_no_fill_misses >= 0 &&
        u_cache.no_fill_misses - no_fill_before != expect_no_fill_misses)
      fail($sformatf("%0d no-fill misses, expected %0d", u_cache.no_fill_misses - no_fill_before,
                     expect_no_fill_misses));
    if (probe_store >= 0) begin
      prog_distance = prog[probe_store].first_ag_cycle - prog[probe_load].first_ag_cycle;
      order_overlap = overlaps(probe_load, probe_store);
      order_younger_source = probe_younger >= 0 &&
          prog[probe_younger].first_ag_cycle <= prog[probe_load].first_ag_cycle;
      order_waited = prog[probe_load].wait_on == probe_store;
      order_marks_seen = order_marks;
      order_flushes_seen = order_flushes;
      probe_store = -1;
    end

    if (access_probe_b >= 0) begin
      for (int k = 0; k < 3; k++) begin
        if (prog[access_probe_b+k].access_cycle != 0 || !prog[access_probe_b+k].dropped)
          fail($sformatf("op %0d of the wrong pc: access sent at %0d, dropped %b",
                         access_probe_b + k, prog[access_probe_b+k].access_cycle,
                         prog[access_probe_b+k].dropped));
        if (prog[access_probe_c+k].pre_announce == 0)
          fail($sformatf("op %0d of another pc: its access delivered nothing",
                         access_probe_c + k));
      end
      access_probe_b = -1;
      access_probe_c = -1;
    end

    if (errors == 0) begin
      passed++;
      $display("PASS %s (%0d ops)", name, prog.size());
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
    prog.delete();
  endtask

  task automatic default_knobs();
    in_order_percent = 60;
    store_delay_max = 0;
    load_delay_max = 0;
    u_cache.retry_percent = 0;
    u_cache.ready_percent = 100;
    u_cache.starve_percent = 0;
    u_cache.fill_delay_min = 4;
    u_cache.fill_delay_max = 12;
    u_cache.store_hold = 1'b0;
    u_cache.all_resident = 1'b1;
    u_cache.clear_lines();
    expect_hits = 1'b0;
    expect_delivered = -1;
    expect_requests = -1;
    expect_no_fill_misses = -1;
    wait_percent = 0;
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic test_widths();
    default_knobs();
    for (int w = 0; w < 8; w++) push_st(`OOE_MEM_D, BASE + 64'(w * 8), rand64());
    for (int w = 0; w < 8; w++) begin
      for (int off = 0; off < 8; off++) push_ld(`OOE_MEM_B, BASE + 64'(w * 8 + off));
      for (int off = 0; off < 8; off++) push_ld(`OOE_MEM_BU, BASE + 64'(w * 8 + off));
      for (int off = 0; off < 8; off += 2) push_ld(`OOE_MEM_H, BASE + 64'(w * 8 + off));
      for (int off = 0; off < 8; off += 2) push_ld(`OOE_MEM_HU, BASE + 64'(w * 8 + off));
      for (int off = 0; off < 8; off += 4) push_ld(`OOE_MEM_W, BASE + 64'(w * 8 + off));
      for (int off = 0; off < 8; off += 4) push_ld(`OOE_MEM_WU, BASE + 64'(w * 8 + off));
      push_ld(`OOE_MEM_D, BASE + 64'(w * 8));
    end
    for (int i = 0; i < 64; i++) begin
      int size_log2 = $urandom_range(3);
      push_st(6'(size_log2), rand_addr(size_log2, 64), rand64());
    end
    for (int i = 0; i < 64; i++) begin
      int size_log2 = $urandom_range(3);
      push_ld(6'(size_log2) | (size_log2 < 3 && $urandom_range(1) ? 6'd4 : 6'd0), rand_addr(
              size_log2, 64));
    end
    run_test("widths_and_signs");
  endtask

  task automatic test_traps();
    default_knobs();
    push_ld(`OOE_MEM_H, BASE + 1);
    push_ld(`OOE_MEM_W, BASE + 2);
    push_ld(`OOE_MEM_D, BASE + 4);
    push_ld(`OOE_MEM_B, BASE + 7);
    push_st(`OOE_MEM_H, BASE + 3, 64'h1111);
    push_st(`OOE_MEM_W, BASE + 6, 64'h2222);
    push_st(`OOE_MEM_D, BASE + 12, 64'h3333);
    push_ld(`OOE_MEM_D, FAR + BASE);
    push_st(`OOE_MEM_B, FAR + BASE + 1, 64'h44);
    push_ld(`OOE_MEM_W, FAR + BASE + 2);  // misaligned wins
    push_st(`OOE_MEM_D, FAR + BASE + 4, 64'h55);  // misaligned wins
    push_ld(`OOE_MEM_BU, 64'hffff_ffff_ffff_fff0);
    push_atomic(K_LR, `OOE_AMO_LR, 1'b1, BASE + 2, 0);
    push_atomic(K_SC, `OOE_AMO_SC, 1'b0, BASE + 4, 1);
    push_atomic(K_AMO, `OOE_AMO_ADD, 1'b1, BASE + 6, 1);
    push_atomic(K_AMO, `OOE_AMO_SWAP, 1'b0, FAR + BASE, 1);
    push_atomic(K_LR, `OOE_AMO_LR, 1'b0, FAR + BASE, 0);
    push_ld(`OOE_MEM_D, BASE + 8);
    push_st(`OOE_MEM_D, BASE + 8, rand64());
    push_ld(`OOE_MEM_D, BASE + 8);
    run_test("misaligned_and_access_traps");
  endtask

  task automatic test_forwarding();
    default_knobs();
    u_cache.ready_percent = 20;
    for (int i = 0; i < 40; i++) begin
      logic [63:0] addr = rand_addr(3, 256);
      push_st(`OOE_MEM_D, addr, rand64());
      push_ld(`OOE_MEM_D, addr);  // full cover
      push_ld(`OOE_MEM_W, addr + 4);  // narrower, inside
      push_st(`OOE_MEM_B, addr + 1, rand64());
      push_ld(`OOE_MEM_H, addr);  // partial: older bytes in another store
      push_ld(`OOE_MEM_BU, addr + 1);
      push_st(`OOE_MEM_W, addr, rand64());
      push_ld(`OOE_MEM_D, addr);  // wider than the youngest store
    end
    run_test("forwarding_full_partial");

    default_knobs();
    u_cache.store_hold = 1'b1;
    load_delay_max = 40;
    for (int i = 0; i < 12; i++) push_st(`OOE_MEM_D, BASE + 64'(512 + i * 8), rand64());
    for (int i = 0; i < 12; i++) push_ld(`OOE_MEM_D, BASE + 64'(512 + i * 8));
    for (int i = 0; i < 12; i++) push_ld(`OOE_MEM_W, BASE + 64'(512 + i * 8 + 4));
    fork
      begin
        repeat (120) @(negedge clk);
        u_cache.store_hold = 1'b0;
      end
    join_none
    run_test("forwarding_from_committed_stores");

    default_knobs();
    u_cache.store_hold = 1'b1;
    for (int i = 0; i < 8; i++) push_st(`OOE_MEM_B, BASE + 64'(640 + i * 8 + 2), rand64());
    for (int i = 0; i < 8; i++) push_ld(`OOE_MEM_D, BASE + 64'(640 + i * 8));
    fork
      begin
        repeat (150) @(negedge clk);
        u_cache.store_hold = 1'b0;
      end
    join_none
    run_test("partial_overlap_waits_for_drain");
  endtask

  task automatic test_store_address_wait();
    default_knobs();
    store_delay_max  = 20;
    in_order_percent = 20;
    for (int i = 0; i < 60; i++) begin
      logic [63:0] addr = rand_addr(3, 128);
      push_st(`OOE_MEM_D, addr, rand64());
      push_ld(`OOE_MEM_D, rand_addr(3, 128));
      push_ld(`OOE_MEM_W, addr);
    end
    run_test("loads_run_ahead_of_late_store_addresses");

    default_knobs();
    store_delay_max  = 20;
    in_order_percent = 20;
    wait_percent     = 70;
    for (int i = 0; i < 60; i++) begin
      logic [63:0] addr = rand_addr(3, 128);
      push_st(`OOE_MEM_D, addr, rand64());
      push_ld(`OOE_MEM_W, addr);
      push_ld(`OOE_MEM_D, rand_addr(3, 128));
    end
    run_test("store_set_waits_random");
  endtask

  // ---------------------------------------------------------------------------
  // ORDERING CHECK
  // ---------------------------------------------------------------------------
  // One store and one younger load, both renamed in one cycle and issued after
  // fixed delays. By the ordering rule the load is marked exactly when its
  // first address stage comes before the store's, it overlaps the store, and
  // it did not take its data from a store younger than this one.
  // The expected address-stage distance (store minus load) is checked too, so
  // that each window is really reached.
  task automatic run_order_case(input string name, input int store_delay, input int load_delay,
                                input logic [5:0] store_func, input int store_offset,
                                input logic [5:0] load_func, input int load_offset,
                                input int younger_store_delay, input bit wait_on_store,
                                input int expect_distance);
    int store_index;
    int load_index;
    int younger_index;
    int distance;
    int expect_marks;
    logic [63:0] word;
    default_knobs();
    in_order_percent = 100;
    word = BASE + 64'(2048 + 8 * $urandom_range(31));
    push_st(store_func, word + 64'(store_offset), rand64());
    store_index = prog.size() - 1;
    prog[store_index].fixed_delay = store_delay;
    younger_index = -1;
    if (younger_store_delay >= 0) begin
      push_st(`OOE_MEM_D, word, rand64());
      younger_index = prog.size() - 1;
      prog[younger_index].fixed_delay = younger_store_delay;
    end
    push_ld(load_func, word + 64'(load_offset));
    load_index = prog.size() - 1;
    prog[load_index].fixed_delay = load_delay;
    if (wait_on_store) prog[load_index].wait_on = store_index;
    probe_store = store_index;
    probe_load = load_index;
    probe_younger = younger_index;
    run_test(name);

    distance = prog_distance;
    expect_marks = (distance > 0 && order_overlap && !order_younger_source && !order_waited) ?
        1 : 0;
    if (distance != expect_distance || order_marks_seen != expect_marks ||
        order_flushes_seen != expect_marks) begin
      $display("FAIL %s: store-load distance %0d (expected %0d), %0d marks and %0d flushes, expected %0d",
               name, distance, expect_distance, order_marks_seen, order_flushes_seen, expect_marks);
      passed--;
      failed++;
    end
  endtask

  task automatic test_ordering();
    // load far ahead: found in the load queue
    run_order_case("order_load_queue_search", 20, 0, `OOE_MEM_D, 0, `OOE_MEM_D, 0, -1, 0, 20);
    // load two cycles ahead: its outcome is in the queue when the check runs
    run_order_case("order_load_two_ahead", 6, 4, `OOE_MEM_D, 0, `OOE_MEM_D, 0, -1, 0, 2);
    // load one cycle ahead: in DC2 during the check
    run_order_case("order_load_one_ahead_dc2", 6, 5, `OOE_MEM_D, 0, `OOE_MEM_D, 0, -1, 0, 1);
    // same cycle and store ahead: the load's own search forwards
    run_order_case("order_same_cycle", 6, 6, `OOE_MEM_D, 0, `OOE_MEM_D, 0, -1, 0, 0);
    run_order_case("order_store_one_ahead", 5, 6, `OOE_MEM_D, 0, `OOE_MEM_D, 0, -1, 0, -1);
    // byte store inside the loaded word, and one beside it
    run_order_case("order_partial_overlap", 20, 0, `OOE_MEM_B, 5, `OOE_MEM_W, 4, -1, 0, 20);
    run_order_case("order_no_overlap", 20, 0, `OOE_MEM_B, 3, `OOE_MEM_W, 4, -1, 0, 20);
    // the load forwards from a store younger than the late one: no violation
    run_order_case("order_forward_from_younger_store", 20, 3, `OOE_MEM_D, 0, `OOE_MEM_D, 0, 0, 0,
                   17);
    // the store-set wait holds the load until the store has its address
    run_order_case("order_store_set_wait", 20, 0, `OOE_MEM_D, 0, `OOE_MEM_D, 0, -1, 1, 20);
  endtask

  task automatic test_merge();
    int writes_before;
    default_knobs();
    u_cache.store_hold = 1'b1;
    for (int i = 0; i < 8; i++) push_st(`OOE_MEM_B, BASE + 64'(1024 + i), 64'(8'h10 + i));
    push_st(`OOE_MEM_H, BASE + 1032, 64'hbeef);
    push_st(`OOE_MEM_H, BASE + 1034, 64'hcafe);
    push_st(`OOE_MEM_W, BASE + 1036, 64'h1234_5678);
    push_st(`OOE_MEM_B, BASE + 1036, 64'h99);
    writes_before = u_cache.store_count;
    fork
      begin
        repeat (80) @(negedge clk);
        u_cache.store_hold = 1'b0;
      end
    join_none
    run_test("store_drain_merging");
    if (u_cache.store_count - writes_before > 4) begin
      $display("FAIL store_drain_merging: %0d cache writes for 12 stores, expected at most 4",
               u_cache.store_count - writes_before);
      passed--;
      failed++;
    end
  endtask

  task automatic test_misses();
    default_knobs();
    u_cache.all_resident = 1'b0;
    u_cache.clear_lines();
    u_cache.retry_percent = 10;
    u_cache.starve_percent = 5;
    u_cache.fill_delay_min = 10;
    u_cache.fill_delay_max = 40;
    in_order_percent = 30;
    for (int i = 0; i < 200; i++) begin
      int size_log2 = $urandom_range(3);
      if ($urandom_range(3) == 0) push_st(6'(size_log2), rand_addr(size_log2, 4096), rand64());
      else push_ld(6'(size_log2), rand_addr(size_log2, 4096));
    end
    run_test("misses_full_retry_starve");
  endtask

  task automatic test_fill_error();
    default_knobs();
    u_cache.all_resident = 1'b0;
    u_cache.clear_lines();
    u_cache.bad_line[40] = 1'b1;
    push_ld(`OOE_MEM_D, BASE + 40 * 64 + 8);
    push_ld(`OOE_MEM_W, BASE + 40 * 64 + 12);
    push_ld(`OOE_MEM_D, BASE + 41 * 64);
    push_atomic(K_AMO, `OOE_AMO_OR, 1'b0, BASE + 40 * 64 + 16, 64'h1);
    push_atomic(K_LR, `OOE_AMO_LR, 1'b0, BASE + 40 * 64 + 24, 0);
    push_ld(`OOE_MEM_D, BASE + 41 * 64 + 8);
    run_test("fill_error_access_fault");
    u_cache.bad_line[40] = 1'b0;
  endtask

  task automatic test_kill();
    default_knobs();
    u_cache.all_resident = 1'b0;
    u_cache.clear_lines();
    u_cache.retry_percent = 5;
    in_order_percent = 40;
    for (int i = 0; i < 30; i++) begin
      push_st(`OOE_MEM_D, rand_addr(3, 512), rand64());
      push_ld(`OOE_MEM_D, rand_addr(3, 512));
      push_br(1'b1, $urandom_range(3, 30));
      for (int j = 0; j < 6; j++) begin
        if (j % 2 == 0) push_st(`OOE_MEM_D, rand_addr(3, 512), rand64());
        else push_ld(`OOE_MEM_D, rand_addr(3, 2048));
      end
      mark_wrong(6);
      push_br(1'b0, $urandom_range(3, 20));
      push_ld(`OOE_MEM_W, rand_addr(2, 512));
    end
    run_test("branch_kill_mid_flight");
  endtask

  task automatic test_flush();
    default_knobs();
    u_cache.all_resident = 1'b0;
    u_cache.clear_lines();
    u_cache.ready_percent = 30;
    in_order_percent = 40;
    for (int i = 0; i < 120; i++) begin
      int size_log2 = $urandom_range(3);
      if ($urandom_range(2) == 0) push_st(6'(size_log2), rand_addr(size_log2, 1024), rand64());
      else push_ld(6'(size_log2), rand_addr(size_log2, 1024));
      if (i % 15 == 14) prog[prog.size()-1].flush_before = 1'b1;
    end
    run_test("flush_mid_flight");
  endtask

  task automatic test_atomics();
    logic [5:0] funcs[9];
    funcs[0] = `OOE_AMO_ADD;
    funcs[1] = `OOE_AMO_SWAP;
    funcs[2] = `OOE_AMO_XOR;
    funcs[3] = `OOE_AMO_OR;
    funcs[4] = `OOE_AMO_AND;
    funcs[5] = `OOE_AMO_MIN;
    funcs[6] = `OOE_AMO_MAX;
    funcs[7] = `OOE_AMO_MINU;
    funcs[8] = `OOE_AMO_MAXU;
    default_knobs();
    u_cache.all_resident = 1'b0;
    u_cache.clear_lines();
    for (int f = 0; f < 9; f++) begin
      for (int word = 0; word < 2; word++) begin
        logic [63:0] addr = rand_addr(word ? 2 : 3, 256);
        push_st(`OOE_MEM_D, addr & ~64'h7, rand64());
        push_atomic(K_AMO, funcs[f], word[0], addr, rand64());
        push_ld(word ? `OOE_MEM_W : `OOE_MEM_D, addr);
      end
    end
    // reservation
    push_atomic(K_LR, `OOE_AMO_LR, 1'b0, BASE + 256, 0);
    push_atomic(K_SC, `OOE_AMO_SC, 1'b0, BASE + 256, rand64());
    push_atomic(K_SC, `OOE_AMO_SC, 1'b0, BASE + 256, rand64());
    push_atomic(K_LR, `OOE_AMO_LR, 1'b1, BASE + 264, 0);
    push_atomic(K_SC, `OOE_AMO_SC, 1'b1, BASE + 268, rand64());
    push_atomic(K_LR, `OOE_AMO_LR, 1'b1, BASE + 264, 0);
    push_st(`OOE_MEM_D, BASE + 264, rand64());
    push_atomic(K_SC, `OOE_AMO_SC, 1'b1, BASE + 264, rand64());
    push_ld(`OOE_MEM_D, BASE + 264);
    push_atomic(K_LR, `OOE_AMO_LR, 1'b0, BASE + 272, 0);
    push_atomic(K_SC, `OOE_AMO_SC, 1'b1, BASE + 272, rand64());
    push_atomic(K_LR, `OOE_AMO_LR, 1'b0, BASE + 280, 0);
    push_ld(`OOE_MEM_D, BASE + 280);
    push_atomic(K_SC, `OOE_AMO_SC, 1'b0, BASE + 280, rand64());
    push_ld(`OOE_MEM_D, BASE + 280);
    push_atomic(K_LR, `OOE_AMO_LR, 1'b0, BASE + 288, 0);
    push_ld(`OOE_MEM_D, BASE + 8);
    prog[prog.size()-1].flush_before = 1'b1;
    push_atomic(K_SC, `OOE_AMO_SC, 1'b0, BASE + 288, rand64());
    push_atomic(K_AMO, `OOE_AMO_ADD, 1'b0, BASE + 296, 64'h5);
    prog[prog.size()-1].rd_valid = 1'b0;
    push_ld(`OOE_MEM_D, BASE + 296);
    run_test("amo_lr_sc");
  endtask

  // The reservation address survives reset, so only the valid bit stops an SC
  // after reset from pairing with an LR made before it.
  task automatic test_reset_reservation();
    default_knobs();
    push_atomic(K_LR, `OOE_AMO_LR, 1'b0, BASE + 320, 0);
    run_test("lr_before_reset");

    default_knobs();
    push_atomic(K_SC, `OOE_AMO_SC, 1'b0, BASE + 320, rand64());
    push_ld(`OOE_MEM_D, BASE + 320);
    run_test("sc_after_reset_fails");
  endtask

  // An LR is captured in the cycle that a younger branch's kill is broadcast,
  // with the sequencer's mask register at a power-on value that holds the
  // branch's checkpoint (checkpoint 0 in a fresh run). The kill must not drop
  // the LR. The branch delays span the capture cycle.
  int count_capture_kill;
  always @(posedge clk) begin
    if (rst_n && u_dut.u_atomic.state_reg == 3'd0 && u_dut.capture_valid && kill_valid)
      count_capture_kill++;
  end

  task automatic test_atomic_capture_kill();
    count_capture_kill = 0;
    for (int delay = 2; delay <= 8; delay++) begin
      default_knobs();
      u_dut.u_atomic.br_mask_reg = 12'($urandom()) | 12'h001;
      push_atomic(K_LR, `OOE_AMO_LR, 1'b1, BASE + 336, 0);
      push_br(1'b1, delay);
      push_ld(`OOE_MEM_D, BASE + 344);
      push_ld(`OOE_MEM_D, BASE + 352);
      mark_wrong(2);
      push_ld(`OOE_MEM_W, BASE + 336);
      run_test($sformatf("atomic_capture_kill_%0d", delay));
    end
    if (count_capture_kill != 0) begin
      passed++;
      $display("PASS atomic_capture_kill_reached (%0d cycles)", count_capture_kill);
    end else begin
      failed++;
      $display("FAIL atomic_capture_kill_reached (no kill in a capture cycle)");
    end
  endtask

  task automatic test_queue_full();
    default_knobs();
    u_cache.ready_percent = 4;
    store_delay_max = 6;
    in_order_percent = 50;
    for (int i = 0; i < 300; i++) begin
      int size_log2 = $urandom_range(3);
      if ($urandom_range(99) < 60) push_st(6'(size_log2), rand_addr(size_log2, 256), rand64());
      else push_ld(6'(size_log2), rand_addr(size_log2, 256));
    end
    run_test("store_queue_full");

    // a load renamed behind a full store queue has all 32 entries older
    default_knobs();
    u_cache.store_hold = 1'b1;
    for (int i = 0; i < 32; i++) push_st(`OOE_MEM_D, BASE + 64'(1536 + i * 8), rand64());
    push_ld(`OOE_MEM_D, BASE + 1536);
    push_ld(`OOE_MEM_W, BASE + 1536 + 31 * 8 + 4);
    push_st(`OOE_MEM_D, BASE + 1536, rand64());
    push_ld(`OOE_MEM_D, BASE + 1536);
    fork
      begin
        repeat (100) @(negedge clk);
        u_cache.store_hold = 1'b0;
      end
    join_none
    run_test("load_behind_full_store_queue");

    default_knobs();
    u_cache.all_resident = 1'b0;
    u_cache.clear_lines();
    u_cache.fill_delay_min = 60;
    u_cache.fill_delay_max = 90;
    for (int i = 0; i < 200; i++) push_ld(`OOE_MEM_D, rand_addr(3, 4096));
    run_test("load_queue_full");
  endtask

  // ADDRESS PREDICTION
  task automatic test_predicted();
    // correct predictions on late bases: one array read per load
    default_knobs();
    expect_hits = 1'b1;
    expect_delivered = 1;
    expect_requests = 16;
    for (int i = 0; i < 16; i++) begin
      logic [63:0] addr = BASE + 64'(2048 + i * 8);
      push_pred(`OOE_MEM_D, addr, addr, i % 8, 60);
    end
    run_test("predicted_access_hit_and_verify");

    // wrong predictions: the check fails and the real data waits for the vector
    default_knobs();
    expect_delivered = 1;
    for (int i = 0; i < 8; i++) begin
      push_pred(`OOE_MEM_W, BASE + 64'(2048 + i * 8 + 4), BASE + 64'(2560 + i * 8), i, 40);
      prog[prog.size()-1].vector = 16'(1 << (8 + i % 8));
      prog[prog.size()-1].clear_delay = 6 + 2 * i;
    end
    run_test("predicted_check_mismatch");

    // right predictions whose access cannot go before the select: the own read waits for the vector
    default_knobs();
    expect_delivered = 0;
    for (int i = 0; i < 8; i++) begin
      logic [63:0] addr = BASE + 64'(2304 + i * 8);
      push_pred(`OOE_MEM_D, addr, addr, i, 0);
      prog[prog.size()-1].vector = 16'(1 << (8 + i % 8));
      prog[prog.size()-1].clear_delay = 4 + i % 4;
    end
    run_test("predicted_own_read_waits_for_vector");

    // a missing predicted access delivers nothing
    default_knobs();
    u_cache.all_resident = 1'b0;
    u_cache.clear_lines();
    expect_delivered = 0;
    for (int i = 0; i < 8; i++) begin
      logic [63:0] addr = BASE + 64'((8 + i) * 64 + 8);
      push_pred(`OOE_MEM_D, addr, addr, i % 8, 40);
    end
    run_test("predicted_access_miss");

    // so does a partial overlap with an older store
    default_knobs();
    u_cache.store_hold = 1'b1;
    expect_delivered = 0;
    for (int i = 0; i < 6; i++) begin
      push_st(`OOE_MEM_B, BASE + 64'(3072 + i * 8 + 1), rand64());
      push_pred(`OOE_MEM_D, BASE + 64'(3072 + i * 8), BASE + 64'(3072 + i * 8), i % 8, 40);
    end
    fork
      begin
        repeat (150) @(negedge clk);
        u_cache.store_hold = 1'b0;
      end
    join_none
    run_test("predicted_access_partial_overlap");

    // and so does an older overlapping store whose address is not known yet
    default_knobs();
    expect_delivered = 0;
    for (int i = 0; i < 6; i++) begin
      logic [63:0] addr = BASE + 64'(3328 + i * 8);
      push_st(`OOE_MEM_D, addr, rand64());
      prog[prog.size()-1].fixed_delay = 30;
      push_pred(`OOE_MEM_D, addr, addr, i % 8, 60);
    end
    run_test("predicted_access_behind_unknown_store_address");

    // the row is selected in the cycle its access enters the address stage
    default_knobs();
    expect_delivered = 0;
    for (int i = 0; i < 8; i++) begin
      logic [63:0] addr = BASE + 64'(2048 + i * 8);
      push_pred(`OOE_MEM_D, addr, i % 2 == 0 ? addr : addr + 512, i, 2);
      for (int j = 0; j < 4; j++) push_br(1'b0, 2);
    end
    run_test("predicted_access_cancel_in_flight");

    // rows selected close to their predicted access
    default_knobs();
    in_order_percent = 100;
    for (int i = 0; i < 150; i++) begin
      logic [63:0] addr = rand_addr(3, 512);
      push_ld(`OOE_MEM_D, rand_addr(3, 512));
      push_pred(`OOE_MEM_D, addr, $urandom_range(1) ? addr : rand_addr(3, 512), i % 8,
                $urandom_range(2, 6));
      if (i % 5 == 0) push_st(`OOE_MEM_D, rand_addr(3, 512), rand64());
    end
    run_test("predicted_access_cancel_by_select");

    // a branch kill meets the predicted accesses of younger loads in flight
    default_knobs();
    for (int i = 0; i < 24; i++) begin
      push_br(1'b1, $urandom_range(2, 7));
      for (int j = 0; j < 3; j++) begin
        logic [63:0] addr = BASE + 64'(2048 + (i * 3 + j) % 64 * 8);
        push_pred(`OOE_MEM_D, addr, addr, (i * 3 + j) % 16, 40);
      end
      mark_wrong(3);
      push_ld(`OOE_MEM_D, rand_addr(3, 512));
    end
    run_test("predicted_access_branch_kill");
  endtask

  // FILL RULE AND ACCESS DROP
  task automatic test_access_rules();
    int first_b;
    int first_c;

    // Below full confidence a missing access starts no fill, so the load's own read misses.
    default_knobs();
    u_cache.all_resident = 1'b0;
    u_cache.clear_lines();
    expect_delivered = 0;
    expect_no_fill_misses = 4;
    for (int i = 0; i < 4; i++) begin
      logic [63:0] addr = BASE + 64'((20 + i) * 64);
      push_pred(`OOE_MEM_D, addr, addr, i, 40);
      prog[prog.size()-1].no_fill = 1'b1;
      prog[prog.size()-1].expect_miss = 1'b1;
    end
    run_test("predicted_access_miss_without_fill");

    // A hit needs no fill and still delivers.
    default_knobs();
    expect_delivered = 1;
    for (int i = 0; i < 4; i++) begin
      logic [63:0] addr = BASE + 64'(1536 + i * 8);
      push_pred(`OOE_MEM_D, addr, addr, i, 40);
      prog[prog.size()-1].no_fill = 1'b1;
    end
    run_test("predicted_access_hit_without_fill");

    // At full confidence the access fills the line ahead of its load.
    default_knobs();
    u_cache.all_resident = 1'b0;
    u_cache.clear_lines();
    expect_hits = 1'b1;
    for (int i = 0; i < 2; i++) begin
      logic [63:0] addr = BASE + 64'((28 + i) * 64 + 16);
      push_pred(`OOE_MEM_D, addr, addr, i, 60);
    end
    run_test("predicted_access_fill_at_full_confidence");

    // A wrong check drops the unsent accesses of its own pc and keeps the
    // others. Plain loads hold the address stage so that no access goes early.
    default_knobs();
    in_order_percent = 100;
    for (int i = 0; i < 8; i++) begin
      push_ld(`OOE_MEM_D, BASE + 64'(i * 8));
      prog[prog.size()-1].fixed_delay = 0;
    end
    push_pred(`OOE_MEM_D, BASE + 64'(256), BASE + 64'(264), 0, 10);
    first_b = prog.size();
    for (int i = 0; i < 3; i++) begin
      push_pred(`OOE_MEM_D, BASE + 64'(272 + i * 8), BASE + 64'(272 + i * 8), 1 + i, 200);
      prog[prog.size()-1].shared_pc = 1'b1;
      prog[prog.size()-1].pc_owner = first_b - 1;
    end
    first_c = prog.size();
    for (int i = 0; i < 3; i++) begin
      push_pred(`OOE_MEM_D, BASE + 64'(320 + i * 8), BASE + 64'(320 + i * 8), 4 + i, 200);
    end
    for (int i = 0; i < 30; i++) begin
      push_ld(`OOE_MEM_D, BASE + 64'(512 + i * 8));
      prog[prog.size()-1].fixed_delay = 0;
    end
    access_probe_b = first_b;
    access_probe_c = first_c;
    run_test("wrong_check_drops_own_pc_only");

    // random mix of shared pcs, wrong predictions and confidence
    default_knobs();
    u_cache.all_resident = 1'b0;
    u_cache.clear_lines();
    u_cache.retry_percent = 5;
    in_order_percent = 70;
    load_delay_max = 3;
    for (int i = 0; i < 160; i++) begin
      logic [63:0] addr = rand_addr(3, 2048);
      int owner = prog.size();
      if (i % 4 == 0 || $urandom_range(3) == 0) push_ld(`OOE_MEM_D, rand_addr(3, 2048));
      push_pred(`OOE_MEM_D, addr, $urandom_range(3) == 0 ? rand_addr(3, 2048) : addr, i % 16,
                $urandom_range(2, 30));
      prog[prog.size()-1].no_fill = $urandom_range(1);
      if (i >= 4) begin
        prog[prog.size()-1].shared_pc = 1'b1;
        prog[prog.size()-1].pc_owner = 1 + (i % 3);
      end
      if (i % 7 == 0) push_st(`OOE_MEM_D, rand_addr(3, 2048), rand64());
    end
    run_test("predicted_access_shared_pcs_random");
  endtask

  task automatic test_vector_kill();
    default_knobs();
    u_cache.all_resident = 1'b0;
    u_cache.clear_lines();
    for (int i = 0; i < 16; i++) begin
      push_ld(`OOE_MEM_D, rand_addr(3, 1024));
      prog[prog.size()-1].vector = 16'(1 << (8 + i % 8));
      prog[prog.size()-1].kill_stage = 1 + i % 2;
      push_ld(`OOE_MEM_W, rand_addr(2, 1024));
    end
    run_test("misspeculate_kills_dc1_dc2");
  endtask

  // Loads that hit are misspeculated in their result stage, where the bus is
  // already forwarded and only the write, completion and wakeup are dropped.
  task automatic test_result_stage_kill();
    default_knobs();
    for (int i = 0; i < 16; i++) begin
      push_ld(`OOE_MEM_D, rand_addr(3, 1024));
      prog[prog.size()-1].vector = 16'(1 << (8 + i % 8));
      prog[prog.size()-1].kill_stage = 3;
      push_ld(`OOE_MEM_W, rand_addr(2, 1024));
    end
    run_test("misspeculate_kills_result_stage");
  endtask

  // A store that holds a tag covers younger loads, and the tag clears or misspeculates.
  task automatic test_tagged_store();
    default_knobs();
    for (int i = 0; i < 8; i++) begin
      logic [63:0] addr = BASE + 64'(1024 + i * 16);
      push_st(`OOE_MEM_D, addr, rand64());
      prog[prog.size()-1].vector = 16'(1 << i);
      prog[prog.size()-1].clear_delay = 8 + i;
      prog[prog.size()-1].fixed_delay = 0;
      push_ld(`OOE_MEM_D, addr);
      prog[prog.size()-1].fixed_delay = 3;
      push_ld(`OOE_MEM_WU, addr + 4);
      prog[prog.size()-1].fixed_delay = 4;
    end
    run_test("tagged_store_forwards_after_clear");

    default_knobs();
    for (int i = 0; i < 8; i++) begin
      logic [63:0] addr = BASE + 64'(1280 + i * 16);
      push_st(`OOE_MEM_D, addr, rand64());
      prog[prog.size()-1].stale_data = rand64();
      prog[prog.size()-1].vector = 16'(1 << (8 + i));
      prog[prog.size()-1].kill_stage = 8 + i;
      prog[prog.size()-1].fixed_delay = 0;
      push_ld(`OOE_MEM_D, addr);
      prog[prog.size()-1].fixed_delay = 3;
      push_ld(`OOE_MEM_H, addr + 2);
      prog[prog.size()-1].fixed_delay = 4;
    end
    run_test("tagged_store_misspeculates_under_load");
  endtask

  task automatic test_training();
    default_knobs();
    expect_hits = 1'b1;
    for (int i = 0; i < 40; i++) begin
      logic [63:0] addr = rand_addr(3, 1024);
      push_ld(`OOE_MEM_D, addr);
      prog[prog.size()-1].lap_valid = i % 3 != 0;
      prog[prog.size()-1].pred_addr = i % 2 == 0 ? addr : addr + 8;
    end
    run_test("training_outputs");
  endtask

  task automatic test_random(input int seed_index);
    default_knobs();
    u_cache.all_resident = 1'b0;
    u_cache.clear_lines();
    u_cache.retry_percent = $urandom_range(10);
    u_cache.starve_percent = $urandom_range(5);
    u_cache.ready_percent = $urandom_range(30, 100);
    store_delay_max = $urandom_range(10);
    load_delay_max = $urandom_range(4);
    in_order_percent = $urandom_range(20, 80);
    wait_percent = $urandom_range(30);
    for (int i = 0; i < 400; i++) begin
      int size_log2 = $urandom_range(3);
      int pick = $urandom_range(99);
      if (pick < 35) push_st(6'(size_log2), rand_addr(size_log2, 512), rand64());
      else if (pick < 85)
        push_ld(6'(size_log2) | (size_log2 < 3 && $urandom_range(1) ? 6'd4 : 6'd0), rand_addr(
                size_log2, 512));
      else if (pick < 89)
        push_atomic(K_AMO, `OOE_AMO_ADD, $urandom_range(1), rand_addr(3, 512), rand64());
      else if (pick < 92) begin
        logic [63:0] addr = rand_addr(3, 512);
        push_atomic(K_LR, `OOE_AMO_LR, 1'b0, addr, 0);
        push_atomic(K_SC, `OOE_AMO_SC, 1'b0, $urandom_range(1) ? addr : addr + 8, rand64());
      end else if (pick < 97) begin
        push_br(1'b1, $urandom_range(3, 25));
        for (int j = 0; j < 4; j++) push_ld(`OOE_MEM_D, rand_addr(3, 512));
        push_st(`OOE_MEM_W, rand_addr(2, 512), rand64());
        mark_wrong(5);
      end else begin
        push_ld(`OOE_MEM_D, rand_addr(3, 512));
        prog[prog.size()-1].flush_before = 1'b1;
      end
    end
    run_test($sformatf("random_%0d", seed_index));
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  // EVENT COUNTS, each feature must be reached
  int count_forward, count_drain_wait, count_sta_wait, count_fill_wait, count_mshr_wait;
  int count_replay, count_merge, count_kill, count_flush, count_atomic, count_starve;
  int count_sq_full, count_lq_full, count_order_mark, count_kill_forwarded;
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_load.u_load_pipe.d1_valid_reg && u_dut.u_load.u_load_pipe.d1_forward) count_forward++;
      if (u_dut.u_load.update_valid && u_dut.u_load.update_drain) count_drain_wait++;
      if (u_dut.u_load.update_valid && u_dut.u_load.update_sta) count_sta_wait++;
      if (u_dut.u_load.update_valid && u_dut.update_fill) count_fill_wait++;
      if (u_dut.u_load.update_valid && u_dut.update_mshr_wait) count_mshr_wait++;
      if (u_dut.u_load.replay_take) count_replay++;
      if (u_dut.u_store_queue.group_send && u_dut.u_store_queue.group_size > 1) count_merge++;
      if (kill_valid) count_kill++;
      if (flush_valid) count_flush++;
      if (u_dut.request_take) count_atomic++;
      if (u_dut.u_load.u_load_pipe.slot_starve) count_starve++;
      if (sq_free_count == 0) count_sq_full++;
      if (lq_free_count == 0) count_lq_full++;
      if (order_flush_valid) count_order_mark++;
      if (wb_forward && !wb_valid && !u_dut.u_load.u_load_pipe.wb_vector_kill) count_kill_forwarded++;
    end
  end

  // PREDICTED-LOAD EVENTS, each must be reached
  int count_access_deliver, count_access_empty, count_access_cancel, count_skip, count_check_fail;
  int count_kill_dc1, count_kill_dc2, count_kill_result, count_access_branch_kill;
  int count_access_dropped;
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_load.access_done_valid && u_dut.u_load.access_done_deliver) count_access_deliver++;
      if (u_dut.u_load.access_done_valid && !u_dut.u_load.access_done_deliver) count_access_empty++;
      if (u_dut.u_load.u_load_pipe.d1_valid_reg && u_dut.u_load.u_load_pipe.d1_cancel) count_access_cancel++;
      if (u_dut.u_load.u_load_pipe.d1_valid_reg && u_dut.u_load.u_load_pipe.d1_skip_reg) count_skip++;
      if (report_valid && !report_pass) count_check_fail++;
      if (u_dut.u_load.u_load_pipe.d1_valid_reg && u_dut.u_load.u_load_pipe.d1_vector_kill) count_kill_dc1++;
      if (u_dut.u_load.u_load_pipe.d2_valid_reg &&
          (u_dut.u_load.u_load_pipe.d2_vector_reg & tag_misspeculate) != 0)
        count_kill_dc2++;
      if (wb_forward && u_dut.u_load.u_load_pipe.wb_vector_kill) count_kill_result++;
      if ((u_dut.u_load.u_load_pipe.d1_valid_reg && u_dut.u_load.u_load_pipe.d1_access_reg &&
           u_dut.u_load.u_load_pipe.d1_branch_killed) ||
          (u_dut.u_load.u_load_pipe.d2_valid_reg && u_dut.u_load.u_load_pipe.d2_access_reg &&
           u_dut.u_load.u_load_pipe.d2_branch_killed))
        count_access_branch_kill++;
    end
  end

  task automatic check_predicted_events();
    int counts[12] = '{
        count_access_deliver,
        count_access_empty,
        count_access_cancel,
        count_skip,
        count_check_fail,
        count_kill_dc1,
        count_kill_dc2,
        count_kill_result,
        count_access_branch_kill,
        train_repeat,
        count_access_dropped,
        u_cache.no_fill_misses
    };
    string names[12] = '{
        "access delivered",
        "access empty",
        "access cancelled",
        "array read skipped",
        "check failed",
        "kill in DC1",
        "kill in DC2",
        "kill in result stage",
        "access branch kill",
        "repeated training",
        "access dropped",
        "no-fill miss"
    };
    int missing = 0;
    foreach (counts[i]) begin
      $display("  %-20s %0d", names[i], counts[i]);
      if (counts[i] == 0) missing++;
    end
    if (missing == 0) begin
      passed++;
      $display("PASS predicted_events");
    end else begin
      failed++;
      $display("FAIL predicted_events (%0d never reached)", missing);
    end
  endtask

  task automatic check_events();
    int counts[15] = '{
        count_forward,
        count_drain_wait,
        count_sta_wait,
        count_fill_wait,
        count_mshr_wait,
        count_replay,
        count_merge,
        count_kill,
        count_flush,
        count_atomic,
        count_starve,
        count_sq_full,
        count_lq_full,
        count_order_mark,
        count_kill_forwarded
    };
    string names[15] = '{
        "forward",
        "drain wait",
        "store-set wait",
        "fill wait",
        "MSHR wait",
        "replay",
        "merged drain",
        "kill",
        "flush",
        "atomic",
        "starve slot",
        "store queue full",
        "load queue full",
        "ordering mark",
        "forwarded and killed"
    };
    int missing = 0;
    foreach (counts[i]) begin
      $display("  %-20s %0d", names[i], counts[i]);
      if (counts[i] == 0) missing++;
    end
    if (missing == 0) begin
      passed++;
      $display("PASS feature_events");
    end else begin
      failed++;
      $display("FAIL feature_events (%0d never reached)", missing);
    end
  endtask

  initial begin
    int randoms;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 20260101;
    if (!$value$plusargs("randoms=%d", randoms)) randoms = 4;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    cycle = 0;
    rob_tail = 0;
    preg_next = 1;
    store_prev_stall = 0;
    for (int i = 0; i < MEM_BYTES; i++) init_mem[i] = 8'($urandom());
    u_cache.all_resident = 1'b1;
    u_cache.clear_lines();
    flush_valid = 0;
    kill_valid = 0;
    resolve_mask = 0;
    lq_alloc_count = 0;
    sq_alloc_count = 0;
    ckpt_take_valid = 0;
    ex_valid = 0;
    commit_load_count = 0;
    commit_store_count = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_widths();
    test_traps();
    test_forwarding();
    test_store_address_wait();
    test_ordering();
    test_merge();
    test_misses();
    test_fill_error();
    test_kill();
    test_flush();
    test_atomics();
    test_reset_reservation();
    test_queue_full();
    test_predicted();
    test_access_rules();
    test_vector_kill();
    test_result_stage_kill();
    test_tagged_store();
    test_training();
    for (int s = 0; s < randoms; s++) test_random(s);
    test_atomic_capture_kill();
    check_events();
    check_predicted_events();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "lsu unit test failed");
    $finish;
  end

endmodule
