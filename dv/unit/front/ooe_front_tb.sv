// Directed and random testbench for the front end against a reference model of rename.
`include "ooe_defs.vh"

module ooe_front_tb;

  parameter int ROB_DEPTH = 128;

  localparam int W = `OOE_WIDTH;
  localparam int NUM_AREGS = 32;
  localparam int MAX_ERRORS = 20;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic [               W-1:0] s_dispatch_valid;
  logic [    W*`OOE_DOP_W-1:0] s_dispatch_op;
  logic [               W-1:0] s_dispatch_ready;
  logic                        flush_valid;
  logic                        kill_valid;
  logic [   `OOE_BRMASK_W-1:0] kill_mask;
  logic [     `OOE_CKPT_W-1:0] kill_ckpt;
  logic [   `OOE_BRMASK_W-1:0] resolve_mask;
  logic [               W-1:0] commit_valid;
  logic [   W*`OOE_AREG_W-1:0] commit_rd;
  logic [               W-1:0] commit_dst_valid;
  logic [   W*`OOE_PREG_W-1:0] commit_dst_preg;
  logic [   W*`OOE_PREG_W-1:0] commit_stale_preg;
  logic [                 2:0] rob_alloc_count;
  logic [  `OOE_ROB_IDX_W-1:0] rob_tail;
  logic [  `OOE_ROB_IDX_W-1:0] rob_free_count;
  logic [               W-1:0] rob_write_valid;
  logic [W*`OOE_ROB_IDX_W-1:0] rob_write_idx;
  logic [   W*`OOE_ROBE_W-1:0] rob_write_entry;
  logic [                 2:0] lq_alloc_count;
  logic [                 2:0] sq_alloc_count;
  logic [   `OOE_LQ_IDX_W-1:0] lq_tail;
  logic [   `OOE_SQ_IDX_W-1:0] sq_tail;
  logic [     `OOE_LQ_IDX_W:0] lq_free_count;
  logic [     `OOE_SQ_IDX_W:0] sq_free_count;
  logic                        ckpt_take_valid;
  logic [     `OOE_CKPT_W-1:0] ckpt_take_id;
  logic                        bru_write_valid;
  logic [     `OOE_CKPT_W-1:0] bru_write_ckpt;
  logic [       `OOE_XLEN-1:0] bru_write_npc;
  logic [               W-1:0] sb_alloc_valid;
  logic [   W*`OOE_PREG_W-1:0] sb_alloc_preg;
  logic [               W-1:0] iq0_insert_valid;
  logic [               W-1:0] iq1_insert_valid;
  logic [               W-1:0] mq_insert_valid;
  logic [    W*`OOE_MOP_W-1:0] insert_mop;
  logic [ W*`OOE_BRMASK_W-1:0] insert_br_mask;
  logic [W*`OOE_IQ_PORT_W-1:0] insert_port;
  logic [                 5:0] iq0_free_count;
  logic [                 5:0] iq1_free_count;
  logic [                 5:0] mq_free_count;
  logic [                 5:0] iq0_unissued_count;
  logic [                 5:0] iq1_unissued_count;

  ooe_front #(
      .ROB_DEPTH(ROB_DEPTH)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_dispatch_valid    (s_dispatch_valid),
      .s_dispatch_op       (s_dispatch_op),
      .s_dispatch_ready    (s_dispatch_ready),
      .flush_valid         (flush_valid),
      .kill_valid          (kill_valid),
      .kill_mask           (kill_mask),
      .kill_ckpt           (kill_ckpt),
      .resolve_mask        (resolve_mask),
      .tag_request         (),
      .tag_request_mask    (),
      .tag_grant           ('0),
      .tag_grant_tag       ('0),
      .tag_clear           ('0),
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
      .insert_vector       (),
      .insert_own_valid    (),
      .insert_own_tag      (),
      .insert_branch       (),
      .iq0_free_count      (iq0_free_count),
      .iq1_free_count      (iq1_free_count),
      .iq0_unissued_count  (iq0_unissued_count),
      .iq1_unissued_count  (iq1_unissued_count),
      .mq_free_count       (mq_free_count),
      // Predictors idle: nothing trains, so no load is predicted, and no tag is ever granted.
      .spec_ctl            (8'h00),
      .preg_ready          ('1),
      .lq_alloc_predicted  (),
      .lq_alloc_lap_valid  (),
      .lq_alloc_lap_addr   (),
      .lq_alloc_dst_preg   (),
      .lq_alloc_own_tag    (),
      .lq_alloc_wait_valid (),
      .lq_alloc_wait_sq    (),
      .lap_train_valid     (1'b0),
      .lap_train_pc        ('0),
      .lap_train_addr      ('0),
      .lap_train_lq_index  (6'd0),
      .hit_train_valid     (1'b0),
      .hit_train_pc        ('0),
      .hit_train_hit       (1'b0),
      .train_speculated    (1'b0),
      .train_predicted     (1'b0),
      .addr_train_valid    (1'b0),
      .addr_train_pc       ('0),
      .addr_train_correct  (1'b0),
      .order_train_valid   (1'b0),
      .order_train_load_pc ('0),
      .order_train_store_pc('0),
      .store_exec_valid    (1'b0),
      .store_exec_sq_index ('0),
      .kill_sq_mask        ('0),
      .issue_count         ('0),
      .reissue_count       ('0),
      .throttle_level      (),
      .iq0_reserve_cap     (),
      .iq1_reserve_cap     (),
      .mq_reserve_cap      ()
  );

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL STATE
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [`OOE_DOP_W-1:0] dop;
    int                    accept_cycle;
  } fetch_t;

  typedef struct {
    logic [63:0] pc;
    bit          ctrl;
    int          ckpt;
    bit          resolved;
    bit          dst_valid;
    int          rd;
    int          dst;
    int          stale;
    bit          is_load;
    bit          is_store;
    bit          in_queue;
    int          queue;
    int          release_at;
  } inflight_t;

  // class decode of the testbench, written from the op table
  typedef struct {
    bit ctrl;
    bit load;
    bit store;
    bit no_queue;
    bit illegal;
    bit fault;
    bit head_only;
    bit serialize;
    int queue;  // 0 IQ0, 1 IQ1, 2 MQ, 3 none, 4 either integer queue
    int port;
  } expect_t;

  int               spec_map         [     NUM_AREGS];
  int               retire_map       [     NUM_AREGS];
  bit               free_set         [`OOE_NUM_PREGS];
  inflight_t        inflight         [             $];
  fetch_t           pending          [             $];
  fetch_t           accepted         [             $];
  int               r_pending        [             $];  // registers popped at R, due at D
  int               r_count;
  int               r_loads;
  int               r_stores;
  bit               r_ckpt_valid;
  int               r_ckpt;
  bit               lookup_match;  // predictor lookups made for the slots held now
  bit               lookup_hold;

  int               rob_head;
  int               lq_head;
  int               sq_head;
  logic      [63:0] fetch_pc;
  int               cycle;
  int               errors;
  int               dispatched;
  int               killed_events;
  int               flush_events;
  int               committed;
  int               stall_cycles;
  int               ckpt_full_cycles;
  int               reg_low_cycles;

  // environment knobs, set per test
  int               rob_cap;
  int               lq_cap;
  int               sq_cap;
  int               iq_cap           [             3];
  int               pct_branch;
  int               pct_kill;
  int               pct_resolve;
  int               pct_flush;
  int               pct_commit;
  int               pct_present;
  int               reg_span;
  int               max_release;
  bit               alu_only;
  int               group_gap;  // present a full group every this many cycles, 0 for random
  bit               steer_check;
  int               steered     [             2];  // ALU ops checked into IQ0 and IQ1

  task automatic error(input string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  function automatic int urand(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // ---------------------------------------------------------------------------
  // OP GENERATION
  // ---------------------------------------------------------------------------
  function automatic logic [`OOE_DOP_W-1:0] make_op(input logic [63:0] pc);
    logic [`OOE_DOP_W-1:0] op;
    int pick;
    int opc;
    int func;
    bit rs1v, rs2v, rdv;
    op   = '0;
    pick = alu_only ? 100 : urand(0, 99);
    rs1v = 1;
    rs2v = 0;
    rdv  = 1;
    func = 0;
    if (pick < pct_branch) begin
      opc = (pick % 3 == 0) ? `OOE_OPC_JAL : (pick % 3 == 1) ? `OOE_OPC_JALR : `OOE_OPC_BRANCH;
      if (opc == `OOE_OPC_BRANCH) begin
        rs2v = 1;
        rdv  = 0;
      end
      if (opc == `OOE_OPC_JAL) rs1v = 0;
    end else begin
      pick = alu_only ? 0 : urand(0, 99);
      if (pick < 40) begin
        opc  = `OOE_OPC_ALU;
        rs2v = urand(0, 1);
        func = urand(0, 34);
      end else if (pick < 46) begin
        opc  = `OOE_OPC_MUL;
        rs2v = 1;
      end else if (pick < 50) begin
        opc  = `OOE_OPC_DIV;
        rs2v = 1;
      end else if (pick < 66) begin
        opc  = `OOE_OPC_LOAD;
        func = urand(0, 6);
      end else if (pick < 78) begin
        opc  = `OOE_OPC_STORE;
        rs2v = 1;
        rdv  = 0;
        func = urand(0, 3);
      end else if (pick < 83) begin
        opc  = `OOE_OPC_AMO;
        func = (urand(0, 2) == 0) ? `OOE_AMO_LR : (urand(0, 1) ? `OOE_AMO_SC : `OOE_AMO_ADD);
        rs2v = (func != `OOE_AMO_LR);
      end else if (pick < 89) begin
        opc  = `OOE_OPC_CSR;
        func = urand(0, 1) ? `OOE_CSR_RS : `OOE_CSR_RWI;
        if (func == `OOE_CSR_RWI) rs1v = 0;
      end else if (pick < 92) begin
        opc  = `OOE_OPC_FENCE;
        rs1v = 0;
        rdv  = 0;
      end else if (pick < 94) begin
        opc  = `OOE_OPC_FENCE_I;
        rs1v = 0;
        rdv  = 0;
      end else if (pick < 96) begin
        opc  = `OOE_OPC_SYSTEM;
        func = urand(0, 3);
        rs1v = 0;
        rdv  = 0;
      end else begin
        opc  = `OOE_OPC_ILLEGAL;
        rs1v = 0;
        rdv  = 0;
      end
    end
    op[`OOE_DOP_OPC_MSB:`OOE_DOP_OPC_LSB] = opc[3:0];
    op[`OOE_DOP_FUNC_MSB:`OOE_DOP_FUNC_LSB] = func[5:0];
    op[`OOE_DOP_WORD] = urand(0, 1);
    op[`OOE_DOP_SRC1_SEL_MSB:`OOE_DOP_SRC1_SEL_LSB] = 2'(urand(0, 2));
    op[`OOE_DOP_SRC2_SEL] = !rs2v;
    op[`OOE_DOP_RS1_MSB:`OOE_DOP_RS1_LSB] = 5'(urand(0, reg_span));
    op[`OOE_DOP_RS1_VALID] = rs1v;
    op[`OOE_DOP_RS2_MSB:`OOE_DOP_RS2_LSB] = 5'(urand(0, reg_span));
    op[`OOE_DOP_RS2_VALID] = rs2v;
    // rd is sometimes set on ops that write nothing, which the engine must ignore
    op[`OOE_DOP_RD_MSB:`OOE_DOP_RD_LSB] = 5'(urand(alu_only ? 1 : 0, reg_span));
    op[`OOE_DOP_RD_VALID] = rdv || (urand(0, 9) == 0);
    op[`OOE_DOP_IMM_MSB:`OOE_DOP_IMM_LSB] = $urandom;
    op[`OOE_DOP_INSN_MSB:`OOE_DOP_INSN_LSB] = $urandom;
    op[`OOE_DOP_PC_MSB:`OOE_DOP_PC_LSB] = pc;
    op[`OOE_DOP_NPC_MSB:`OOE_DOP_NPC_LSB] = urand(0, 1) ? pc + 64'd4 : {$urandom, $urandom};
    op[`OOE_DOP_FETCH_FAULT] = !alu_only && (urand(0, 99) == 0);
    return op;
  endfunction

  function automatic expect_t expect_of(input logic [`OOE_DOP_W-1:0] op);
    expect_t e;
    int opc;
    int func;
    int rs1;
    opc = int'(op[`OOE_DOP_OPC_MSB:`OOE_DOP_OPC_LSB]);
    func = int'(op[`OOE_DOP_FUNC_MSB:`OOE_DOP_FUNC_LSB]);
    rs1 = int'(op[`OOE_DOP_RS1_MSB:`OOE_DOP_RS1_LSB]);
    e = '{default: 0};
    e.fault = op[`OOE_DOP_FETCH_FAULT];
    e.queue = 3;
    if (e.fault) begin
      e.no_queue = 1;
      return e;
    end
    case (opc)
      `OOE_OPC_ALU: e.queue = 4;
      `OOE_OPC_BRANCH, `OOE_OPC_JAL, `OOE_OPC_JALR: begin
        e.ctrl  = 1;
        e.queue = 0;
        e.port  = `OOE_IQ0_ALU0;
      end
      `OOE_OPC_CSR: begin
        e.queue = 0;
        e.port = `OOE_IQ0_ALU0;
        e.head_only = 1;
        e.serialize = (func == `OOE_CSR_RW) || (func == `OOE_CSR_RWI) || (rs1 != 0);
      end
      `OOE_OPC_MUL: begin
        e.queue = 0;
        e.port  = `OOE_IQ0_MUL;
      end
      `OOE_OPC_DIV: begin
        e.queue = 1;
        e.port  = `OOE_IQ1_DIV;
      end
      `OOE_OPC_LOAD: begin
        e.queue = 2;
        e.port  = `OOE_MQ_LOAD;
        e.load  = 1;
      end
      `OOE_OPC_STORE: begin
        e.queue = 2;
        e.port  = `OOE_MQ_STORE;
        e.store = 1;
      end
      `OOE_OPC_AMO: begin
        e.queue = 2;
        e.head_only = 1;
        if ((func & 31) == `OOE_AMO_LR) begin
          e.port = `OOE_MQ_LOAD;
          e.load = 1;
        end else begin
          e.port  = `OOE_MQ_STORE;
          e.store = 1;
        end
      end
      `OOE_OPC_FENCE, `OOE_OPC_FENCE_I, `OOE_OPC_SYSTEM: e.no_queue = 1;
      default: begin
        e.no_queue = 1;
        e.illegal  = 1;
      end
    endcase
    return e;
  endfunction

  // STEERING RULE
  // With no op inserted into an integer queue in the two cycles before rename, the ALU op at
  // place k of the group prefers IQ1 when the unissued rows of IQ1 plus 3k are at most twice
  // those of IQ0 plus 5. It goes to the other queue when the preferred one has no free row.
  function automatic int expected_alu_queue(input int place);
    int load0 = int'(iq0_unissued_count);
    int load1 = int'(iq1_unissued_count);
    bit prefer_iq1 = (load1 + 3 * place) <= (2 * load0 + 5);
    if (prefer_iq1) return (iq_cap[1] > 0) ? 1 : 0;
    return (iq_cap[0] > 0) ? 0 : 1;
  endfunction

  // ---------------------------------------------------------------------------
  // MODEL HELPERS
  // ---------------------------------------------------------------------------
  task automatic model_reset();
    for (int a = 0; a < NUM_AREGS; a++) begin
      spec_map[a]   = a;
      retire_map[a] = a;
    end
    for (int p = 0; p < `OOE_NUM_PREGS; p++) free_set[p] = (p >= NUM_AREGS);
    inflight.delete();
    pending.delete();
    accepted.delete();
    r_pending.delete();
    r_count = 0;
    r_loads = 0;
    r_stores = 0;
    r_ckpt_valid = 0;
    lookup_match = 1;
    lookup_hold = 0;
    rob_head = 0;
    lq_head = 0;
    sq_head = 0;
    fetch_pc = 64'h8000_0000;
  endtask

  function automatic int count_loads();
    int n = 0;
    foreach (inflight[i]) n += int'(inflight[i].is_load);
    return n;
  endfunction

  function automatic int count_stores();
    int n = 0;
    foreach (inflight[i]) n += int'(inflight[i].is_store);
    return n;
  endfunction

  function automatic int queue_rows(input int q);
    int n = 0;
    foreach (inflight[i]) n += int'(inflight[i].in_queue && inflight[i].queue == q);
    return n;
  endfunction

  function automatic logic [`OOE_BRMASK_W-1:0] unresolved_mask();
    logic [`OOE_BRMASK_W-1:0] m = '0;
    foreach (inflight[i]) if (inflight[i].ctrl && !inflight[i].resolved) m[inflight[i].ckpt] = 1'b1;
    return m;
  endfunction

  // LOOKUP GROUP
  // A load, store or AMO is renamed only in a cycle whose predictor lookups were made for the
  // slots it holds. The lookups assume that rename takes the ready prefix that fits every
  // resource but the issue queues, up to its first control op, or nothing after a cycle in
  // which it took nothing of such a prefix.
  function automatic bit lookup_needed(input logic [`OOE_DOP_W-1:0] op);
    int opc = int'(op[`OOE_DOP_OPC_MSB:`OOE_DOP_OPC_LSB]);
    return !op[`OOE_DOP_FETCH_FAULT] &&
        (opc == `OOE_OPC_LOAD || opc == `OOE_OPC_STORE || opc == `OOE_OPC_AMO);
  endfunction

  function automatic int lookup_group();
    int n = 0;
    int loads = 0;
    int stores = 0;
    int regs = 0;
    foreach (accepted[i]) begin
      expect_t e = expect_of(accepted[i].dop);
      int rd = int'(accepted[i].dop[`OOE_DOP_RD_MSB:`OOE_DOP_RD_LSB]);
      if (i >= W || (!lookup_match && lookup_needed(accepted[i].dop))) break;
      loads += int'(e.load);
      stores += int'(e.store);
      regs += int'(!e.no_queue && accepted[i].dop[`OOE_DOP_RD_VALID] && rd != 0);
      if (i >= int'(rob_free_count) || regs > model_free_count() || loads > int'(lq_free_count) ||
          stores > int'(sq_free_count) ||
          (e.ctrl && $countones(unresolved_mask()) >= `OOE_NUM_CKPT))
        break;
      n = i + 1;
      if (e.ctrl) break;
    end
    return n;
  endfunction

  task automatic rebuild_spec_map();
    for (int a = 0; a < NUM_AREGS; a++) spec_map[a] = retire_map[a];
    foreach (inflight[i]) if (inflight[i].dst_valid) spec_map[inflight[i].rd] = inflight[i].dst;
  endtask

  task automatic drop_front_end(input logic [63:0] new_pc);
    pending.delete();
    accepted.delete();
    foreach (r_pending[i]) free_set[r_pending[i]] = 1;
    r_pending.delete();
    r_count = 0;
    r_loads = 0;
    r_stores = 0;
    r_ckpt_valid = 0;
    fetch_pc = new_pc;
  endtask

  // Every register 1..159 is mapped in the retirement view, free, popped at R or held by an op.
  task automatic check_model_partition();
    int held[`OOE_NUM_PREGS];
    for (int p = 0; p < `OOE_NUM_PREGS; p++) held[p] = int'(free_set[p]);
    for (int a = 1; a < NUM_AREGS; a++) held[retire_map[a]]++;
    foreach (r_pending[i]) held[r_pending[i]]++;
    foreach (inflight[i]) if (inflight[i].dst_valid) held[inflight[i].dst]++;
    if (held[0] != 0) error("register 0 held");
    for (int p = 1; p < `OOE_NUM_PREGS; p++) begin
      if (held[p] != 1) error($sformatf("register %0d held %0d times in the model", p, held[p]));
    end
  endtask

  function automatic int dut_free_count();
    logic [7:0] span = dut.u_free_list.tail_reg - dut.u_free_list.head_reg;
    return int'(span);
  endfunction

  function automatic int model_free_count();
    int n = 0;
    for (int p = 0; p < `OOE_NUM_PREGS; p++) n += int'(free_set[p]);
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // ONE CYCLE
  // ---------------------------------------------------------------------------
  int commit_count;
  int kill_index;
  int resolve_index;
  bit do_flush;

  task automatic drive_inputs();
    int n;
    int rob_used, lq_used, sq_used;
    while (pending.size() < 2 * W) begin
      fetch_t f;
      f.dop = make_op(fetch_pc);
      f.accept_cycle = 0;
      pending.push_back(f);
      fetch_pc += 4;
    end
    n = (urand(0, 99) < pct_present) ? urand(1, W) : 0;
    if (urand(0, 3) != 0 && n > 0) n = W;
    if (group_gap > 0) n = (cycle % group_gap == 0) ? W : 0;
    s_dispatch_valid = '0;
    s_dispatch_op = '0;
    for (int s = 0; s < n; s++) begin
      s_dispatch_valid[s] = 1'b1;
      s_dispatch_op[s*`OOE_DOP_W+:`OOE_DOP_W] = pending[s].dop;
    end

    // resources as the neighbours would register them
    rob_used = inflight.size() + r_count;
    lq_used = count_loads() + r_loads;
    sq_used = count_stores() + r_stores;
    rob_tail = `OOE_ROB_IDX_W'((rob_head + rob_used) % ROB_DEPTH);
    rob_free_count = `OOE_ROB_IDX_W'(rob_cap - rob_used);
    lq_tail = `OOE_LQ_IDX_W'((lq_head + lq_used) % `OOE_LQ_DEPTH);
    lq_free_count = (`OOE_LQ_IDX_W + 1)'(lq_cap - lq_used);
    sq_tail = `OOE_SQ_IDX_W'((sq_head + sq_used) % `OOE_SQ_DEPTH);
    sq_free_count = (`OOE_SQ_IDX_W + 1)'(sq_cap - sq_used);
    iq0_free_count = 6'(iq_cap[0] - queue_rows(0));
    iq1_free_count = 6'(iq_cap[1] - queue_rows(1));
    mq_free_count = 6'(iq_cap[2] - queue_rows(2));

    // recovery events
    kill_valid = 1'b0;
    kill_mask = '0;
    kill_ckpt = '0;
    resolve_mask = '0;
    flush_valid = 1'b0;
    kill_index = -1;
    resolve_index = -1;
    do_flush = (urand(0, 999) < pct_flush);
    if (urand(0, 99) < pct_kill || urand(0, 99) < pct_resolve) begin
      int candidates[$];
      bit want_kill = (urand(0, pct_kill + pct_resolve - 1) < pct_kill);
      foreach (inflight[i]) if (inflight[i].ctrl && !inflight[i].resolved) candidates.push_back(i);
      if (candidates.size() > 0) begin
        int pick = candidates[urand(0, candidates.size()-1)];
        if (want_kill) begin
          kill_index = pick;
          kill_valid = 1'b1;
          kill_ckpt = `OOE_CKPT_W'(inflight[pick].ckpt);
          kill_mask[inflight[pick].ckpt] = 1'b1;
        end else begin
          resolve_index = pick;
          resolve_mask[inflight[pick].ckpt] = 1'b1;
        end
      end
    end
    flush_valid = do_flush;

    // retire from the oldest op
    commit_valid = '0;
    commit_rd = '0;
    commit_dst_valid = '0;
    commit_dst_preg = '0;
    commit_stale_preg = '0;
    commit_count = 0;
    if (urand(0, 99) < pct_commit) begin
      int want = urand(1, W);
      for (int s = 0; s < want && s < inflight.size(); s++) begin
        if (inflight[s].in_queue || (inflight[s].ctrl && !inflight[s].resolved)) break;
        commit_valid[s] = 1'b1;
        commit_rd[s*`OOE_AREG_W+:`OOE_AREG_W] = `OOE_AREG_W'(inflight[s].rd);
        commit_dst_valid[s] = inflight[s].dst_valid;
        commit_dst_preg[s*`OOE_PREG_W+:`OOE_PREG_W] = `OOE_PREG_W'(inflight[s].dst);
        commit_stale_preg[s*`OOE_PREG_W+:`OOE_PREG_W] = `OOE_PREG_W'(inflight[s].stale);
        commit_count++;
      end
    end
  endtask

  task automatic check_dispatch_stage();
    int d_count = 0;
    logic [`OOE_BRMASK_W-1:0] exp_mask;
    bit saw_ctrl = 0;
    int alu_place = 0;
    for (int s = 0; s < W; s++) begin
      logic [`OOE_MOP_W-1:0] mop;
      logic [`OOE_ROBE_W-1:0] robe;
      fetch_t f;
      expect_t e;
      inflight_t op;
      int rs1, rs2, rd, q, port;
      bit s1v, s2v, dv;
      bit in_iq0, in_iq1, in_mq;
      if (!rob_write_valid[s]) begin
        if (iq0_insert_valid[s] || iq1_insert_valid[s] || mq_insert_valid[s])
          error("queue insert without a ROB write");
        continue;
      end
      d_count++;
      mop  = insert_mop[s*`OOE_MOP_W+:`OOE_MOP_W];
      robe = rob_write_entry[s*`OOE_ROBE_W+:`OOE_ROBE_W];
      if (accepted.size() == 0) begin
        error("dispatch of an op that was never accepted");
        return;
      end
      f = accepted.pop_front();
      e = expect_of(f.dop);
      if (mop[`OOE_MOP_PC_MSB:`OOE_MOP_PC_LSB] != f.dop[`OOE_DOP_PC_MSB:`OOE_DOP_PC_LSB])
        error($sformatf(
              "slot %0d pc %h, expected %h",
              s,
              mop[`OOE_MOP_PC_MSB:`OOE_MOP_PC_LSB],
              f.dop[`OOE_DOP_PC_MSB:`OOE_DOP_PC_LSB]
              ));
      if (robe[`OOE_ROBE_PC_MSB:`OOE_ROBE_PC_LSB] != mop[`OOE_MOP_PC_MSB:`OOE_MOP_PC_LSB])
        error("ROB pc differs from the micro-op pc");
      if (robe[`OOE_ROBE_INSN_MSB:`OOE_ROBE_INSN_LSB] != f.dop[`OOE_DOP_INSN_MSB:`OOE_DOP_INSN_LSB])
        error("ROB instruction word");
      if (saw_ctrl) error("op dispatched after a control op in the same group");

      // indices
      if (int'(rob_write_idx[s*`OOE_ROB_IDX_W+:`OOE_ROB_IDX_W]) != (rob_head + inflight.size()) % ROB_DEPTH)
        error($sformatf(
              "ROB index %0d, expected %0d",
              rob_write_idx[s*`OOE_ROB_IDX_W+:`OOE_ROB_IDX_W],
              (rob_head + inflight.size()) % ROB_DEPTH
              ));
      if (mop[`OOE_MOP_ROB_MSB:`OOE_MOP_ROB_LSB] != rob_write_idx[s*`OOE_ROB_IDX_W+:`OOE_ROB_IDX_W])
        error("micro-op ROB index differs from the ROB write index");
      if (e.load && int'(mop[`OOE_MOP_LQ_MSB:`OOE_MOP_LQ_LSB]) != (lq_head + count_loads()) % `OOE_LQ_DEPTH)
        error("LQ index");
      if ((e.load || e.store) &&
          int'(mop[`OOE_MOP_SQ_MSB:`OOE_MOP_SQ_LSB]) != (sq_head + count_stores()) % `OOE_SQ_DEPTH)
        error("SQ index");

      // class, queue and port
      in_iq0 = iq0_insert_valid[s];
      in_iq1 = iq1_insert_valid[s];
      in_mq  = mq_insert_valid[s];
      port   = int'(insert_port[s*`OOE_IQ_PORT_W+:`OOE_IQ_PORT_W]);
      if (int'(in_iq0) + int'(in_iq1) + int'(in_mq) > 1) error("inserted into two queues");
      case (e.queue)
        0: if (!in_iq0 || port != e.port) error("expected IQ0 and its port");
        1: if (!in_iq1 || port != e.port) error("expected IQ1 and its port");
        2: if (!in_mq || port != e.port) error("expected MQ and its port");
        3: if (in_iq0 || in_iq1 || in_mq) error("no-queue op inserted");
        default: begin
          if (!((in_iq0 && port == `OOE_IQ0_ALU0) ||
                (in_iq1 && (port == `OOE_IQ1_ALU1 || port == `OOE_IQ1_ALU2))))
            error("ALU op not bound to an ALU port");
          if (steer_check) begin
            int want = expected_alu_queue(alu_place);
            if (int'(in_iq1) != want)
              error($sformatf(
                    "ALU op %0d of the group in IQ%0d, expected IQ%0d (unissued rows %0d, %0d)",
                    alu_place,
                    int'(in_iq1),
                    want,
                    iq0_unissued_count,
                    iq1_unissued_count
                    ));
            steered[int'(in_iq1)]++;
          end
          alu_place++;
        end
      endcase
      q = in_iq0 ? 0 : in_iq1 ? 1 : in_mq ? 2 : 3;
      if (robe[`OOE_ROBE_DONE] != e.no_queue) error("ROB done bit");
      if (robe[`OOE_ROBE_EXC] != (e.fault || e.illegal)) error("ROB exception bit");
      if (e.fault && robe[`OOE_ROBE_CAUSE_MSB:`OOE_ROBE_CAUSE_LSB] != `OOE_EXC_INSN_ACCESS)
        error("fetch fault cause");
      if (!e.fault && e.illegal && robe[`OOE_ROBE_CAUSE_MSB:`OOE_ROBE_CAUSE_LSB] != `OOE_EXC_ILLEGAL)
        error("illegal instruction cause");
      if (robe[`OOE_ROBE_IS_LOAD] != e.load || robe[`OOE_ROBE_IS_STORE] != e.store)
        error("ROB load or store flag");
      if (robe[`OOE_ROBE_SERIALIZE] != e.serialize) error("ROB serialize flag");
      if (in_iq0 || in_iq1 || in_mq) begin
        if (mop[`OOE_MOP_HEAD_ONLY] != e.head_only) error("head-only flag");
      end

      // renamed registers against the model
      rs1 = int'(f.dop[`OOE_DOP_RS1_MSB:`OOE_DOP_RS1_LSB]);
      rs2 = int'(f.dop[`OOE_DOP_RS2_MSB:`OOE_DOP_RS2_LSB]);
      rd  = int'(f.dop[`OOE_DOP_RD_MSB:`OOE_DOP_RD_LSB]);
      s1v = !e.no_queue && f.dop[`OOE_DOP_RS1_VALID] && rs1 != 0;
      s2v = !e.no_queue && f.dop[`OOE_DOP_RS2_VALID] && rs2 != 0;
      dv  = !e.no_queue && f.dop[`OOE_DOP_RD_VALID] && rd != 0;
      if (mop[`OOE_MOP_SRC1_VALID] != s1v) error("src1 valid");
      if (mop[`OOE_MOP_SRC2_VALID] != s2v) error("src2 valid");
      if (s1v && int'(mop[`OOE_MOP_SRC1_MSB:`OOE_MOP_SRC1_LSB]) != spec_map[rs1])
        error($sformatf(
              "src1 x%0d renamed to p%0d, expected p%0d",
              rs1,
              mop[`OOE_MOP_SRC1_MSB:`OOE_MOP_SRC1_LSB],
              spec_map[rs1]
              ));
      if (s2v && int'(mop[`OOE_MOP_SRC2_MSB:`OOE_MOP_SRC2_LSB]) != spec_map[rs2])
        error($sformatf(
              "src2 x%0d renamed to p%0d, expected p%0d",
              rs2,
              mop[`OOE_MOP_SRC2_MSB:`OOE_MOP_SRC2_LSB],
              spec_map[rs2]
              ));
      if (mop[`OOE_MOP_DST_VALID] != dv || robe[`OOE_ROBE_DST_VALID] != dv) error("dst valid");
      op = '{default: 0};
      op.pc = f.dop[`OOE_DOP_PC_MSB:`OOE_DOP_PC_LSB];
      if (dv) begin
        int found = -1;
        op.dst   = int'(mop[`OOE_MOP_DST_MSB:`OOE_MOP_DST_LSB]);
        op.stale = int'(robe[`OOE_ROBE_STALE_MSB:`OOE_ROBE_STALE_LSB]);
        if (int'(robe[`OOE_ROBE_DST_MSB:`OOE_ROBE_DST_LSB]) != op.dst) error("ROB dst");
        if (int'(robe[`OOE_ROBE_RD_MSB:`OOE_ROBE_RD_LSB]) != rd) error("ROB rd");
        if (op.stale != spec_map[rd])
          error($sformatf("stale of x%0d is p%0d, expected p%0d", rd, op.stale, spec_map[rd]));
        foreach (r_pending[i]) if (r_pending[i] == op.dst) found = i;
        if (found < 0) error($sformatf("dst p%0d was not popped at rename", op.dst));
        else r_pending.delete(found);
        spec_map[rd] = op.dst;
      end
      op.dst_valid = dv;
      op.rd = rd;
      op.ctrl = e.ctrl;
      op.is_load = e.load;
      op.is_store = e.store;
      op.in_queue = (q != 3);
      op.queue = q;
      op.release_at = cycle + urand(1, max_release);

      // branch mask and checkpoint
      exp_mask = unresolved_mask() & ~resolve_mask;
      if (insert_br_mask[s*`OOE_BRMASK_W+:`OOE_BRMASK_W] != exp_mask)
        error(
            $sformatf(
            "branch mask %h, expected %h", insert_br_mask[s*`OOE_BRMASK_W+:`OOE_BRMASK_W], exp_mask
            ));
      if (e.ctrl) begin
        saw_ctrl = 1;
        op.ckpt  = int'(mop[`OOE_MOP_CKPT_MSB:`OOE_MOP_CKPT_LSB]);
        if (!r_ckpt_valid || op.ckpt != r_ckpt) error("control op checkpoint differs from R");
        if (!bru_write_valid || int'(bru_write_ckpt) != op.ckpt ||
            bru_write_npc != f.dop[`OOE_DOP_NPC_MSB:`OOE_DOP_NPC_LSB])
          error("branch unit table write");
        r_ckpt_valid = 0;
      end
      inflight.push_back(op);
      dispatched++;
    end
    if (!saw_ctrl && bru_write_valid) error("branch unit write without a control op");
    if (d_count != r_count) error($sformatf("%0d ops at D, %0d renamed", d_count, r_count));
    if (steer_check && d_count != 0 && d_count != W) error("steering group split at rename");
    if (r_pending.size() != 0) error("registers popped at R never reached D");
    r_pending.delete();
    if (r_ckpt_valid) error("checkpoint taken at R without a control op at D");
    r_ckpt_valid = 0;
    for (int q = 0; q < 3; q++)
      if (queue_rows(q) > iq_cap[q]) error($sformatf("queue %0d overfilled", q));
  endtask

  task automatic check_rename_stage();
    logic [`OOE_BRMASK_W-1:0] busy;
    int pops = 0;
    int group;
    int skip;
    if ((kill_valid || flush_valid) &&
        (rob_alloc_count != 0 || sb_alloc_valid != 0 || ckpt_take_valid || lq_alloc_count != 0 ||
         sq_alloc_count != 0))
      error("allocation in a recovery cycle");
    // The oldest op in the buffer must be renamed whenever its resources are free and, for a
    // load, store or AMO, its lookup was made.
    group = lookup_group();
    skip = (lookup_match && lookup_hold) ? 0 : group;
    for (int s = 0; s < int'(rob_alloc_count) && s < accepted.size(); s++)
      if (!lookup_match && lookup_needed(accepted[s].dop))
        error("load, store or AMO renamed without its own lookup");
    busy = unresolved_mask();
    if (!kill_valid && !flush_valid && accepted.size() > 0) begin
      expect_t e = expect_of(accepted[0].dop);
      int rd = int'(accepted[0].dop[`OOE_DOP_RD_MSB:`OOE_DOP_RD_LSB]);
      bit needs_reg = !e.no_queue && accepted[0].dop[`OOE_DOP_RD_VALID] && rd != 0;
      bit room = (inflight.size() < rob_cap) && (!needs_reg || model_free_count() > 0) &&
          (!e.load || count_loads() < lq_cap) && (!e.store || count_stores() < sq_cap) &&
          (!e.ctrl || $countones(
          busy
      ) < `OOE_NUM_CKPT);
      case (e.queue)
        0, 1, 2: room = room && queue_rows(e.queue) < iq_cap[e.queue];
        4: room = room && (queue_rows(0) < iq_cap[0] || queue_rows(1) < iq_cap[1]);
        default: ;
      endcase
      room = room && (lookup_match || !lookup_needed(accepted[0].dop));
      if (room && rob_alloc_count == 0) error("oldest op stalled with its resources free");
      if (!room) stall_cycles++;
    end
    if ($countones(busy) == `OOE_NUM_CKPT) ckpt_full_cycles++;
    if (model_free_count() < W) reg_low_cycles++;
    if (kill_valid || flush_valid) begin
      lookup_match = 1;
      lookup_hold  = 0;
    end else begin
      if (lookup_match) lookup_hold = (rob_alloc_count == 0) && (group != 0);
      lookup_match = (int'(rob_alloc_count) == skip);
    end
    r_count  = int'(rob_alloc_count);
    r_loads  = int'(lq_alloc_count);
    r_stores = int'(sq_alloc_count);
    if (inflight.size() + r_count > rob_cap) error("ROB overfilled");
    if (count_loads() + r_loads > lq_cap) error("LQ overfilled");
    if (count_stores() + r_stores > sq_cap) error("SQ overfilled");
    for (int s = 0; s < W; s++) begin
      if (sb_alloc_valid[s]) begin
        int p = int'(sb_alloc_preg[s*`OOE_PREG_W+:`OOE_PREG_W]);
        if (s >= r_count) error("scoreboard allocation outside the renamed prefix");
        if (!free_set[p]) error($sformatf("p%0d popped while not free", p));
        free_set[p] = 0;
        r_pending.push_back(p);
        pops++;
      end
    end
    r_ckpt_valid = ckpt_take_valid;
    r_ckpt = int'(ckpt_take_id);
    if (ckpt_take_valid && (ckpt_take_id >= `OOE_NUM_CKPT || busy[ckpt_take_id]))
      error($sformatf("checkpoint %0d taken while busy", ckpt_take_id));
  endtask

  task automatic apply_events();
    int n;
    // accepted ops
    n = 0;
    for (int s = 0; s < W; s++) if (s_dispatch_valid[s] && s_dispatch_ready[s]) n = s + 1;
    for (int s = 0; s < n; s++) begin
      fetch_t f = pending.pop_front();
      f.accept_cycle = cycle;
      accepted.push_back(f);
    end

    // commits
    for (int s = 0; s < commit_count; s++) begin
      inflight_t op = inflight.pop_front();
      if (op.dst_valid) begin
        retire_map[op.rd]  = op.dst;
        free_set[op.stale] = 1;
      end
      rob_head = (rob_head + 1) % ROB_DEPTH;
      if (op.is_load) lq_head = (lq_head + 1) % `OOE_LQ_DEPTH;
      if (op.is_store) sq_head = (sq_head + 1) % `OOE_SQ_DEPTH;
      committed++;
    end
    if (kill_index >= 0) kill_index -= commit_count;
    if (resolve_index >= 0) resolve_index -= commit_count;

    if (do_flush) begin
      foreach (inflight[i]) begin
        if (inflight[i].dst_valid) free_set[inflight[i].dst] = 1;
        if (inflight[i].is_load) lq_head = (lq_head + 1) % `OOE_LQ_DEPTH;
        if (inflight[i].is_store) sq_head = (sq_head + 1) % `OOE_SQ_DEPTH;
      end
      rob_head = (rob_head + inflight.size()) % ROB_DEPTH;
      inflight.delete();
      rebuild_spec_map();
      drop_front_end(64'h9000_0000 + 64'(urand(0, 4095)) * 64'h100);
      flush_events++;
    end else if (kill_index >= 0) begin
      while (inflight.size() > kill_index + 1) begin
        inflight_t op = inflight.pop_back();
        if (op.dst_valid) free_set[op.dst] = 1;
      end
      inflight[kill_index].resolved = 1;
      rebuild_spec_map();
      drop_front_end(inflight[kill_index].pc + 64'd4);
      killed_events++;
    end else if (resolve_index >= 0) begin
      inflight[resolve_index].resolved = 1;
    end

    // queue rows released
    foreach (inflight[i])
      if (inflight[i].in_queue && inflight[i].release_at <= cycle) inflight[i].in_queue = 0;
  endtask

  task automatic step();
    @(negedge clk);
    drive_inputs();
    #1;
    if (dut_free_count() != model_free_count())
      error($sformatf("free count %0d, model %0d", dut_free_count(), model_free_count()));
    if (kill_valid || flush_valid) begin
      if (rob_write_valid != 0 || bru_write_valid) error("dispatch in a recovery cycle");
      r_count = 0;
      r_ckpt_valid = 0;
    end else begin
      check_dispatch_stage();
    end
    check_rename_stage();
    apply_events();
    check_model_partition();
    foreach (accepted[i]) begin
      if (cycle - accepted[i].accept_cycle > 400) begin
        error("accepted op never dispatched");
        accepted[i].accept_cycle = cycle;
      end
    end
    cycle++;
  endtask

  task automatic quiet_inputs();
    s_dispatch_valid = '0;
    s_dispatch_op = '0;
    flush_valid = 1'b0;
    kill_valid = 1'b0;
    kill_mask = '0;
    kill_ckpt = '0;
    resolve_mask = '0;
    commit_valid = '0;
    commit_rd = '0;
    commit_dst_valid = '0;
    commit_dst_preg = '0;
    commit_stale_preg = '0;
    rob_tail = '0;
    rob_free_count = '0;
    lq_tail = '0;
    sq_tail = '0;
    lq_free_count = '0;
    sq_free_count = '0;
    iq0_free_count = '0;
    iq1_free_count = '0;
    mq_free_count = '0;
    iq0_unissued_count = '0;
    iq1_unissued_count = '0;
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    quiet_inputs();
    s_dispatch_valid = '1;
    repeat (cycles) begin
      #1;
      if (s_dispatch_ready != 0) error("ready raised during reset");
      @(negedge clk);
    end
    rst_n = 1'b1;
    s_dispatch_valid = '0;
    model_reset();
    #1;
    if (s_dispatch_ready != '1) error("not ready in the first cycle after reset");
  endtask

  task automatic default_knobs();
    rob_cap = ROB_DEPTH;
    lq_cap = `OOE_LQ_DEPTH;
    sq_cap = `OOE_SQ_DEPTH;
    iq_cap[0] = 24;
    iq_cap[1] = 24;
    iq_cap[2] = 20;
    pct_branch = 12;
    pct_kill = 3;
    pct_resolve = 20;
    pct_flush = 2;
    pct_commit = 70;
    pct_present = 85;
    reg_span = 7;
    max_release = 6;
    alu_only = 0;
    group_gap = 0;
    steer_check = 0;
  endtask

  // Stop fetching, resolve every branch and retire everything, then the list is full again.
  task automatic drain();
    pct_present = 0;
    pct_kill = 0;
    pct_flush = 0;
    pct_resolve = 100;
    pct_commit = 100;
    repeat (300) step();
    if (inflight.size() != 0 || accepted.size() != 0) error("pipeline did not drain");
    if (dut_free_count() != `OOE_NUM_FREE_PREGS) error("free list not full after draining");
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  int passed;
  int failed;

  task automatic finish_test(input string name, input int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display(
          "PASS %s (%0d dispatched, %0d committed, %0d kills, %0d flushes, %0d resource stalls,",
          name, dispatched, committed, killed_events, flush_events, stall_cycles);
      $display(
          "     %0d cycles with every checkpoint busy, %0d with fewer than %0d free registers)",
          ckpt_full_cycles, reg_low_cycles, W);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  task automatic run_test(input string name, input int seed, input int cycles, input int variant);
    int errors_at_start = errors;
    void'($urandom(seed));
    dispatched = 0;
    committed = 0;
    killed_events = 0;
    flush_events = 0;
    stall_cycles = 0;
    ckpt_full_cycles = 0;
    reg_low_cycles = 0;
    default_knobs();
    case (variant)
      1: begin  // dependences only, no recovery
        pct_kill  = 0;
        pct_flush = 0;
        reg_span  = 3;
      end
      2: begin  // narrow resources
        rob_cap = 10;
        lq_cap = 3;
        sq_cap = 2;
        iq_cap[0] = 3;
        iq_cap[1] = 2;
        iq_cap[2] = 2;
        max_release = 12;
      end
      3: begin  // checkpoint exhaustion: many branches, slow resolution
        pct_branch = 60;
        pct_resolve = 2;
        pct_kill = 1;
        pct_flush = 0;
      end
      4: begin  // heavy recovery
        pct_kill  = 15;
        pct_flush = 20;
        reg_span  = 31;
      end
      5: begin  // register pressure: every op writes a register and retires slowly
        alu_only = 1;
        pct_commit = 8;
        pct_flush = 0;
        reg_span = 31;
        max_release = 30;
      end
      default: ;
    endcase
    apply_reset(2);
    repeat (cycles) step();
    if (variant == 2 && stall_cycles == 0) error("narrow resources never stalled rename");
    if (variant == 3 && ckpt_full_cycles == 0) error("checkpoints never ran out");
    if (variant == 5 && reg_low_cycles == 0) error("free registers never ran low");
    drain();
    finish_test(name, errors_at_start);
  endtask

  task automatic run_reset_test(input int seed);
    int errors_at_start = errors;
    void'($urandom(seed));
    dispatched = 0;
    committed = 0;
    killed_events = 0;
    flush_events = 0;
    stall_cycles = 0;
    ckpt_full_cycles = 0;
    reg_low_cycles = 0;
    default_knobs();
    apply_reset(2);
    for (int round = 0; round < 5; round++) begin
      repeat (urand(20, 200)) step();
      apply_reset(urand(1, 3));
    end
    repeat (300) step();
    drain();
    finish_test("reset_mid_traffic", errors_at_start);
  endtask

  // Full groups of ALU ops four cycles apart, so that dispatch inserts nothing in the two cycles
  // before each rename, under fixed counts of unissued rows.
  task automatic run_steer_test(input int seed);
    int errors_at_start = errors;
    // unissued rows of IQ0 and IQ1, then their row limits
    int phases[8][4] = '{
        '{0, 0, 24, 24},
        '{2, 6, 24, 24},
        '{8, 4, 24, 24},
        '{0, 12, 24, 24},
        '{4, 6, 24, 24},
        '{2, 8, 24, 24},
        '{8, 0, 24, 0},
        '{0, 24, 0, 24}
    };
    void'($urandom(seed));
    dispatched = 0;
    committed = 0;
    killed_events = 0;
    flush_events = 0;
    stall_cycles = 0;
    ckpt_full_cycles = 0;
    reg_low_cycles = 0;
    steered = '{0, 0};
    default_knobs();
    alu_only = 1;
    pct_kill = 0;
    pct_flush = 0;
    pct_resolve = 0;
    pct_commit = 100;
    max_release = 3;
    reg_span = 31;
    apply_reset(2);
    foreach (phases[phase]) begin
      iq0_unissued_count = 6'(phases[phase][0]);
      iq1_unissued_count = 6'(phases[phase][1]);
      iq_cap[0] = phases[phase][2];
      iq_cap[1] = phases[phase][3];
      group_gap = 4;
      steer_check = 1;
      repeat (40) step();
      group_gap = 0;
      pct_present = 0;
      repeat (8) step();
      steer_check = 0;
      pct_present = 85;
    end
    iq0_unissued_count = '0;
    iq1_unissued_count = '0;
    iq_cap[0] = 24;
    iq_cap[1] = 24;
    if (steered[0] == 0 || steered[1] == 0) error("steering test never used one of the queues");
    drain();
    finish_test("steering_by_queue_load", errors_at_start);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    errors = 0;
    cycle  = 0;
    quiet_inputs();
    default_knobs();
    model_reset();
    run_test("dependences", 11, 3000, 1);
    run_test("random_mix_a", 21, 6000, 0);
    run_test("random_mix_b", 22, 6000, 0);
    run_test("narrow_resources", 31, 5000, 2);
    run_test("checkpoint_exhaustion", 41, 5000, 3);
    run_test("heavy_recovery", 51, 5000, 4);
    run_test("register_pressure", 61, 5000, 5);
    run_reset_test(71);
    run_steer_test(81);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "front unit test failed");
    $finish;
  end

endmodule
