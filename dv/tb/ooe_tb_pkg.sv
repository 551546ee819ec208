package ooe_tb_pkg;

  // MEMORY MAP
  localparam logic [63:0] RAM_BASE = 64'h8000_0000;
  localparam int unsigned RAM_BYTES = 32'h0100_0000;
  localparam logic [63:0] TOHOST_ADDR = 64'h8000_1000;
  localparam logic [63:0] MAILBOX_ADDR = 64'h8000_1080;  // interrupt levels
  localparam logic [63:0] MTIMECMP_ADDR = 64'h8000_1088;

  // One retired op or trap, as the trace port reports it and as the model
  // predicts it.
  typedef struct packed {
    logic [63:0] pc;
    logic [31:0] insn;
    logic [1:0]  priv;
    logic        rd_valid;
    logic [4:0]  rd;
    logic [63:0] rd_value;
    logic        mem_valid;
    logic        mem_write;
    logic [63:0] mem_addr;
    logic [1:0]  mem_size;
    logic [63:0] mem_wdata;
    logic        trap_valid;
    logic        trap_interrupt;
    logic [4:0]  trap_cause;
    logic [63:0] trap_tval;
  } commit_t;

  // SHARED MEMORY IMAGE
  // The L2 model and the front end read and write this array, so fetch sees
  // what the data cache has written back.
  logic [7:0] l2_mem [RAM_BYTES];

  // Lines for which the L2 model returned an error, and the error count.
  int unsigned l2_error_lines [logic [63:0]];
  int unsigned l2_read_errors;
  int unsigned l2_write_errors;

  // INTERRUPT LINES, driven by ooe_tb_irq and read by the model
  logic [2:0]  irq_lines;  // MEIP, MTIP, MSIP
  longint      irq_rise_cycle [3];
  logic [63:0] irq_mtime;
  longint      tb_cycle;

  // ERROR COUNT
  int unsigned tb_errors;
  int unsigned tb_max_errors = 10;

  function automatic void tb_error(string msg);
    tb_errors++;
    $display("ERROR cycle %0d: %s", tb_cycle, msg);
    if (tb_errors >= tb_max_errors) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endfunction

  function automatic bit in_ram(logic [63:0] addr, int unsigned bytes);
    return addr >= RAM_BASE && addr + 64'(bytes) <= RAM_BASE + 64'(RAM_BYTES);
  endfunction

  function automatic logic [7:0] l2_read_byte(logic [63:0] addr);
    return l2_mem[addr[23:0]];
  endfunction

  function automatic logic [31:0] l2_read_word(logic [63:0] addr);
    return {l2_read_byte(addr + 3), l2_read_byte(addr + 2), l2_read_byte(addr + 1),
            l2_read_byte(addr)};
  endfunction

  // Loads an objcopy verilog image whose addresses start at RAM_BASE.
  function automatic void load_l2_image(string file);
    for (int unsigned i = 0; i < RAM_BYTES; i++) l2_mem[i] = 8'h00;
    $readmemh(file, l2_mem);
  endfunction

  // SPIKE COMMIT LOG LINE
  // Traps are not logged, failed SC has no memory field, and a store shows its
  // data at its own width.
  function automatic string commit_line(commit_t c, bit is_sc);
    string line;
    line = $sformatf("core   0: %0d 0x%016h (0x%08h)", c.priv, c.pc, c.insn);
    if (c.rd_valid && c.rd != 0) begin
      if (c.rd < 10) line = {line, $sformatf(" x%0d  0x%016h", c.rd, c.rd_value)};
      else line = {line, $sformatf(" x%0d 0x%016h", c.rd, c.rd_value)};
    end
    if (c.mem_valid) begin
      if (!c.mem_write) begin
        if (!is_sc) line = {line, $sformatf(" mem 0x%016h", c.mem_addr)};
      end else begin
        if (c.insn[6:0] == 7'h2f && !is_sc && c.insn[31:27] != 5'h02)
          line = {line, $sformatf(" mem 0x%016h", c.mem_addr)};
        line = {line, $sformatf(" mem 0x%016h", c.mem_addr)};
        case (c.mem_size)
          2'd0: line = {line, $sformatf(" 0x%02h", c.mem_wdata[7:0])};
          2'd1: line = {line, $sformatf(" 0x%04h", c.mem_wdata[15:0])};
          2'd2: line = {line, $sformatf(" 0x%08h", c.mem_wdata[31:0])};
          default: line = {line, $sformatf(" 0x%016h", c.mem_wdata)};
        endcase
      end
    end
    return line;
  endfunction

  function automatic bit insn_is_sc(logic [31:0] insn);
    return insn[6:0] == 7'h2f && insn[31:27] == 5'h03;
  endfunction

endpackage
