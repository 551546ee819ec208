module ooe_tb_isa_model;
  import ooe_tb_pkg::*;

  // ARCHITECTURAL STATE
  logic [7:0]  mem [RAM_BYTES];
  logic [63:0] xreg [32];
  logic [63:0] pc;
  logic [1:0]  priv;
  logic        mstatus_mie;
  logic        mstatus_mpie;
  logic [1:0]  mstatus_mpp;
  logic        mstatus_mprv;
  logic        mstatus_tw;
  logic [63:0] csr_mie;
  logic [63:0] csr_mtvec;
  logic [63:0] csr_mcounteren;
  logic [63:0] csr_mcountinhibit;
  logic [63:0] csr_mscratch;
  logic [63:0] csr_mepc;
  logic [63:0] csr_mcause;
  logic [63:0] csr_mtval;
  logic [63:0] csr_mcycle;
  logic [63:0] csr_minstret;
  logic [63:0] csr_mspecctl;
  logic [63:0] csr_mooestatus;

  // PERFORMANCE COUNTERS
  // mhpmcounter3 to mhpmcounter11 count engine events, so their values are
  // taken from the trace. A counter whose inhibit bit is set holds still, so
  // once its value is known from a write or a read it is predicted exactly.
  localparam int NUM_HPM = 9;
  logic [63:0] csr_hpm[NUM_HPM];
  bit          hpm_known[NUM_HPM];
  logic        resv_valid;
  logic [63:0] resv_addr;
  logic [1:0]  resv_size;

  // STANDALONE PLATFORM
  // Without the engine the model plays the interrupt source itself and counts
  // time in retired ops.
  bit          standalone;
  logic [2:0]  sa_lines;
  logic [2:0]  sa_pending_lines;
  longint      sa_pending_delay;
  logic [63:0] sa_mtime;
  logic [63:0] sa_mtimecmp;

  // RUN STATUS
  bit          done;
  logic [63:0] tohost_value;
  longint      retired;
  longint      traps;
  longint      interrupts;

  // Per-op results the caller may need
  bit          last_is_sc;

  localparam logic [63:0] MIE_MASK = 64'h1_0888;
  localparam logic [1:0] OOE_PRIV_M_T = 2'b11;
  localparam logic [1:0] OOE_PRIV_U_T = 2'b00;

  function automatic void load(string file);
    for (int unsigned i = 0; i < RAM_BYTES; i++) mem[i] = 8'h00;
    $readmemh(file, mem);
  endfunction

  function automatic void reset_state(logic [63:0] start_pc);
    for (int i = 0; i < 32; i++) xreg[i] = '0;
    pc = start_pc;
    priv = OOE_PRIV_M_T;
    mstatus_mie = 0;
    mstatus_mpie = 0;
    mstatus_mpp = 2'b00;
    mstatus_mprv = 0;
    mstatus_tw = 0;
    csr_mie = '0;
    csr_mtvec = '0;
    csr_mcounteren = '0;
    csr_mcountinhibit = '0;
    csr_mscratch = '0;
    csr_mepc = '0;
    csr_mcause = '0;
    csr_mtval = '0;
    csr_mcycle = '0;
    csr_minstret = '0;
    csr_mspecctl = 64'h20;
    csr_mooestatus = '0;
    for (int k = 0; k < NUM_HPM; k++) begin
      csr_hpm[k] = '0;
      hpm_known[k] = 0;
    end
    resv_valid = 0;
    resv_addr = '0;
    resv_size = '0;
    sa_lines = '0;
    sa_pending_lines = '0;
    sa_pending_delay = -1;
    sa_mtime = '0;
    sa_mtimecmp = '1;
    done = 0;
    tohost_value = '0;
    retired = 0;
    traps = 0;
    interrupts = 0;
  endfunction

  // MEMORY ACCESS
  function automatic logic [63:0] mem_read(logic [63:0] addr, int bytes);
    logic [63:0] value = '0;
    for (int i = 0; i < bytes; i++) value[8*i+:8] = mem[24'(addr - RAM_BASE + 64'(i))];
    return value;
  endfunction

  function automatic void mem_write(logic [63:0] addr, int bytes, logic [63:0] value);
    for (int i = 0; i < bytes; i++) mem[24'(addr - RAM_BASE + 64'(i))] = value[8*i+:8];
  endfunction

  // INTERRUPT STATE
  function automatic logic [2:0] lines_now();
    return standalone ? (sa_lines | {1'b0, sa_mtime >= sa_mtimecmp, 1'b0}) : irq_lines;
  endfunction

  function automatic logic [63:0] mip_now();
    logic [2:0] lines = lines_now();
    logic [63:0] value = '0;
    value[3] = lines[0];
    value[7] = lines[1];
    value[11] = lines[2];
    value[16] = standalone ? (csr_mooestatus[1:0] != 0) : (l2_read_errors + l2_write_errors != 0);
    return value;
  endfunction

  function automatic logic [63:0] mstatus_read();
    logic [63:0] value = '0;
    value[3] = mstatus_mie;
    value[7] = mstatus_mpie;
    value[12:11] = mstatus_mpp;
    value[17] = mstatus_mprv;
    value[21] = mstatus_tw;
    value[33:32] = 2'd2;
    return value;
  endfunction

  // Highest-priority interrupt that may be taken now, or -1.
  function automatic int pending_interrupt();
    logic [63:0] pending = mip_now() & csr_mie;
    if (priv == OOE_PRIV_M_T && !mstatus_mie) return -1;
    if (pending[11]) return 11;
    if (pending[3]) return 3;
    if (pending[7]) return 7;
    if (pending[16]) return 16;
    return -1;
  endfunction

  // TRAPS
  function automatic void take_trap(bit interrupt, logic [4:0] cause, logic [63:0] tval,
                                    inout commit_t c);
    logic [63:0] base = {csr_mtvec[63:2], 2'b00};
    c.trap_valid = 1;
    c.trap_interrupt = interrupt;
    c.trap_cause = cause;
    c.trap_tval = tval;
    c.rd_valid = 0;
    c.mem_valid = 0;
    csr_mepc = pc;
    csr_mcause = {interrupt, 58'b0, cause};
    csr_mtval = tval;
    mstatus_mpie = mstatus_mie;
    mstatus_mie = 0;
    mstatus_mpp = priv;
    priv = OOE_PRIV_M_T;
    resv_valid = 0;
    pc = (interrupt && csr_mtvec[0]) ? base + 64'(4 * cause) : base;
    traps++;
    if (interrupt) interrupts++;
  endfunction

  // CSR FILE
  function automatic bit csr_exists(logic [11:0] addr);
    case (addr)
      12'hC00, 12'hC01, 12'hC02, 12'h300, 12'h301, 12'h304, 12'h305, 12'h306, 12'h320,
      12'h340, 12'h341, 12'h342, 12'h343, 12'h344, 12'hB00, 12'hB02, 12'hF11, 12'hF12,
      12'hF13, 12'hF14, 12'h7C0, 12'h7C1:
      return 1;
      default: return hpm_counter_addr(addr) || hpm_event_addr(addr);
    endcase
  endfunction

  // mhpmcounter3 to 31 and mhpmevent3 to 31; those past 11 read 0
  function automatic bit hpm_counter_addr(logic [11:0] addr);
    return addr >= 12'hB03 && addr <= 12'hB1F;
  endfunction

  function automatic bit hpm_event_addr(logic [11:0] addr);
    return addr >= 12'h323 && addr <= 12'h33F;
  endfunction

  function automatic bit hpm_built(logic [11:0] addr);
    return addr[4:0] >= 5'd3 && addr[4:0] < 5'(3 + NUM_HPM);
  endfunction

  function automatic int hpm_index(logic [11:0] addr);
    return int'(addr[4:0]) - 3;
  endfunction

  // Counters, time, mip and mooestatus change outside program order, so a
  // checked run reads them from the trace.
  function automatic bit csr_from_trace(logic [11:0] addr);
    if (hpm_counter_addr(addr) && hpm_built(addr)) return !hpm_known[hpm_index(addr)];
    return addr inside {12'hC00, 12'hC01, 12'hB00, 12'h344, 12'h7C1};
  endfunction

  function automatic logic [63:0] csr_read(logic [11:0] addr);
    case (addr)
      12'hC00, 12'hB00: return csr_mcycle;
      12'hC01: return standalone ? sa_mtime : irq_mtime;
      12'hC02, 12'hB02: return csr_minstret;
      12'h300: return mstatus_read();
      12'h301: return 64'h8000_0000_0010_1101;
      12'h304: return csr_mie;
      12'h305: return csr_mtvec;
      12'h306: return csr_mcounteren;
      12'h320: return csr_mcountinhibit;
      12'h340: return csr_mscratch;
      12'h341: return {csr_mepc[63:2], 2'b00};
      12'h342: return csr_mcause;
      12'h343: return csr_mtval;
      12'h344: return mip_now();
      12'h7C0: return csr_mspecctl;
      12'h7C1: return csr_mooestatus;
      default: begin
        if (hpm_built(addr) && hpm_counter_addr(addr)) return csr_hpm[hpm_index(addr)];
        if (hpm_built(addr) && hpm_event_addr(addr)) return 64'(addr[4:0] - 5'd2);
        return '0;
      end
    endcase
  endfunction

  // Returns 1 when the write set minstret, so the op itself is not counted.
  function automatic bit csr_write(logic [11:0] addr, logic [63:0] value);
    case (addr)
      12'h300: begin
        mstatus_mie = value[3];
        mstatus_mpie = value[7];
        mstatus_mpp = (value[12:11] == 2'b11) ? 2'b11 : 2'b00;
        mstatus_mprv = value[17];
        mstatus_tw = value[21];
      end
      12'h304: csr_mie = value & MIE_MASK;
      12'h305: csr_mtvec = {value[63:2], 1'b0, value[0]};
      12'h306: csr_mcounteren = value & 64'h7;
      12'h320: begin
        csr_mcountinhibit = value & 64'hFFD;
        for (int k = 0; k < NUM_HPM; k++) if (!csr_mcountinhibit[3+k]) hpm_known[k] = 0;
      end
      12'h340: csr_mscratch = value;
      12'h341: csr_mepc = {value[63:2], 2'b00};
      12'h342: csr_mcause = {value[63], 58'b0, value[4:0]};
      12'h343: csr_mtval = value;
      12'hB00: csr_mcycle = value;
      12'hB02: begin
        csr_minstret = value;
        return 1;
      end
      12'h7C0: csr_mspecctl = value & 64'hF3;
      12'h7C1: csr_mooestatus = value & 64'h3;
      default: begin
        // mhpmevent writes are ignored
        if (hpm_built(addr) && hpm_counter_addr(addr)) begin
          csr_hpm[hpm_index(addr)] = value;
          hpm_known[hpm_index(addr)] = csr_mcountinhibit[addr[4:0]];
        end
      end
    endcase
    return 0;
  endfunction

  // BIT MANIPULATION
  function automatic logic [63:0] clz64(logic [63:0] v, int width);
    int n = 0;
    for (int i = width - 1; i >= 0; i--) begin
      if (v[i]) break;
      n++;
    end
    return 64'(n);
  endfunction

  function automatic logic [63:0] ctz64(logic [63:0] v, int width);
    int n = 0;
    for (int i = 0; i < width; i++) begin
      if (v[i]) break;
      n++;
    end
    return 64'(n);
  endfunction

  function automatic logic [63:0] cpop64(logic [63:0] v, int width);
    int n = 0;
    for (int i = 0; i < width; i++) n += int'(v[i]);
    return 64'(n);
  endfunction

  function automatic logic [63:0] sext32(logic [31:0] v);
    return {{32{v[31]}}, v};
  endfunction

  function automatic logic [63:0] rol64(logic [63:0] v, int sh);
    sh = sh & 63;
    return (v << sh) | (sh == 0 ? 64'b0 : v >> (64 - sh));
  endfunction

  function automatic logic [31:0] rol32(logic [31:0] v, int sh);
    sh = sh & 31;
    return (v << sh) | (sh == 0 ? 32'b0 : v >> (32 - sh));
  endfunction

  // MULTIPLY AND DIVIDE
  function automatic logic [63:0] muldiv(logic [2:0] f3, bit word, logic [63:0] a, logic [63:0] b);
    logic [127:0] product;
    logic signed [127:0] sa;
    logic signed [127:0] sb;
    if (word) begin
      logic [31:0] a32 = a[31:0];
      logic [31:0] b32 = b[31:0];
      case (f3)
        3'd0: return sext32(a32 * b32);
        3'd4: begin
          if (b32 == 0) return '1;
          if (a32 == 32'h8000_0000 && b32 == 32'hFFFF_FFFF) return sext32(a32);
          return sext32(32'($signed(a32) / $signed(b32)));
        end
        3'd5: return (b32 == 0) ? '1 : sext32(a32 / b32);
        3'd6: begin
          if (b32 == 0) return sext32(a32);
          if (a32 == 32'h8000_0000 && b32 == 32'hFFFF_FFFF) return '0;
          return sext32(32'($signed(a32) % $signed(b32)));
        end
        3'd7: return (b32 == 0) ? sext32(a32) : sext32(a32 % b32);
        default: return '0;
      endcase
    end
    case (f3)
      3'd0: return a * b;
      3'd1: begin
        sa = $signed({{64{a[63]}}, a});
        sb = $signed({{64{b[63]}}, b});
        product = 128'(sa * sb);
        return product[127:64];
      end
      3'd2: begin
        sa = $signed({{64{a[63]}}, a});
        sb = $signed({64'b0, b});
        product = 128'(sa * sb);
        return product[127:64];
      end
      3'd3: begin
        product = {64'b0, a} * {64'b0, b};
        return product[127:64];
      end
      3'd4: begin
        if (b == 0) return '1;
        if (a == 64'h8000_0000_0000_0000 && b == '1) return a;
        return 64'($signed(a) / $signed(b));
      end
      3'd5: return (b == 0) ? '1 : a / b;
      3'd6: begin
        if (b == 0) return a;
        if (a == 64'h8000_0000_0000_0000 && b == '1) return '0;
        return 64'($signed(a) % $signed(b));
      end
      default: return (b == 0) ? a : a % b;
    endcase
  endfunction

  // AMO ARITHMETIC
  function automatic logic [63:0] amo_op(logic [4:0] f5, bit word, logic [63:0] old,
                                         logic [63:0] src);
    logic [63:0] a = word ? sext32(old[31:0]) : old;
    logic [63:0] b = word ? sext32(src[31:0]) : src;
    logic [63:0] ua = word ? {32'b0, old[31:0]} : old;
    logic [63:0] ub = word ? {32'b0, src[31:0]} : src;
    case (f5)
      5'h00: return a + b;
      5'h01: return b;
      5'h04: return a ^ b;
      5'h08: return a | b;
      5'h0C: return a & b;
      5'h10: return ($signed(a) < $signed(b)) ? a : b;
      5'h14: return ($signed(a) > $signed(b)) ? a : b;
      5'h18: return (ua < ub) ? a : b;
      default: return (ua > ub) ? a : b;
    endcase
  endfunction

  // STANDALONE INTERRUPT SOURCE
  function automatic void sa_mailbox(logic [63:0] addr, logic [63:0] value, int bytes);
    if (addr == MAILBOX_ADDR && bytes == 8) begin
      sa_pending_lines = value[2:0];
      sa_pending_delay = longint'(value[31:16]);
    end
    if (addr == MTIMECMP_ADDR && bytes == 8) sa_mtimecmp = value;
  endfunction

  function automatic void sa_tick();
    sa_mtime++;
    if (sa_pending_delay == 0) begin
      sa_lines = sa_pending_lines;
      sa_pending_delay = -1;
    end else if (sa_pending_delay > 0) begin
      sa_pending_delay--;
    end
  endfunction

  // EXECUTE ONE OP
  // With have_trace set, tr is the engine's report of this slot. It supplies
  // interrupts, timer-dependent CSR values and faults from injected L2 errors.
  function automatic commit_t step(bit have_trace, commit_t tr);
    commit_t c;
    logic [31:0] insn;
    logic [6:0] opcode;
    logic [4:0] rd;
    logic [4:0] rs1;
    logic [4:0] rs2;
    logic [2:0] f3;
    logic [6:0] f7;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] imm_i;
    logic [63:0] imm_s;
    logic [63:0] imm_b;
    logic [63:0] imm_j;
    logic [63:0] result;
    logic [63:0] npc;
    logic [63:0] addr;
    bit write_rd;
    bit illegal;
    bit no_count;
    int irq;
    int bytes;

    c = '0;
    c.pc = pc;
    c.priv = priv;
    last_is_sc = 0;

    // interrupt at the head
    if (have_trace) begin
      if (tr.trap_valid && tr.trap_interrupt) begin
        check_interrupt(tr.trap_cause);
        take_trap(1, tr.trap_cause, '0, c);
        return c;
      end
    end else begin
      irq = pending_interrupt();
      if (irq >= 0) begin
        take_trap(1, 5'(irq), '0, c);
        return c;
      end
    end

    // fetch
    if (pc[63:40] != 0 || !in_ram(pc, 4)) begin
      take_trap(0, 5'd1, pc, c);
      return c;
    end
    insn = 32'(mem_read(pc, 4));
    c.insn = insn;
    opcode = insn[6:0];
    rd = insn[11:7];
    rs1 = insn[19:15];
    rs2 = insn[24:20];
    f3 = insn[14:12];
    f7 = insn[31:25];
    a = xreg[rs1];
    b = xreg[rs2];
    imm_i = {{52{insn[31]}}, insn[31:20]};
    imm_s = {{52{insn[31]}}, insn[31:25], insn[11:7]};
    imm_b = {{51{insn[31]}}, insn[31], insn[7], insn[30:25], insn[11:8], 1'b0};
    imm_j = {{43{insn[31]}}, insn[31], insn[19:12], insn[20], insn[30:21], 1'b0};
    npc = pc + 4;
    write_rd = 0;
    illegal = 0;
    no_count = 0;
    result = '0;

    case (opcode)
      // LUI, AUIPC
      7'h37: begin
        result = {{32{insn[31]}}, insn[31:12], 12'b0};
        write_rd = 1;
      end
      7'h17: begin
        result = pc + {{32{insn[31]}}, insn[31:12], 12'b0};
        write_rd = 1;
      end

      // JUMPS AND BRANCHES
      7'h6F, 7'h67: begin
        logic [63:0] target;
        if (opcode == 7'h67 && f3 != 0) illegal = 1;
        else begin
          target = (opcode == 7'h6F) ? pc + imm_j : ((a + imm_i) & ~64'b1);
          if (target[1:0] != 0) begin
            take_trap(0, 5'd0, target, c);
            return c;
          end
          result = pc + 4;
          write_rd = 1;
          npc = target;
        end
      end
      7'h63: begin
        bit taken;
        case (f3)
          3'd0: taken = (a == b);
          3'd1: taken = (a != b);
          3'd4: taken = ($signed(a) < $signed(b));
          3'd5: taken = ($signed(a) >= $signed(b));
          3'd6: taken = (a < b);
          3'd7: taken = (a >= b);
          default: illegal = 1;
        endcase
        if (!illegal && taken) begin
          if (imm_b[1:0] != 0) begin
            take_trap(0, 5'd0, pc + imm_b, c);
            return c;
          end
          npc = pc + imm_b;
        end
      end

      // LOADS
      7'h03: begin
        if (f3 == 3'd7) illegal = 1;
        else begin
          bytes = 1 << f3[1:0];
          addr = a + imm_i;
          if (!load_ok(addr, bytes, 0, have_trace, tr, c)) return c;
          result = mem_read(addr, bytes);
          case (f3)
            3'd0: result = {{56{result[7]}}, result[7:0]};
            3'd1: result = {{48{result[15]}}, result[15:0]};
            3'd2: result = sext32(result[31:0]);
            default: ;
          endcase
          write_rd = 1;
          c.mem_valid = 1;
          c.mem_addr = addr;
          c.mem_size = f3[1:0];
        end
      end

      // STORES
      7'h23: begin
        if (f3 > 3) illegal = 1;
        else begin
          bytes = 1 << f3[1:0];
          addr = a + imm_s;
          if (!store_ok(addr, bytes, c)) return c;
          store_data(addr, bytes, b);
          c.mem_valid = 1;
          c.mem_write = 1;
          c.mem_addr = addr;
          c.mem_size = f3[1:0];
          c.mem_wdata = b & ((bytes == 8) ? '1 : ((64'd1 << (8 * bytes)) - 1));
        end
      end

      // INTEGER REGISTER-IMMEDIATE
      7'h13: begin
        logic [5:0] shamt = insn[25:20];
        write_rd = 1;
        case (f3)
          3'd0: result = a + imm_i;
          3'd2: result = 64'($signed(a) < $signed(imm_i));
          3'd3: result = 64'(a < imm_i);
          3'd4: result = a ^ imm_i;
          3'd6: result = a | imm_i;
          3'd7: result = a & imm_i;
          3'd1: begin
            if (insn[31:26] == 6'h00) result = a << shamt;
            else if (f7 == 7'h30 && rs2 == 5'd0) result = clz64(a, 64);
            else if (f7 == 7'h30 && rs2 == 5'd1) result = ctz64(a, 64);
            else if (f7 == 7'h30 && rs2 == 5'd2) result = cpop64(a, 64);
            else if (f7 == 7'h30 && rs2 == 5'd4) result = {{56{a[7]}}, a[7:0]};
            else if (f7 == 7'h30 && rs2 == 5'd5) result = {{48{a[15]}}, a[15:0]};
            else illegal = 1;
          end
          default: begin
            if (insn[31:26] == 6'h00) result = a >> shamt;
            else if (insn[31:26] == 6'h10) result = 64'($signed(a) >>> shamt);
            else if (insn[31:26] == 6'h18) result = rol64(a, 64 - int'(shamt));
            else if (insn[31:20] == 12'h287) begin
              for (int i = 0; i < 8; i++) result[8*i+:8] = (a[8*i+:8] != 0) ? 8'hFF : 8'h00;
            end else if (insn[31:20] == 12'h6B8) begin
              for (int i = 0; i < 8; i++) result[8*i+:8] = a[8*(7-i)+:8];
            end else illegal = 1;
          end
        endcase
      end

      // 32-BIT REGISTER-IMMEDIATE
      7'h1B: begin
        logic [4:0] shamt = insn[24:20];
        write_rd = 1;
        case (f3)
          3'd0: result = sext32(32'(a + imm_i));
          3'd1: begin
            if (f7 == 7'h00) result = sext32(a[31:0] << shamt);
            else if (insn[31:26] == 6'h02) result = {32'b0, a[31:0]} << insn[25:20];
            else if (f7 == 7'h30 && rs2 == 5'd0) result = clz64({32'b0, a[31:0]}, 32);
            else if (f7 == 7'h30 && rs2 == 5'd1) result = ctz64({32'b0, a[31:0]}, 32);
            else if (f7 == 7'h30 && rs2 == 5'd2) result = cpop64({32'b0, a[31:0]}, 32);
            else illegal = 1;
          end
          3'd5: begin
            if (f7 == 7'h00) result = sext32(a[31:0] >> shamt);
            else if (f7 == 7'h20) result = sext32(32'($signed(a[31:0]) >>> shamt));
            else if (f7 == 7'h30) result = sext32(rol32(a[31:0], 32 - int'(shamt)));
            else illegal = 1;
          end
          default: illegal = 1;
        endcase
      end

      // INTEGER REGISTER-REGISTER
      7'h33: begin
        write_rd = 1;
        case ({f7, f3})
          {7'h00, 3'd0}: result = a + b;
          {7'h20, 3'd0}: result = a - b;
          {7'h00, 3'd1}: result = a << b[5:0];
          {7'h00, 3'd2}: result = 64'($signed(a) < $signed(b));
          {7'h00, 3'd3}: result = 64'(a < b);
          {7'h00, 3'd4}: result = a ^ b;
          {7'h00, 3'd5}: result = a >> b[5:0];
          {7'h20, 3'd5}: result = 64'($signed(a) >>> b[5:0]);
          {7'h00, 3'd6}: result = a | b;
          {7'h00, 3'd7}: result = a & b;
          {7'h10, 3'd2}: result = (a << 1) + b;
          {7'h10, 3'd4}: result = (a << 2) + b;
          {7'h10, 3'd6}: result = (a << 3) + b;
          {7'h20, 3'd7}: result = a & ~b;
          {7'h20, 3'd6}: result = a | ~b;
          {7'h20, 3'd4}: result = ~(a ^ b);
          {7'h05, 3'd4}: result = ($signed(a) < $signed(b)) ? a : b;
          {7'h05, 3'd5}: result = (a < b) ? a : b;
          {7'h05, 3'd6}: result = ($signed(a) > $signed(b)) ? a : b;
          {7'h05, 3'd7}: result = (a > b) ? a : b;
          {7'h30, 3'd1}: result = rol64(a, int'(b[5:0]));
          {7'h30, 3'd5}: result = rol64(a, 64 - int'(b[5:0]));
          default: begin
            if (f7 == 7'h01) result = muldiv(f3, 0, a, b);
            else illegal = 1;
          end
        endcase
      end

      // 32-BIT REGISTER-REGISTER
      7'h3B: begin
        write_rd = 1;
        case ({f7, f3})
          {7'h00, 3'd0}: result = sext32(32'(a + b));
          {7'h20, 3'd0}: result = sext32(32'(a - b));
          {7'h00, 3'd1}: result = sext32(a[31:0] << b[4:0]);
          {7'h00, 3'd5}: result = sext32(a[31:0] >> b[4:0]);
          {7'h20, 3'd5}: result = sext32(32'($signed(a[31:0]) >>> b[4:0]));
          {7'h04, 3'd0}: result = {32'b0, a[31:0]} + b;
          {7'h10, 3'd2}: result = ({32'b0, a[31:0]} << 1) + b;
          {7'h10, 3'd4}: result = ({32'b0, a[31:0]} << 2) + b;
          {7'h10, 3'd6}: result = ({32'b0, a[31:0]} << 3) + b;
          {7'h30, 3'd1}: result = sext32(rol32(a[31:0], int'(b[4:0])));
          {7'h30, 3'd5}: result = sext32(rol32(a[31:0], 32 - int'(b[4:0])));
          {7'h04, 3'd4}: begin
            if (rs2 == 0) result = {48'b0, a[15:0]};
            else illegal = 1;
          end
          default: begin
            if (f7 == 7'h01 && (f3 == 3'd0 || f3[2])) result = muldiv(f3, 1, a, b);
            else illegal = 1;
          end
        endcase
      end

      // ATOMICS
      7'h2F: begin
        logic [4:0] f5 = insn[31:27];
        logic [63:0] old;
        bit legal_f5 = f5 inside {5'h00, 5'h01, 5'h02, 5'h03, 5'h04, 5'h08, 5'h0C, 5'h10,
                                  5'h14, 5'h18, 5'h1C};
        if (!(f3 == 3'd2 || f3 == 3'd3) || !legal_f5 || (f5 == 5'h02 && rs2 != 0)) illegal = 1;
        else begin
          bytes = (f3 == 3'd2) ? 4 : 8;
          addr = a;
          c.mem_valid = 1;
          c.mem_addr = addr;
          c.mem_size = f3[1:0];
          if (f5 == 5'h02) begin
            if (!load_ok(addr, bytes, 1, have_trace, tr, c)) return c;
            old = mem_read(addr, bytes);
            result = (bytes == 4) ? sext32(old[31:0]) : old;
            resv_valid = 1;
            resv_addr = addr;
            resv_size = f3[1:0];
          end else if (f5 == 5'h03) begin
            last_is_sc = 1;
            if (!store_ok(addr, bytes, c)) return c;
            if (resv_valid && resv_addr == addr && resv_size == f3[1:0]) begin
              store_data(addr, bytes, b);
              c.mem_write = 1;
              c.mem_wdata = (bytes == 4) ? {32'b0, b[31:0]} : b;
              result = 0;
            end else begin
              c.mem_valid = 0;
              result = 1;
            end
            resv_valid = 0;
          end else begin
            if (!store_ok(addr, bytes, c)) return c;
            if (in_ram(addr, bytes)) old = mem_read(addr, bytes);
            else old = '0;
            result = (bytes == 4) ? sext32(old[31:0]) : old;
            old = amo_op(f5, bytes == 4, old, b);
            store_data(addr, bytes, old);
            c.mem_write = 1;
            c.mem_wdata = (bytes == 4) ? {32'b0, old[31:0]} : old;
          end
          write_rd = 1;
        end
      end

      // FENCES
      7'h0F: begin
        if (f3 > 1) illegal = 1;
        else if (f3 == 3'd1) resv_valid = 0;
      end

      // SYSTEM
      7'h73: begin
        if (f3 == 0) begin
          if (insn == 32'h0000_0073) begin
            take_trap(0, (priv == OOE_PRIV_U_T) ? 5'd8 : 5'd11, '0, c);
            return c;
          end else if (insn == 32'h0010_0073) begin
            take_trap(0, 5'd3, pc, c);
            return c;
          end else if (insn == 32'h3020_0073 && priv == OOE_PRIV_M_T) begin
            npc = {csr_mepc[63:2], 2'b00};
            priv = mstatus_mpp;
            mstatus_mie = mstatus_mpie;
            mstatus_mpie = 1;
            mstatus_mpp = OOE_PRIV_U_T;
            if (priv != OOE_PRIV_M_T) mstatus_mprv = 0;
            resv_valid = 0;
          end else if (insn == 32'h1050_0073 && priv == OOE_PRIV_M_T) begin
            resv_valid = 0;
            if (standalone) sa_wait_for_interrupt();
          end else illegal = 1;
        end else if (f3 == 3'd4) illegal = 1;
        else begin
          logic [11:0] csr = insn[31:20];
          bit writes = (f3[1:0] == 2'd1) || (rs1 != 0);
          logic [63:0] source = f3[2] ? {59'b0, rs1} : a;
          logic [63:0] old;
          logic [63:0] value;
          bit old_known;
          bit counter_denied = 0;
          if (priv == OOE_PRIV_U_T && csr[11:2] == 10'b1100_0000_00)
            counter_denied = !csr_mcounteren[csr[1:0]];
          if (!csr_exists(csr) || priv < csr[9:8] || (writes && csr[11:10] == 2'b11) ||
              counter_denied) begin
            illegal = 1;
          end else begin
            old_known = !(have_trace && csr_from_trace(csr)) || rd != 0;
            old = csr_read(csr);
            if (have_trace && csr_from_trace(csr)) old = tr.rd_value;
            // An inhibited counter read into a register becomes known. The
            // value of a read into x0 is not in the trace, so a set or clear
            // of it leaves the counter unknown.
            if (have_trace && hpm_counter_addr(csr) && hpm_built(csr) &&
                !hpm_known[hpm_index(csr)]) begin
              if (rd != 0 && csr_mcountinhibit[csr[4:0]]) begin
                csr_hpm[hpm_index(csr)] = old;
                hpm_known[hpm_index(csr)] = 1;
              end
            end
            case (f3[1:0])
              2'd1: value = source;
              2'd2: value = old | source;
              default: value = old & ~source;
            endcase
            // The SERIAL flush after a CSR write clears the reservation.
            if (writes) begin
              no_count = csr_write(csr, value);
              resv_valid = 0;
              if (hpm_counter_addr(csr) && hpm_built(csr) && !old_known && f3[1:0] != 2'd1)
                hpm_known[hpm_index(csr)] = 0;
            end
            result = old;
            write_rd = 1;
          end
        end
      end

      default: illegal = 1;
    endcase

    if (illegal) begin
      take_trap(0, 5'd2, {32'b0, insn}, c);
      return c;
    end

    // retire
    if (write_rd && rd != 0) begin
      xreg[rd] = result;
      c.rd_valid = 1;
      c.rd = rd;
      c.rd_value = result;
    end
    pc = npc;
    if (!no_count && !csr_mcountinhibit[2]) csr_minstret++;
    if (!csr_mcountinhibit[0]) csr_mcycle++;
    retired++;
    if (standalone) sa_tick();
    return c;
  endfunction

  // Outcome of the control op at pc, from the state before it executes.
  // Returns 0 when the op there is not a jump or branch.
  function automatic bit control_outcome(output bit taken, output logic [63:0] target,
                                         output logic [1:0] kind);
    logic [31:0] insn;
    logic [63:0] a;
    logic [63:0] b;
    taken = 0;
    target = '0;
    kind = 0;
    if (pc[63:40] != 0 || !in_ram(pc, 4)) return 0;
    insn = 32'(mem_read(pc, 4));
    a = xreg[insn[19:15]];
    b = xreg[insn[24:20]];
    case (insn[6:0])
      7'h6F: begin
        kind = 2'd1;
        taken = 1;
        target = pc + {{43{insn[31]}}, insn[31], insn[19:12], insn[20], insn[30:21], 1'b0};
      end
      7'h67: begin
        if (insn[14:12] != 0) return 0;
        kind = 2'd2;
        taken = 1;
        target = (a + {{52{insn[31]}}, insn[31:20]}) & ~64'b1;
      end
      7'h63: begin
        kind = 2'd0;
        target = pc + {{51{insn[31]}}, insn[31], insn[7], insn[30:25], insn[11:8], 1'b0};
        case (insn[14:12])
          3'd0: taken = a == b;
          3'd1: taken = a != b;
          3'd4: taken = $signed(a) < $signed(b);
          3'd5: taken = $signed(a) >= $signed(b);
          3'd6: taken = a < b;
          3'd7: taken = a >= b;
          default: return 0;
        endcase
      end
      default: return 0;
    endcase
    return 1;
  endfunction

  // Misalignment first, then the 40-bit physical range, then the L2.
  function automatic bit load_ok(logic [63:0] addr, int bytes, bit is_lr, bit have_trace,
                                 commit_t tr, inout commit_t c);
    if ((addr & 64'(bytes - 1)) != 0) begin
      take_trap(0, 5'd4, addr, c);
      return 0;
    end
    if (addr[63:40] != 0 || !in_ram(addr, bytes)) begin
      take_trap(0, 5'd5, addr, c);
      return 0;
    end
    if (have_trace && tr.trap_valid && !tr.trap_interrupt && tr.trap_cause == 5'd5 &&
        tr.trap_tval == addr && l2_error_lines.exists({addr[63:6], 6'b0})) begin
      take_trap(0, 5'd5, addr, c);
      return 0;
    end
    return 1;
  endfunction

  function automatic bit store_ok(logic [63:0] addr, int bytes, inout commit_t c);
    bit atomic = c.insn[6:0] == 7'h2F;
    if ((addr & 64'(bytes - 1)) != 0) begin
      take_trap(0, 5'd6, addr, c);
      return 0;
    end
    if (addr[63:40] != 0 || (atomic && !in_ram(addr, bytes))) begin
      take_trap(0, 5'd7, addr, c);
      return 0;
    end
    return 1;
  endfunction

  // A store outside the RAM retires and fails later in the L2, which sets
  // FILL_ERROR.
  function automatic void store_data(logic [63:0] addr, int bytes, logic [63:0] value);
    if (in_ram(addr, bytes)) mem_write(addr, bytes, value);
    else if (standalone) csr_mooestatus[1] = 1;
    if (addr == TOHOST_ADDR) begin
      done = 1;
      tohost_value = value;
    end
    if (standalone) sa_mailbox(addr, value, bytes);
  endfunction

  function automatic void sa_wait_for_interrupt();
    for (int i = 0; i < 1000000; i++) begin
      if ((mip_now() & csr_mie) != 0) return;
      sa_tick();
    end
    tb_error("WFI with no interrupt that can wake it");
    done = 1;
  endfunction

  // An interrupt reported by the engine must be pending and enabled in the
  // model, and no higher-priority one may have been waiting for long.
  function automatic void check_interrupt(logic [4:0] cause);
    logic [63:0] pending = mip_now() & csr_mie;
    int order [4] = '{11, 3, 7, 16};
    if (priv == OOE_PRIV_M_T && !mstatus_mie) begin
      tb_error($sformatf("interrupt %0d taken at pc %h with mstatus.MIE clear", cause, pc));
      return;
    end
    if (!pending[cause]) begin
      tb_error($sformatf("interrupt %0d taken at pc %h, mip %h mie %h", cause, pc, mip_now(),
                         csr_mie));
      return;
    end
    foreach (order[i]) begin
      if (order[i] == int'(cause)) break;
      if (order[i] != 16 && pending[order[i]]) begin
        int line = (order[i] == 11) ? 2 : (order[i] == 7) ? 1 : 0;
        if (irq_rise_cycle[line] < tb_cycle - 8)
          tb_error($sformatf("interrupt %0d taken ahead of %0d", cause, order[i]));
      end
    end
  endfunction

  // COMPARE ONE TRACE SLOT
  function automatic void check_slot(commit_t tr, commit_t exp);
    string where = $sformatf("pc %h insn %h", exp.pc, exp.insn);
    bit fetch_fault = exp.trap_valid && !exp.trap_interrupt && exp.trap_cause == 5'd1;
    if (tr.pc != exp.pc) tb_error($sformatf("trace pc %h, model pc %h", tr.pc, exp.pc));
    if (!exp.trap_interrupt && !fetch_fault && tr.insn != exp.insn)
      tb_error($sformatf("%s: trace insn %h", where, tr.insn));
    if (tr.priv != exp.priv) tb_error($sformatf("%s: trace priv %0d, model %0d", where, tr.priv,
                                                 exp.priv));
    if (tr.trap_valid != exp.trap_valid) begin
      tb_error($sformatf("%s: trace trap %0d cause %0d, model trap %0d cause %0d", where,
                         tr.trap_valid, tr.trap_cause, exp.trap_valid, exp.trap_cause));
      return;
    end
    if (exp.trap_valid) begin
      if (tr.trap_interrupt != exp.trap_interrupt || tr.trap_cause != exp.trap_cause ||
          tr.trap_tval != exp.trap_tval)
        tb_error($sformatf("%s: trace trap int %0d cause %0d tval %h, model int %0d cause %0d tval %h",
                           where, tr.trap_interrupt, tr.trap_cause, tr.trap_tval,
                           exp.trap_interrupt, exp.trap_cause, exp.trap_tval));
      if (tr.rd_valid || tr.mem_valid)
        tb_error($sformatf("%s: trap slot reports a register or memory write", where));
      return;
    end
    if (tr.rd_valid != exp.rd_valid || (exp.rd_valid && (tr.rd != exp.rd ||
        tr.rd_value != exp.rd_value)))
      tb_error($sformatf("%s: trace rd %0d x%0d = %h, model rd %0d x%0d = %h", where,
                         tr.rd_valid, tr.rd, tr.rd_value, exp.rd_valid, exp.rd, exp.rd_value));
    if (last_is_sc && !exp.mem_valid) begin
      if (tr.mem_valid)
        tb_error($sformatf("%s: failed SC reports a memory access", where));
      return;
    end
    if (tr.mem_valid != exp.mem_valid || (exp.mem_valid && (tr.mem_write != exp.mem_write ||
        tr.mem_addr != exp.mem_addr || tr.mem_size != exp.mem_size)))
      tb_error($sformatf("%s: trace mem %0d write %0d addr %h size %0d, model %0d %0d %h %0d",
                         where, tr.mem_valid, tr.mem_write, tr.mem_addr, tr.mem_size,
                         exp.mem_valid, exp.mem_write, exp.mem_addr, exp.mem_size));
    else if (exp.mem_valid && exp.mem_write) begin
      logic [63:0] mask = (exp.mem_size == 2'd3) ? '1 : ((64'd1 << (8 << exp.mem_size)) - 1);
      if ((tr.mem_wdata & mask) != exp.mem_wdata)
        tb_error($sformatf("%s: trace store data %h, model %h", where, tr.mem_wdata & mask,
                           exp.mem_wdata));
    end
  endfunction

endmodule
