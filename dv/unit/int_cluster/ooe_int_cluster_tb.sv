// Self-checking testbench of the integer cluster at its execute-stage inputs.
`include "ooe_defs.vh"

module ooe_int_cluster_tb;

  localparam int NUM_CKPT = `OOE_NUM_CKPT;
  localparam int BUS_MULDIV = 3;
  localparam int DIV_TIMEOUT = 120;
  localparam int NUM_TAGS = 16;

  typedef logic [`OOE_XLEN-1:0] word_t;
  typedef logic [`OOE_BRMASK_W-1:0] mask_t;
  typedef logic [`OOE_MOP_W-1:0] mop_t;
  typedef logic [NUM_TAGS-1:0] tags_t;

  // ------------------------------------------------------------------
  // DUT CONNECTIONS
  // ------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [4:0] raw_valid;
  mop_t raw_mop[5];
  mask_t raw_mask[5];
  word_t raw_src1[5];
  word_t raw_src2[5];
  tags_t raw_vector[5];

  logic [4:0] ex_valid;
  logic [4:0] ex_issued;
  logic [5*`OOE_MOP_W-1:0] ex_mop;
  logic [5*`OOE_BRMASK_W-1:0] ex_br_mask;
  logic [5*`OOE_XLEN-1:0] ex_src1;
  logic [5*`OOE_XLEN-1:0] ex_src2;
  logic [5*NUM_TAGS-1:0] ex_vector;

  // tag pool stand-in: owned tags and the registered broadcast
  tags_t tag_owned;
  tags_t tag_owned_next;
  tags_t tag_clear;
  tags_t tag_misspeculate;

  logic flush_valid;
  logic tb_kill_valid;
  mask_t tb_kill_mask;
  logic kill_valid;
  mask_t kill_mask;
  mask_t resolve_mask;

  logic [3:0] wb_valid;
  logic [3:0] wb_forward;
  logic [4*`OOE_PREG_W-1:0] wb_preg;
  logic [4*`OOE_XLEN-1:0] wb_data;
  logic [3:0] cmpl_valid;
  logic [4*`OOE_ROB_IDX_W-1:0] cmpl_rob;
  logic [3:0] cmpl_exc;
  logic [4*`OOE_CAUSE_W-1:0] cmpl_cause;
  logic [4*`OOE_XLEN-1:0] cmpl_tval;

  logic div_select_valid;
  logic div_inhibit;
  logic div_announce_valid;
  logic [`OOE_PREG_W-1:0] div_announce_preg;

  logic csr_req_valid;
  logic [`OOE_CSR_ADDR_W-1:0] csr_req_addr;
  logic [`OOE_FUNC_W-1:0] csr_req_func;
  word_t csr_req_wdata;
  word_t csr_resp_rdata;
  logic csr_resp_illegal;

  logic bru_write_valid;
  logic [`OOE_CKPT_W-1:0] bru_write_ckpt;
  word_t bru_write_npc;
  // Branch rows are verified before execute in the engine, as modelled here.
  logic [`OOE_NUM_CKPT-1:0] branch_verified = '1;
  logic [`OOE_NUM_CKPT-1:0] branch_reissued = '0;

  logic brk_kill_valid;
  mask_t brk_kill_mask;
  logic [`OOE_CKPT_W-1:0] brk_kill_ckpt;
  logic [`OOE_ROB_IDX_W-1:0] brk_kill_rob;
  word_t brk_redirect_pc;
  mask_t brk_resolve_mask;

  logic m_branch_valid;
  word_t m_branch_pc;
  logic m_branch_taken;
  word_t m_branch_target;
  logic m_branch_mispredict;
  logic [1:0] m_branch_kind;

  always #5 clk = ~clk;

  // The branch unit's broadcast is looped back as the engine top does, and the testbench can
  // add kills of its own. Execute inputs follow the bypass output convention: a vector
  // holding a misspeculating column drops the op, and the vector is already cleared.
  assign kill_valid = brk_kill_valid || tb_kill_valid;
  assign kill_mask = brk_kill_mask | tb_kill_mask;
  assign resolve_mask = brk_resolve_mask;

  for (genvar p = 0; p < 5; p++) begin : g_drive
    assign ex_issued[p] = raw_valid[p];
    assign ex_valid[p] = raw_valid[p] && !flush_valid && !(kill_valid && |(raw_mask[p] & kill_mask)) &&
        !(|(raw_vector[p] & tag_misspeculate));
    assign ex_vector[p*NUM_TAGS+:NUM_TAGS] = raw_vector[p] & ~tag_clear;
    assign ex_mop[p*`OOE_MOP_W+:`OOE_MOP_W] = raw_mop[p];
    assign ex_br_mask[p*`OOE_BRMASK_W+:`OOE_BRMASK_W] = raw_mask[p] & ~resolve_mask;
    assign ex_src1[p*`OOE_XLEN+:`OOE_XLEN] = raw_src1[p];
    assign ex_src2[p*`OOE_XLEN+:`OOE_XLEN] = raw_src2[p];
  end

  // CSR file model
  assign csr_resp_illegal = (csr_req_addr[2:0] == 3'b111);
  assign csr_resp_rdata = {csr_req_addr, 20'h5a5a5, csr_req_addr, 20'h0c3c3} ^ {52'b0, csr_req_addr};

  wire branch_fire_pending;

  ooe_int_cluster dut (.*);

  // ------------------------------------------------------------------
  // REFERENCE MODEL
  // ------------------------------------------------------------------
  function automatic word_t sext32(input logic [31:0] value);
    return {{32{value[31]}}, value};
  endfunction

  function automatic word_t ref_alu(input int func, input bit word, input word_t a, input word_t b);
    word_t r;
    logic [31:0] a32;
    int width;
    int count;
    int sh;
    a32 = a[31:0];
    width = word ? 32 : 64;
    sh = word ? int'(b[4:0]) : int'(b[5:0]);
    r = '0;
    case (func)
      `OOE_ALU_ADD: r = a + b;
      `OOE_ALU_SUB: r = a - b;
      `OOE_ALU_SLL: r = word ? word_t'(a32 << sh) : a << sh;
      `OOE_ALU_SLT: r = word_t'($signed(a) < $signed(b));
      `OOE_ALU_SLTU: r = word_t'(a < b);
      `OOE_ALU_XOR: r = a ^ b;
      `OOE_ALU_SRL: r = word ? word_t'(a32 >> sh) : a >> sh;
      `OOE_ALU_SRA: r = word ? word_t'($signed(a32) >>> sh) : word_t'($signed(a) >>> sh);
      `OOE_ALU_OR: r = a | b;
      `OOE_ALU_AND: r = a & b;
      `OOE_ALU_SH1ADD: r = (a << 1) + b;
      `OOE_ALU_SH2ADD: r = (a << 2) + b;
      `OOE_ALU_SH3ADD: r = (a << 3) + b;
      `OOE_ALU_ADD_UW: r = word_t'(a32) + b;
      `OOE_ALU_SH1ADD_UW: r = (word_t'(a32) << 1) + b;
      `OOE_ALU_SH2ADD_UW: r = (word_t'(a32) << 2) + b;
      `OOE_ALU_SH3ADD_UW: r = (word_t'(a32) << 3) + b;
      `OOE_ALU_SLL_UW: r = word_t'(a32) << b[5:0];
      `OOE_ALU_ANDN: r = a & ~b;
      `OOE_ALU_ORN: r = a | ~b;
      `OOE_ALU_XNOR: r = ~(a ^ b);
      `OOE_ALU_CLZ: begin
        count = 0;
        for (int i = width - 1; i >= 0 && !a[i]; i--) count++;
        r = word_t'(count);
      end
      `OOE_ALU_CTZ: begin
        count = 0;
        for (int i = 0; i < width && !a[i]; i++) count++;
        r = word_t'(count);
      end
      `OOE_ALU_CPOP: begin
        count = 0;
        for (int i = 0; i < width; i++) count += int'(a[i]);
        r = word_t'(count);
      end
      `OOE_ALU_MAX: r = ($signed(a) > $signed(b)) ? a : b;
      `OOE_ALU_MAXU: r = (a > b) ? a : b;
      `OOE_ALU_MIN: r = ($signed(a) < $signed(b)) ? a : b;
      `OOE_ALU_MINU: r = (a < b) ? a : b;
      `OOE_ALU_SEXT_B: r = {{56{a[7]}}, a[7:0]};
      `OOE_ALU_SEXT_H: r = {{48{a[15]}}, a[15:0]};
      `OOE_ALU_ZEXT_H: r = {48'b0, a[15:0]};
      `OOE_ALU_ROL, `OOE_ALU_ROR: begin
        for (int i = 0; i < width; i++) begin
          if (func == `OOE_ALU_ROR) r[i] = a[(i+sh)%width];
          else r[(i+sh)%width] = a[i];
        end
      end
      `OOE_ALU_ORC_B: for (int i = 0; i < 8; i++) r[8*i+:8] = (a[8*i+:8] != 0) ? 8'hff : 8'h00;
      `OOE_ALU_REV8: for (int i = 0; i < 8; i++) r[8*i+:8] = a[8*(7-i)+:8];
      default: r = 'x;
    endcase
    return word ? sext32(r[31:0]) : r;
  endfunction

  function automatic word_t ref_mul(input int func, input bit word, input word_t a, input word_t b);
    logic signed [129:0] sa;
    logic signed [129:0] sb;
    logic signed [129:0] product;
    sa = (func == `OOE_MUL_MULH || func == `OOE_MUL_MULHSU) ? {{66{a[63]}}, a} : {66'b0, a};
    sb = (func == `OOE_MUL_MULH) ? {{66{b[63]}}, b} : {66'b0, b};
    product = sa * sb;
    if (word) return sext32(product[31:0]);
    if (func == `OOE_MUL_MUL) return product[63:0];
    return product[127:64];
  endfunction

  function automatic word_t ref_div(input int func, input bit word, input word_t a, input word_t b);
    bit is_signed = (func == `OOE_DIV_DIV) || (func == `OOE_DIV_REM);
    bit want_rem = (func == `OOE_DIV_REM) || (func == `OOE_DIV_REMU);
    if (word) begin
      logic [31:0] x = a[31:0];
      logic [31:0] y = b[31:0];
      logic [31:0] r;
      if (y == 0) r = want_rem ? x : 32'hffff_ffff;
      else if (is_signed && x == 32'h8000_0000 && y == 32'hffff_ffff) r = want_rem ? 32'h0 : x;
      else if (is_signed)
        r = want_rem ? 32'($signed(x) % $signed(y)) : 32'($signed(x) / $signed(y));
      else r = want_rem ? x % y : x / y;
      return sext32(r);
    end else begin
      word_t r;
      if (b == 0) r = want_rem ? a : '1;
      else if (is_signed && a == {1'b1, 63'b0} && b == '1) r = want_rem ? '0 : a;
      else if (is_signed)
        r = want_rem ? word_t'($signed(a) % $signed(b)) : word_t'($signed(a) / $signed(b));
      else r = want_rem ? a % b : a / b;
      return r;
    end
  endfunction

  // ------------------------------------------------------------------
  // SCOREBOARD STATE
  // ------------------------------------------------------------------
  typedef struct {
    int         bus;
    logic [7:0] rob;
    bit         dst;
    logic [7:0] preg;
    word_t      data;
    bit         exc;
    logic [4:0] cause;
    word_t      tval;
    mask_t      mask;
    tags_t      vector;
    bit         cleared;    // a tag of its vector verified in flight
    longint     due;        // -1 for a divide
    longint     announced;  // divide announcement cycle, -1 before
    int         group;
  } expect_t;

  typedef struct {
    bit         kill;
    int         ckpt;
    logic [7:0] rob;
    word_t      redirect;
    word_t      pc;
    bit         taken;
    word_t      target;
    bit         mispredict;
    logic [1:0] kind;
  } branch_expect_t;

  // pre-generated control op per checkpoint
  typedef struct {
    mop_t  mop;
    word_t src1;
    word_t src2;
    longint written;
    bit    issued;
  } branch_op_t;

  expect_t pending[$];
  branch_expect_t branch_expect;
  bit branch_expect_valid;
  branch_op_t ckpt_op[NUM_CKPT];
  word_t predicted_npc[NUM_CKPT];
  int chain[$];  // live checkpoints, oldest first

  // div select pipeline: select, register read, execute
  bit div_rr_valid[2];
  mop_t div_rr_mop[2];
  mask_t div_rr_mask[2];
  word_t div_rr_src1[2];
  word_t div_rr_src2[2];
  tags_t div_rr_vector[2];
  bit div_outstanding;

  longint cycle;
  logic [7:0] rob_counter;

  // check groups
  localparam int G_ALU = 0, G_ZBA = 1, G_ZBB = 2, G_MUL = 3, G_DIV = 4, G_BRANCH = 5, G_CSR = 6,
                 G_RECOVERY = 7, G_BUS = 8, NUM_GROUPS = 9;
  string group_name[NUM_GROUPS] = '{
      "alu",
      "zba",
      "zbb",
      "mul",
      "div",
      "branch",
      "csr",
      "recovery",
      "muldiv_bus"
  };
  int checks[NUM_GROUPS];
  int errors[NUM_GROUPS];

  // coverage of the corner events
  int cov_div_by_zero, cov_div_overflow, cov_div_killed, cov_div_deferred, cov_mispredict;
  int cov_predicted, cov_misaligned, cov_csr_illegal, cov_flush, cov_word_div, cov_reset;
  int cov_div_no_dst, cov_div_behind_no_dst, cov_div_third_no_dst;

  // misspeculate kills per unit and stage, and ops that went on after a verify
  int cov_spec_alu, cov_spec_mul[3], cov_spec_div_running, cov_spec_div_announced;
  int cov_spec_skip, cov_spec_div_rr, cov_cleared_done;
  function automatic void check(input int group, input bit ok, input string what);
    checks[group]++;
    if (!ok) begin
      errors[group]++;
      if (errors[group] <= 10) $display("ERROR cycle %0d [%s] %s", cycle, group_name[group], what);
    end
  endfunction

  function automatic int alu_group(input int func);
    if (func <= `OOE_ALU_AND) return G_ALU;
    if (func <= `OOE_ALU_SLL_UW) return G_ZBA;
    return G_ZBB;
  endfunction

  // ------------------------------------------------------------------
  // STIMULUS
  // ------------------------------------------------------------------
  word_t corners[] = '{
      64'h0,
      64'h1,
      64'h2,
      64'hffff_ffff_ffff_ffff,
      64'hffff_ffff_ffff_fffe,
      64'h8000_0000_0000_0000,
      64'h7fff_ffff_ffff_ffff,
      64'h0000_0000_8000_0000,
      64'h0000_0000_7fff_ffff,
      64'hffff_ffff_8000_0000,
      64'h0000_0000_ffff_ffff,
      64'h0000_0001_0000_0000,
      64'h8000_0000_0000_0001,
      64'h0000_0000_0000_003f,
      64'h0000_0000_0000_0020,
      64'h0123_4567_89ab_cdef
  };

  function automatic word_t pick_operand();
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2, 3: return corners[$urandom_range(0, corners.size()-1)];
      4: return word_t'($urandom_range(0, 70));
      5: return {32'($urandom), 32'($urandom)} >> $urandom_range(0, 63);
      default: return {32'($urandom), 32'($urandom)};
    endcase
  endfunction

  function automatic bit in_chain(input int c);
    foreach (chain[i]) if (chain[i] == c) return 1'b1;
    return 1'b0;
  endfunction

  function automatic mask_t chain_prefix(input int length);
    mask_t m = '0;
    for (int i = 0; i < length && i < chain.size(); i++) m[chain[i]] = 1'b1;
    return m;
  endfunction

  function automatic mask_t random_mask();
    if (chain.size() == 0 || $urandom_range(0, 3) == 0) return '0;
    return chain_prefix($urandom_range(1, chain.size()));
  endfunction

  function automatic mop_t make_mop(input int opc, input int func, input bit word,
                                    input int src1_sel, input bit src2_sel, input logic [31:0] imm,
                                    input word_t pc);
    mop_t m = '0;
    m[`OOE_MOP_OPC_MSB:`OOE_MOP_OPC_LSB] = opc[`OOE_OPC_W-1:0];
    m[`OOE_MOP_FUNC_MSB:`OOE_MOP_FUNC_LSB] = func[`OOE_FUNC_W-1:0];
    m[`OOE_MOP_WORD] = word;
    m[`OOE_MOP_SRC1_SEL_MSB:`OOE_MOP_SRC1_SEL_LSB] = src1_sel[1:0];
    m[`OOE_MOP_SRC2_SEL] = src2_sel;
    m[`OOE_MOP_DST_VALID] = ($urandom_range(0, 9) != 0);
    m[`OOE_MOP_DST_MSB:`OOE_MOP_DST_LSB] = 8'($urandom_range(1, `OOE_NUM_PREGS - 1));
    m[`OOE_MOP_IMM_MSB:`OOE_MOP_IMM_LSB] = imm;
    m[`OOE_MOP_PC_MSB:`OOE_MOP_PC_LSB] = pc;
    m[`OOE_MOP_ROB_MSB:`OOE_MOP_ROB_LSB] = rob_counter;
    rob_counter++;
    return m;
  endfunction

  function automatic word_t random_pc();
    return {24'b0, 8'($urandom), 30'($urandom), 2'b00};
  endfunction

  function automatic logic [31:0] random_imm();
    case ($urandom_range(
        0, 3
    ))
      0: return 32'(signed'(12'($urandom)));
      1: return {20'($urandom), 12'b0};
      2: return 32'($urandom_range(0, 63));
      default: return 32'($urandom);
    endcase
  endfunction

  function automatic void gen_alu(input int port, input int func, input bit word, input word_t a,
                                  input word_t b);
    int src1_sel = ($urandom_range(0, 7) == 0) ? $urandom_range(0, 2) : `OOE_SRC1_REG;
    bit src2_sel = ($urandom_range(0, 3) == 0);
    raw_valid[port] = 1'b1;
    raw_mop[port] =
        make_mop(`OOE_OPC_ALU, func, word, src1_sel, src2_sel, random_imm(), random_pc());
    raw_mask[port] = random_mask();
    raw_src1[port] = a;
    raw_src2[port] = b;
  endfunction

  function automatic int random_alu_func(output bit word);
    int func = $urandom_range(0, `OOE_ALU_REV8);
    case (func)
      `OOE_ALU_ADD, `OOE_ALU_SUB, `OOE_ALU_SLL, `OOE_ALU_SRL, `OOE_ALU_SRA, `OOE_ALU_CLZ,
      `OOE_ALU_CTZ, `OOE_ALU_CPOP, `OOE_ALU_ROL, `OOE_ALU_ROR:
      word = ($urandom_range(0, 2) == 0);
      default: word = 1'b0;
    endcase
    return func;
  endfunction

  // control op drawn when its checkpoint is allocated, so the prediction can be right or wrong
  function automatic void gen_branch_op(input int ckpt, output word_t predicted);
    int kind = $urandom_range(0, 2);
    int opc = (kind == 0) ? `OOE_OPC_BRANCH : ((kind == 1) ? `OOE_OPC_JAL : `OOE_OPC_JALR);
    int func = 0;
    word_t pc = random_pc();
    logic [31:0] imm;
    word_t a = pick_operand();
    word_t b = ($urandom_range(0, 3) == 0) ? a : pick_operand();
    word_t target;
    word_t actual;
    bit taken;
    if (kind == 0) begin
      case ($urandom_range(
          0, 5
      ))
        0: func = `OOE_BR_BEQ;
        1: func = `OOE_BR_BNE;
        2: func = `OOE_BR_BLT;
        3: func = `OOE_BR_BGE;
        4: func = `OOE_BR_BLTU;
        default: func = `OOE_BR_BGEU;
      endcase
    end
    imm = 32'(signed'(13'($urandom))) & 32'hffff_fffe;
    if ($urandom_range(0, 3) != 0) imm[1] = 1'b0;
    if (kind == 2) begin
      a = {24'b0, 8'($urandom), 32'($urandom)};
      if ($urandom_range(0, 3) != 0) a[1:0] = 2'b00;
    end
    ckpt_op[ckpt].mop = make_mop(opc, func, 1'b0, `OOE_SRC1_REG, `OOE_SRC2_REG, imm, pc);
    ckpt_op[ckpt].src1 = a;
    ckpt_op[ckpt].src2 = b;
    ckpt_op[ckpt].mop[`OOE_MOP_CKPT_MSB:`OOE_MOP_CKPT_LSB] = ckpt[`OOE_CKPT_W-1:0];
    if (kind == 0) ckpt_op[ckpt].mop[`OOE_MOP_DST_VALID] = 1'b0;
    ckpt_op[ckpt].issued = 1'b0;
    resolve_ref(ckpt_op[ckpt].mop, a, b, taken, target, actual);
    case ($urandom_range(
        0, 3
    ))
      0, 1: predicted = actual;
      2: predicted = taken ? pc + 4 : target;
      default: predicted = random_pc();
    endcase
  endfunction

  function automatic void resolve_ref(input mop_t m, input word_t a, input word_t b,
                                      output bit taken, output word_t target, output word_t actual);
    int opc = m[`OOE_MOP_OPC_MSB:`OOE_MOP_OPC_LSB];
    int func = m[`OOE_MOP_FUNC_MSB:`OOE_MOP_FUNC_LSB];
    word_t pc = m[`OOE_MOP_PC_MSB:`OOE_MOP_PC_LSB];
    word_t imm = sext32(m[`OOE_MOP_IMM_MSB:`OOE_MOP_IMM_LSB]);
    case (opc)
      `OOE_OPC_JAL: begin
        taken  = 1;
        target = pc + imm;
      end
      `OOE_OPC_JALR: begin
        taken  = 1;
        target = (a + imm) & ~64'd1;
      end
      default: begin
        target = pc + imm;
        case (func)
          `OOE_BR_BEQ: taken = (a == b);
          `OOE_BR_BNE: taken = (a != b);
          `OOE_BR_BLT: taken = ($signed(a) < $signed(b));
          `OOE_BR_BGE: taken = ($signed(a) >= $signed(b));
          `OOE_BR_BLTU: taken = (a < b);
          default: taken = (a >= b);
        endcase
      end
    endcase
    actual = taken ? target : pc + 4;
  endfunction

  // ------------------------------------------------------------------
  // PER-CYCLE DRIVE AND CHECK
  // ------------------------------------------------------------------
  // mode weights, percent per cycle
  int p_alu, p_mul, p_div, p_branch, p_csr, p_alloc, p_flush, p_div_kill;
  int p_tag, p_resolve, p_victim;  // tagged ops, verifies, targeted misspeculates
  word_t alu_queue_a[$], alu_queue_b[$];
  int alu_queue_func[$];
  bit alu_queue_word[$];
  word_t div_queue_a[$], div_queue_b[$];
  int div_queue_func  [$];
  bit div_queue_word  [$];
  bit div_queue_no_dst[$];

  function automatic tags_t random_vector();
    if ($urandom_range(0, 99) >= p_tag) return '0;
    return tag_owned & tags_t'($urandom) & tags_t'($urandom);
  endfunction

  // One tag of a vector, picked at random.
  function automatic tags_t one_tag(input tags_t vector);
    int picks[$];
    for (int t = 0; t < NUM_TAGS; t++) if (vector[t]) picks.push_back(t);
    if (picks.size() == 0) return '0;
    return tags_t'(1) << picks[$urandom_range(0, picks.size() - 1)];
  endfunction

  // Verifies and misspeculates of owned tags. A targeted misspeculate picks a tag held by an
  // op in flight, so that every stage and the held branch resolution see kills.
  task automatic drive_tags();
    tag_owned = tag_owned_next;
    tag_clear = '0;
    tag_misspeculate = '0;
    if (flush_valid) return;
    if ($urandom_range(0, 99) < p_resolve) begin
      tag_clear = one_tag(tag_owned);
      if (p_victim > 0 && $urandom_range(0, 3) == 0) tag_misspeculate = tag_clear;
    end
    if ($urandom_range(0, 99) < p_victim) begin
      tags_t held[$];
      foreach (pending[i]) if (pending[i].vector != 0) held.push_back(pending[i].vector);
      for (int s = 0; s < 2; s++) if (div_rr_valid[s]) held.push_back(div_rr_vector[s]);
      if (held.size() > 0) begin
        tags_t victim = one_tag(held[$urandom_range(0, held.size() - 1)]);
        tag_clear |= victim;
        tag_misspeculate |= victim;
      end
    end
  endtask

  task automatic drive_cycle();
    int free_ckpt;
    raw_valid = '0;
    bru_write_valid = 1'b0;
    div_select_valid = 1'b0;
    tb_kill_valid = 1'b0;
    tb_kill_mask = '0;
    flush_valid = 1'b0;

    // commit-time flush, also in the cycle of a branch broadcast, which it overrides
    if ($urandom_range(0, 999) < p_flush) begin
      flush_valid = 1'b1;
      cov_flush++;
    end

    drive_tags();

    // kill injected on an unissued branch's checkpoint, mostly while a divide is running
    if (!flush_valid && !brk_kill_valid && brk_resolve_mask == 0 && chain.size() > 0 &&
        $urandom_range(
            0, 999
        ) < p_div_kill) begin
      int victim = $urandom_range(0, chain.size() - 1);
      if (!ckpt_op[chain[victim]].issued) begin
        tb_kill_valid = 1'b1;
        tb_kill_mask[chain[victim]] = 1'b1;
      end
    end

    // ALU0: branches, CSR ops or plain ALU ops
    if (!tb_kill_valid && $urandom_range(0, 99) < p_branch) begin
      foreach (chain[i]) begin
        int c = chain[i];
        if (!ckpt_op[c].issued && ckpt_op[c].written < cycle && !raw_valid[0] && $urandom_range(
                0, 1
            ) == 0) begin
          raw_valid[0] = 1'b1;
          raw_mop[0] = ckpt_op[c].mop;
          raw_mask[0] = chain_prefix(i);
          raw_src1[0] = ckpt_op[c].src1;
          raw_src2[0] = ckpt_op[c].src2;
          ckpt_op[c].issued = 1'b1;
        end
      end
    end
    if (!raw_valid[0] && $urandom_range(0, 99) < p_csr) begin
      int func;
      case ($urandom_range(
          0, 5
      ))
        0: func = `OOE_CSR_RW;
        1: func = `OOE_CSR_RS;
        2: func = `OOE_CSR_RC;
        3: func = `OOE_CSR_RWI;
        4: func = `OOE_CSR_RSI;
        default: func = `OOE_CSR_RCI;
      endcase
      raw_valid[0] = 1'b1;
      raw_mop[0] = make_mop(
          `OOE_OPC_CSR,
          func,
          1'b0,
          `OOE_SRC1_REG,
          `OOE_SRC2_IMM,
          32'($urandom_range(
              0, 4095
          )),
          random_pc()
      );
      raw_mop[0][`OOE_MOP_SRC1_MSB:`OOE_MOP_SRC1_LSB] = 8'($urandom_range(0, 31));
      raw_mask[0] = '0;
      raw_src1[0] = pick_operand();
      raw_src2[0] = pick_operand();
    end

    // ALU ports P0, P2 and P3 from the directed queue first
    for (int port = 0; port < 4; port++) begin
      if (port == 1 || raw_valid[port]) continue;
      if (alu_queue_a.size() > 0) begin
        gen_alu(port, alu_queue_func.pop_front(), alu_queue_word.pop_front(),
                alu_queue_a.pop_front(), alu_queue_b.pop_front());
      end else if ($urandom_range(0, 99) < p_alu) begin
        bit word;
        int func = random_alu_func(word);
        gen_alu(port, func, word, pick_operand(), pick_operand());
      end
    end

    // multiplier
    if ($urandom_range(0, 99) < p_mul) begin
      int func = $urandom_range(0, 3);
      bit word = (func == `OOE_MUL_MUL) && ($urandom_range(0, 2) == 0);
      raw_valid[1] = 1'b1;
      raw_mop[1] =
          make_mop(`OOE_OPC_MUL, func, word, `OOE_SRC1_REG, `OOE_SRC2_REG, 32'b0, random_pc());
      raw_mask[1] = random_mask();
      raw_src1[1] = pick_operand();
      raw_src2[1] = pick_operand();
    end

    // Divider: present the op selected two cycles ago, then maybe select another. The select
    // is reported only for a divide with a destination, as the issue queue does, and
    // div_inhibit alone holds it back.
    raw_vector[4] = '0;
    if (div_rr_valid[1]) begin
      raw_valid[4]  = 1'b1;
      raw_mop[4]    = div_rr_mop[1];
      raw_mask[4]   = div_rr_mask[1];
      raw_src1[4]   = div_rr_src1[1];
      raw_src2[4]   = div_rr_src2[1];
      raw_vector[4] = div_rr_vector[1];
    end
    div_rr_valid[1]  = div_rr_valid[0];
    div_rr_mop[1]    = div_rr_mop[0];
    div_rr_mask[1]   = div_rr_mask[0];
    div_rr_src1[1]   = div_rr_src1[0];
    div_rr_src2[1]   = div_rr_src2[0];
    div_rr_vector[1] = div_rr_vector[0];
    div_rr_valid[0] = 1'b0;
    if (!div_inhibit && !flush_valid && p_div > 0 &&
        (div_queue_a.size() > 0 || $urandom_range(
            0, 99
        ) < p_div)) begin
      int func;
      bit word;
      bit no_dst;
      word_t a;
      word_t b;
      no_dst = 1'b0;
      if (div_queue_a.size() > 0) begin
        func = div_queue_func.pop_front();
        word = div_queue_word.pop_front();
        no_dst = div_queue_no_dst.pop_front();
        a = div_queue_a.pop_front();
        b = div_queue_b.pop_front();
      end else begin
        func = $urandom_range(0, 3);
        word = $urandom_range(0, 1);
        a = pick_operand();
        b = ($urandom_range(0, 5) == 0) ? word_t'(0) : pick_operand();
      end
      div_rr_mop[0] =
          make_mop(`OOE_OPC_DIV, func, word, `OOE_SRC1_REG, `OOE_SRC2_REG, 32'b0, random_pc());
      if (no_dst) div_rr_mop[0][`OOE_MOP_DST_VALID] = 1'b0;
      div_select_valid = div_rr_mop[0][`OOE_MOP_DST_VALID];
      if (div_rr_valid[1] && !div_rr_mop[1][`OOE_MOP_DST_VALID]) cov_div_behind_no_dst++;
      if (no_dst && raw_valid[4] && !raw_mop[4][`OOE_MOP_DST_VALID] && div_rr_valid[1] &&
          !div_rr_mop[1][`OOE_MOP_DST_VALID])
        cov_div_third_no_dst++;
      div_rr_valid[0] = 1'b1;
      div_rr_mask[0]  = random_mask();
      div_rr_src1[0]  = a;
      div_rr_src2[0]  = b;
      // the queue takes the row vector as cleared by the select cycle
      div_rr_vector[0] = random_vector() & ~tag_clear;
    end

    // ALU and multiplier vectors. CSR ops are head-only, and a branch row is verified by its
    // execute cycle as in the engine, so neither holds a tag here.
    for (int port = 0; port < 4; port++) begin
      raw_vector[port] = '0;
      if (raw_valid[port] && raw_mop[port][`OOE_MOP_OPC_MSB:`OOE_MOP_OPC_LSB] inside
          {`OOE_OPC_ALU, `OOE_OPC_MUL})
        raw_vector[port] = random_vector();
    end

    // checkpoint allocation at dispatch, not in a recovery cycle
    free_ckpt = -1;
    for (int c = 0; c < NUM_CKPT; c++) if (!in_chain(c) && free_ckpt < 0) free_ckpt = c;
    if (free_ckpt >= 0 && !flush_valid && !kill_valid && $urandom_range(0, 99) < p_alloc) begin
      word_t predicted;
      gen_branch_op(free_ckpt, predicted);
      ckpt_op[free_ckpt].written = cycle;
      bru_write_valid = 1'b1;
      bru_write_ckpt = free_ckpt[`OOE_CKPT_W-1:0];
      bru_write_npc = predicted;
      predicted_npc[free_ckpt] = predicted;
      chain.push_back(free_ckpt);
    end
  endtask

  function automatic void record_issue();
    for (int port = 0; port < 5; port++) begin
      expect_t e;
      mop_t m;
      int opc;
      int func;
      bit word;
      word_t a;
      word_t b;
      if (!ex_valid[port]) continue;
      m = raw_mop[port];
      opc = m[`OOE_MOP_OPC_MSB:`OOE_MOP_OPC_LSB];
      func = m[`OOE_MOP_FUNC_MSB:`OOE_MOP_FUNC_LSB];
      word = m[`OOE_MOP_WORD];
      e.bus = (port == 1 || port == 4) ? BUS_MULDIV : ((port == 0) ? 0 : port - 1);
      e.rob = m[`OOE_MOP_ROB_MSB:`OOE_MOP_ROB_LSB];
      e.dst = m[`OOE_MOP_DST_VALID];
      e.preg = m[`OOE_MOP_DST_MSB:`OOE_MOP_DST_LSB];
      e.exc = 0;
      e.cause = 0;
      e.tval = 0;
      e.mask = ex_br_mask[port*`OOE_BRMASK_W+:`OOE_BRMASK_W];
      e.vector = ex_vector[port*NUM_TAGS+:NUM_TAGS];
      e.cleared = |(raw_vector[port] & tag_clear);
      e.due = cycle + 1;
      e.announced = -1;
      case (opc)
        `OOE_OPC_ALU: begin
          case (m[`OOE_MOP_SRC1_SEL_MSB:`OOE_MOP_SRC1_SEL_LSB])
            `OOE_SRC1_PC: a = m[`OOE_MOP_PC_MSB:`OOE_MOP_PC_LSB];
            `OOE_SRC1_ZERO: a = '0;
            default: a = raw_src1[port];
          endcase
          b = m[`OOE_MOP_SRC2_SEL] ? sext32(m[`OOE_MOP_IMM_MSB:`OOE_MOP_IMM_LSB]) : raw_src2[port];
          e.data = ref_alu(func, word, a, b);
          e.group = alu_group(func);
        end
        `OOE_OPC_MUL: begin
          e.data  = ref_mul(func, word, raw_src1[port], raw_src2[port]);
          e.due   = cycle + 3;
          e.group = G_MUL;
        end
        `OOE_OPC_DIV: begin
          e.data  = ref_div(func, word, raw_src1[port], raw_src2[port]);
          e.due   = -1;
          e.group = G_DIV;
          if ((word ? raw_src2[port][31:0] == 0 : raw_src2[port] == 0)) cov_div_by_zero++;
          if (func == `OOE_DIV_DIV || func == `OOE_DIV_REM) begin
            if (word ? (raw_src1[port][31:0] == 32'h8000_0000 && raw_src2[port][31:0] == '1) :
                (raw_src1[port] == {1'b1, 63'b0} && raw_src2[port] == '1))
              cov_div_overflow++;
          end
          if (word) cov_word_div++;
          if (!e.dst) cov_div_no_dst++;
          div_outstanding = 1'b1;
        end
        `OOE_OPC_CSR: begin
          bit immediate = func >= `OOE_CSR_RWI;
          word_t wdata = immediate ? word_t'(m[`OOE_MOP_SRC1_LSB+:5]) : raw_src1[port];
          logic [11:0] addr = m[`OOE_MOP_IMM_LSB+:12];
          check(G_CSR,
                csr_req_valid && csr_req_addr == addr && csr_req_func == func &&
                csr_req_wdata == wdata,
                $sformatf("csr request addr %h func %0d wdata %h", addr, func, wdata));
          e.exc   = (addr[2:0] == 3'b111);
          e.cause = `OOE_EXC_ILLEGAL;
          e.data  = {addr, 20'h5a5a5, addr, 20'h0c3c3} ^ {52'b0, addr};
          e.group = G_CSR;
          if (e.exc) cov_csr_illegal++;
        end
        default: begin
          bit taken;
          word_t target;
          word_t actual;
          int ckpt = m[`OOE_MOP_CKPT_MSB:`OOE_MOP_CKPT_LSB];
          word_t predicted = predicted_npc[ckpt];
          resolve_ref(m, raw_src1[port], raw_src2[port], taken, target, actual);
          e.data = m[`OOE_MOP_PC_MSB:`OOE_MOP_PC_LSB] + 4;
          e.group = G_BRANCH;
          e.exc = taken && (target[1:0] != 0);
          e.cause = `OOE_EXC_INSN_MISALIGNED;
          e.tval = target;
          branch_expect_valid = 1'b1;
          branch_expect.kill = (actual != predicted) && !e.exc;
          branch_expect.ckpt = ckpt;
          branch_expect.rob = e.rob;
          branch_expect.redirect = actual;
          branch_expect.pc = m[`OOE_MOP_PC_MSB:`OOE_MOP_PC_LSB];
          branch_expect.taken = taken;
          branch_expect.target = target;
          branch_expect.mispredict = (actual != predicted);
          branch_expect.kind = (opc == `OOE_OPC_BRANCH) ? 2'd0 : ((opc == `OOE_OPC_JAL) ? 2'd1 : 2'd2);
          if (e.exc) cov_misaligned++;
          else if (branch_expect.kill) cov_mispredict++;
          else cov_predicted++;
        end
      endcase
      if (e.exc) e.dst = 0;
      pending.push_back(e);
    end

    if (!(ex_valid[0] && raw_mop[0][`OOE_MOP_OPC_MSB:`OOE_MOP_OPC_LSB] == `OOE_OPC_CSR))
      check(G_CSR, !csr_req_valid, "csr request without a CSR op");
  endfunction

  function automatic bit killed(input mask_t mask);
    return flush_valid || (kill_valid && |(mask & kill_mask));
  endfunction

  function automatic void check_cycle();
    bit seen[4] = '{0, 0, 0, 0};
    branch_expect_t be;
    bit be_valid;

    // branch broadcast due this cycle
    be = branch_expect;
    be_valid = branch_expect_valid && !flush_valid;
    branch_expect_valid = 1'b0;
    if (be_valid) begin
      check(G_BRANCH,
            m_branch_valid && m_branch_pc == be.pc && m_branch_taken == be.taken &&
            m_branch_target == be.target && m_branch_mispredict == be.mispredict &&
            m_branch_kind == be.kind,
            "m_branch report");
      if (be.kill)
        check(G_BRANCH,
              brk_kill_valid && brk_kill_mask == (mask_t'(1) << be.ckpt) &&
              brk_kill_ckpt == be.ckpt && brk_kill_rob == be.rob && brk_redirect_pc == be.redirect &&
              brk_resolve_mask == 0,
              $sformatf("kill of checkpoint %0d", be.ckpt));
      else
        check(G_BRANCH, !brk_kill_valid && brk_resolve_mask == (mask_t'(1) << be.ckpt), $sformatf(
              "resolve of checkpoint %0d", be.ckpt));
    end else begin
      check(G_BRANCH, !m_branch_valid && !brk_kill_valid && brk_resolve_mask == 0,
            "branch broadcast without a branch");
    end

    // in-flight ops die by this cycle's kill, flush or misspeculate
    for (int i = pending.size() - 1; i >= 0; i--) begin
      if (!killed(pending[i].mask) && |(pending[i].vector & tag_misspeculate)) begin
        expect_t e = pending[i];
        if (e.due < 0) begin
          if (!e.dst) cov_spec_skip++;
          else if (e.announced < 0) cov_spec_div_running++;
          else cov_spec_div_announced++;
          div_outstanding = 1'b0;
        end else if (e.bus == BUS_MULDIV) begin
          cov_spec_mul[2-int'(e.due-cycle)]++;
        end else begin
          cov_spec_alu++;
        end
        checks[G_RECOVERY]++;
        pending.delete(i);
      end else if (killed(pending[i].mask)) begin
        if (pending[i].due < 0) begin
          cov_div_killed += (pending[i].announced < 0 && !flush_valid);
          div_outstanding = 1'b0;
        end
        checks[G_RECOVERY]++;
        pending.delete(i);
      end
    end

    // divider announcement
    if (div_announce_valid) begin
      bit found = 0;
      foreach (pending[i]) begin
        if (pending[i].due < 0 && pending[i].dst && pending[i].announced < 0) begin
          found = 1;
          pending[i].announced = cycle;
          check(G_BUS, pending[i].dst && pending[i].preg == div_announce_preg, "announced preg");
        end
      end
      check(G_BUS, found, "announcement without a divide in flight");
    end

    // completions
    for (int bus = 0; bus < 4; bus++) begin
      int match = -1;
      if (!cmpl_valid[bus]) continue;
      // an op of fixed latency due now comes first, then the divide by its ROB index
      foreach (pending[i])
      if (match < 0 && pending[i].bus == bus && pending[i].due == cycle) match = i;
      foreach (pending[i])
      if (match < 0 && pending[i].bus == bus && pending[i].due < 0 && pending[i].rob == cmpl_rob[bus*8+:8])
        match = i;
      for (int i = match; i >= 0 && i < pending.size(); i++) begin
        expect_t e = pending[i];
        seen[bus] = 1;
        check(e.group,
              cmpl_rob[bus*8+:8] == e.rob && cmpl_exc[bus] == e.exc &&
              (!e.exc || (cmpl_cause[bus*5+:5] == e.cause && cmpl_tval[bus*64+:64] == e.tval)),
              $sformatf("completion bus %0d rob %0d", bus, e.rob));
        check(e.group, wb_valid[bus] == e.dst, $sformatf("write enable bus %0d rob %0d", bus, e.rob
              ));
        if (e.dst)
          check(
              e.group, wb_preg[bus*8+:8] == e.preg && wb_data[bus*64+:64] == e.data, $sformatf(
              "result bus %0d rob %0d: got %h expected %h", bus, e.rob, wb_data[bus*64+:64], e.data
              ));
        if (e.cleared) cov_cleared_done++;
        if (e.due < 0) begin
          if (e.dst)
            check(G_BUS, e.announced == cycle - 2, $sformatf(
                  "divide written %0d cycles after announcement", cycle - e.announced));
          div_outstanding = 1'b0;
        end
        pending.delete(i);
        break;
      end
      if (!seen[bus]) check(G_RECOVERY, 0, $sformatf("unexpected completion on bus %0d", bus));
    end

    // nothing overdue
    for (int i = pending.size() - 1; i >= 0; i--) begin
      expect_t e = pending[i];
      bit late = (e.due >= 0 && e.due <= cycle) || (e.due < 0 && e.announced >= 0 &&
                                                     e.announced <= cycle - 2);
      if (late) begin
        check(e.group, 0, $sformatf("missing completion bus %0d rob %0d", e.bus, e.rob));
        pending.delete(i);
      end
    end

    if (dut.u_divider.result_in_time && !dut.u_divider.announced_reg && ex_valid[1])
      cov_div_deferred++;

    // checkpoint chain follows the broadcasts
    if (flush_valid) begin
      chain.delete();
      div_rr_valid[0] = 0;
      div_rr_valid[1] = 0;
    end else if (kill_valid) begin
      for (int i = 0; i < chain.size(); i++) begin
        if (kill_mask[chain[i]]) begin
          while (chain.size() > i) void'(chain.pop_back());
          break;
        end
      end
      for (int s = 0; s < 2; s++) if (|(div_rr_mask[s] & kill_mask)) div_rr_valid[s] = 0;
    end
    for (int i = 0; i < chain.size(); i++) begin
      if (resolve_mask[chain[i]]) begin
        chain.delete(i);
        break;
      end
    end
    foreach (pending[i]) pending[i].mask &= ~resolve_mask;
    for (int s = 0; s < 2; s++) div_rr_mask[s] &= ~resolve_mask;

    // Vectors in flight: the divide in register read is dropped by the queue, and every
    // vector loses the cleared columns. The selected divide's vector is already cleared.
    if (div_rr_valid[1] && |(div_rr_vector[1] & tag_misspeculate)) begin
      div_rr_valid[1] = 1'b0;
      cov_spec_div_rr++;
    end
    foreach (pending[i]) begin
      if (|(pending[i].vector & tag_clear)) pending[i].cleared = 1'b1;
      pending[i].vector &= ~tag_clear;
    end
    div_rr_vector[1] &= ~tag_clear;

    // tag pool: cleared tags are free from the next cycle, a flush frees every tag, and
    // new tags are granted only from tags that were free this cycle
    if (flush_valid) tag_owned_next = '0;
    else tag_owned_next = (tag_owned & ~tag_clear) |
        (($urandom_range(0, 99) < 30) ? one_tag(~tag_owned) : '0);
  endfunction

  // ------------------------------------------------------------------
  // PHASES
  // ------------------------------------------------------------------
  task automatic run_cycles(input int n);
    repeat (n) begin
      @(posedge clk);
      #1;
      cycle++;
      drive_cycle();
      #4;
      check_cycle();
      record_issue();
    end
  endtask

  // Reset in the middle of traffic, then an op in the first cycle after reset. Flops are
  // cleared at the first edge in reset, so the outputs are checked from the second cycle on.
  task automatic reset_in_traffic();
    @(posedge clk);
    #1;
    cycle++;
    rst_n = 1'b0;
    raw_valid = '0;
    div_select_valid = 1'b0;
    bru_write_valid = 1'b0;
    flush_valid = 1'b0;
    tb_kill_valid = 1'b0;
    tb_kill_mask = '0;
    tag_clear = '0;
    tag_misspeculate = '0;
    tag_owned = '0;
    tag_owned_next = '0;
    repeat (2) begin
      @(posedge clk);
      #5;
      cycle++;
      check(G_RECOVERY,
            wb_valid == 0 && cmpl_valid == 0 && !div_announce_valid && !div_inhibit &&
            !brk_kill_valid && brk_resolve_mask == 0 && !m_branch_valid && !csr_req_valid,
            "output valid during reset");
    end
    pending.delete();
    chain.delete();
    div_rr_valid[0] = 1'b0;
    div_rr_valid[1] = 1'b0;
    branch_expect_valid = 1'b0;
    cov_reset++;
    @(posedge clk);
    #1;
    cycle++;
    rst_n = 1'b1;
    drive_cycle();
    #4;
    check_cycle();
    record_issue();
  endtask

  task automatic set_tags(input int tag, input int resolve, input int victim);
    p_tag = tag;
    p_resolve = resolve;
    p_victim = victim;
  endtask

  task automatic set_mode(input int alu, input int mul, input int div, input int branch,
                          input int csr, input int alloc, input int flush, input int div_kill);
    p_alu = alu;
    p_mul = mul;
    p_div = div;
    p_branch = branch;
    p_csr = csr;
    p_alloc = alloc;
    p_flush = flush;
    p_div_kill = div_kill;
  endtask

  task automatic drain();
    set_mode(0, 0, 0, 0, 0, 0, 0, 0);
    run_cycles(DIV_TIMEOUT);
    foreach (pending[i])
      check(pending[i].group, 0, $sformatf("op rob %0d never completed", pending[i].rob));
    pending.delete();
  endtask

  // HELD RESOLUTIONS ACROSS A FLUSH
  // One cycle of the directed tests below: quiet inputs, then the given flush,
  // verifies and op on ALU0.
  task automatic held_step(input bit flush, input logic [`OOE_NUM_CKPT-1:0] verified,
                           input int ckpt, input mask_t mask);
    @(posedge clk);
    #1;
    cycle++;
    raw_valid = '0;
    raw_vector[0] = '0;
    bru_write_valid = 1'b0;
    div_select_valid = 1'b0;
    tb_kill_valid = 1'b0;
    tb_kill_mask = '0;
    tag_clear = '0;
    tag_misspeculate = '0;
    flush_valid = flush;
    branch_verified = verified;
    if (ckpt >= 0) begin
      raw_valid[0] = 1'b1;
      raw_mop[0] = ckpt_op[ckpt].mop;
      raw_mask[0] = mask;
      raw_src1[0] = ckpt_op[ckpt].src1;
      raw_src2[0] = ckpt_op[ckpt].src2;
    end
    #4;
  endtask

  // Writes the prediction of a checkpoint with the branch's own next pc, so it resolves.
  task automatic held_write(input int ckpt);
    word_t predicted;
    bit taken;
    word_t target;
    word_t actual;
    held_step(1'b0, '0, -1, '0);
    gen_branch_op(ckpt, predicted);
    resolve_ref(ckpt_op[ckpt].mop, ckpt_op[ckpt].src1, ckpt_op[ckpt].src2, taken, target, actual);
    bru_write_valid = 1'b1;
    bru_write_ckpt = ckpt[`OOE_CKPT_W-1:0];
    bru_write_npc = actual;
  endtask

  function automatic void held_quiet(input string what);
    check(G_BRANCH, !m_branch_valid && !brk_kill_valid && brk_resolve_mask == 0 &&
          !branch_fire_pending, what);
  endfunction

  // Branches on checkpoints 0 and 1 execute before their rows are verified and are held.
  // A flush then comes either in the cycle after both rows were verified together, when
  // checkpoint 0 has fired and checkpoint 1 still waits for its turn, or in the cycle of
  // the verify itself. The flush masks the broadcast of its own cycle and drops every held
  // resolution, so nothing is broadcast after it, also before dispatch writes the
  // checkpoints again.
  task automatic held_branch_flush();
    for (int late = 0; late < 2; late++) begin
      held_step(1'b1, '0, -1, '0);
      held_write(0);
      held_write(1);
      held_step(1'b0, '0, 0, '0);
      held_step(1'b0, '0, 1, mask_t'(1));
      held_step(1'b0, '0, -1, '0);
      check(G_BRANCH, branch_fire_pending == 1'b0 && !m_branch_valid,
            "held branches fire before their rows are verified");
      if (late == 0) begin
        held_step(1'b0, 2'b11, -1, '0);
        held_step(1'b1, 2'b11, -1, '0);
        check(G_BRANCH, branch_fire_pending, "no held branch waits to fire at the flush");
      end else begin
        held_step(1'b1, 2'b11, -1, '0);
        held_quiet("held branch fires in the cycle of a flush");
      end
      repeat (8) begin
        held_step(1'b0, '0, -1, '0);
        held_quiet("held branch fires after a flush");
      end
    end
    flush_valid = 1'b0;
    branch_verified = '1;
    chain.delete();
    pending.delete();
    branch_expect_valid = 1'b0;
    tag_owned = '0;
    tag_owned_next = '0;
  endtask

  int seed;
  int total_passed;
  int total_failed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    raw_valid = '0;
    for (int p = 0; p < 5; p++) begin
      raw_mop[p]  = '0;
      raw_mask[p] = '0;
      raw_src1[p] = '0;
      raw_src2[p] = '0;
      raw_vector[p] = '0;
    end
    div_rr_vector[0] = '0;
    div_rr_vector[1] = '0;
    tag_owned = '0;
    tag_owned_next = '0;
    tag_clear = '0;
    tag_misspeculate = '0;
    set_tags(0, 0, 0);
    flush_valid = 0;
    tb_kill_valid = 0;
    tb_kill_mask = '0;
    div_select_valid = 0;
    bru_write_valid = 0;
    bru_write_ckpt = '0;
    bru_write_npc = '0;
    cycle = 0;
    rob_counter = 0;
    set_mode(0, 0, 0, 0, 0, 0, 0, 0);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // directed corners: every ALU function, both forms, over the corner operand pairs
    for (int func = 0; func <= `OOE_ALU_REV8; func++) begin
      for (int word = 0; word < 2; word++) begin
        if (word && !(func inside {`OOE_ALU_ADD, `OOE_ALU_SUB, `OOE_ALU_SLL, `OOE_ALU_SRL,
                                   `OOE_ALU_SRA, `OOE_ALU_CLZ, `OOE_ALU_CTZ, `OOE_ALU_CPOP,
                                   `OOE_ALU_ROL, `OOE_ALU_ROR}))
          continue;
        foreach (corners[i]) begin
          foreach (corners[j]) begin
            alu_queue_func.push_back(func);
            alu_queue_word.push_back(word);
            alu_queue_a.push_back(corners[i]);
            alu_queue_b.push_back(corners[j]);
          end
        end
      end
    end

    // directed corners: every divide form over the corner operand pairs
    for (int func = 0; func < 4; func++) begin
      for (int word = 0; word < 2; word++) begin
        foreach (corners[i]) begin
          foreach (corners[j]) begin
            if ($urandom_range(0, 3) != 0 && j > 3) continue;
            div_queue_func.push_back(func);
            div_queue_word.push_back(word);
            div_queue_no_dst.push_back(1'b0);
            div_queue_a.push_back(corners[i]);
            div_queue_b.push_back(corners[j]);
          end
        end
      end
    end

    set_mode(0, 60, 0, 0, 0, 0, 0, 0);
    while (alu_queue_a.size() > 0) run_cycles(1);
    drain();
    set_mode(0, 50, 100, 0, 0, 0, 0, 0);
    while (div_queue_a.size() > 0) run_cycles(1);
    drain();

    // a divide to x0 with a divide selected right behind it, also under dense multiplies
    for (int mul = 0; mul <= 90; mul += 45) begin
      for (int i = 0; i < 20; i++) begin
        div_queue_func.push_back(`OOE_DIV_DIVU);
        div_queue_word.push_back(1'b0);
        div_queue_no_dst.push_back(1'b1);
        div_queue_a.push_back(64'h8000_0000);
        div_queue_b.push_back(64'd13);
        div_queue_func.push_back(`OOE_DIV_REM);
        div_queue_word.push_back(1'b0);
        div_queue_no_dst.push_back(1'b0);
        div_queue_a.push_back(64'h7fff_ffff);
        div_queue_b.push_back(64'h1_0000_0000);
      end
      set_mode(0, mul, 100, 0, 0, 0, 0, 0);
      while (div_queue_a.size() > 0) run_cycles(1);
      drain();
    end

    // three divides to x0 in a row, then one with a destination, so the queue fills
    for (int mul = 0; mul <= 90; mul += 45) begin
      for (int i = 0; i < 20; i++) begin
        for (int k = 0; k < 4; k++) begin
          div_queue_func.push_back((k == 3) ? `OOE_DIV_DIV : `OOE_DIV_REMU);
          div_queue_word.push_back(k == 1);
          div_queue_no_dst.push_back(k != 3);
          div_queue_a.push_back(64'hffff_ffff_0000_0007 + 64'(k));
          div_queue_b.push_back(64'd5 + 64'(i));
        end
      end
      set_mode(0, mul, 100, 0, 0, 0, 0, 0);
      while (div_queue_a.size() > 0) run_cycles(1);
      drain();
    end

    // branches with right and wrong predictions, no other traffic
    set_mode(0, 0, 0, 60, 0, 50, 0, 0);
    run_cycles(4000);
    drain();
    held_branch_flush();

    // mixed traffic with kills, flushes and CSR ops
    set_mode(70, 50, 40, 40, 5, 30, 3, 20);
    run_cycles(60000);
    drain();

    // The same traffic with tagged ops, verifies and misspeculates aimed at ops in flight.
    set_tags(40, 10, 4);
    set_mode(70, 50, 40, 40, 5, 30, 3, 20);
    run_cycles(40000);
    drain();

    // long divides under multiplies, most of them tagged, so misspeculates land mid-division
    set_tags(80, 15, 3);
    set_mode(20, 70, 100, 10, 0, 10, 0, 0);
    run_cycles(20000);
    drain();

    // verifies only, every tagged op must complete
    set_tags(60, 20, 0);
    for (int i = 0; i < 40; i++) begin
      div_queue_func.push_back(`OOE_DIV_DIVU);
      div_queue_word.push_back(1'b0);
      div_queue_no_dst.push_back(1'b0);
      div_queue_a.push_back(64'hffff_ffff_ffff_fff0);
      div_queue_b.push_back(64'd3);
    end
    set_mode(60, 50, 100, 30, 0, 30, 0, 0);
    while (div_queue_a.size() > 0) run_cycles(1);
    run_cycles(2000);
    drain();
    set_tags(40, 10, 3);

    // resets in the middle of mixed traffic
    repeat (20) begin
      run_cycles($urandom_range(20, 300));
      reset_in_traffic();
    end
    run_cycles(200);
    drain();

    // dense multiplies against a stream of divides
    set_mode(30, 90, 100, 20, 0, 20, 0, 5);
    run_cycles(20000);
    drain();

    // coverage goals, a goal that was not reached fails
    check(G_DIV, cov_div_by_zero > 0, "no divide by zero");
    check(G_DIV, cov_div_overflow > 0, "no signed overflow divide");
    check(G_DIV, cov_word_div > 0, "no word divide");
    check(G_RECOVERY, cov_div_killed > 0, "no divide killed in flight");
    check(G_RECOVERY, cov_flush > 0, "no flush");
    check(G_RECOVERY, cov_reset > 0, "no reset in traffic");
    check(G_BUS, cov_div_deferred > 0, "divider never yielded to the multiplier");
    check(G_BUS, cov_div_no_dst > 0 && cov_div_behind_no_dst > 0,
          "no divide selected right behind a divide to x0");
    check(G_BUS, cov_div_third_no_dst > 0, "no three divides to x0 selected in a row");
    check(G_BRANCH, cov_mispredict > 0 && cov_predicted > 0 && cov_misaligned > 0,
          "branch outcomes not all seen");
    check(G_CSR, cov_csr_illegal > 0, "no illegal CSR access");
    check(G_RECOVERY, cov_spec_alu > 0, "no ALU op killed by a misspeculate");
    check(G_RECOVERY, cov_spec_mul[0] > 0 && cov_spec_mul[1] > 0 && cov_spec_mul[2] > 0,
          "multiplier stages not all killed by a misspeculate");
    check(G_RECOVERY, cov_spec_div_running > 0, "no divide killed by a misspeculate mid-division");
    check(G_RECOVERY, cov_spec_div_announced > 0,
          "no divide killed by a misspeculate after its announcement");
    check(G_RECOVERY, cov_spec_skip > 0, "no divide to x0 killed by a misspeculate");
    check(G_RECOVERY, cov_spec_div_rr > 0, "no divide dropped in register read");
    check(G_RECOVERY, cov_cleared_done > 0, "no op completed after a verify in flight");

    $display("coverage: div_by_zero %0d overflow %0d word %0d killed %0d deferred %0d",
             cov_div_by_zero, cov_div_overflow, cov_word_div, cov_div_killed, cov_div_deferred);
    $display("coverage: div_no_dst %0d div_behind_no_dst %0d div_third_no_dst %0d",
             cov_div_no_dst, cov_div_behind_no_dst, cov_div_third_no_dst);
    $display("coverage: predicted %0d mispredicted %0d misaligned %0d csr_illegal %0d flush %0d",
             cov_predicted, cov_mispredict, cov_misaligned, cov_csr_illegal, cov_flush);
    $display(
        "misspeculate kills: alu %0d mul %0d/%0d/%0d div running %0d announced %0d x0 %0d rr %0d, verified and done %0d",
        cov_spec_alu, cov_spec_mul[0], cov_spec_mul[1], cov_spec_mul[2], cov_spec_div_running,
        cov_spec_div_announced, cov_spec_skip, cov_spec_div_rr, cov_cleared_done);
    total_passed = 0;
    total_failed = 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      $display("%-10s %8d checks %6d errors  %s", group_name[g], checks[g], errors[g],
               (errors[g] == 0 && checks[g] > 0) ? "PASS" : "FAIL");
      if (errors[g] == 0 && checks[g] > 0) total_passed++;
      else total_failed++;
    end
    $display("RESULT seed %0d: %0d passed, %0d failed", seed, total_passed, total_failed);
    $finish;
  end

endmodule
