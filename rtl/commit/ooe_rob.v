// Reorder buffer: entry status, banked entry fields and the registered head window.
`include "ooe_defs.vh"

module ooe_rob #(
    parameter ROB_DEPTH = 128
) (
    input wire clk,
    input wire rst_n,

    // ALLOCATION
    input  wire [               2:0] rob_alloc_count,
    output wire [`OOE_ROB_IDX_W-1:0] rob_tail,
    output wire [`OOE_ROB_IDX_W-1:0] rob_free_count,

    // WRITE
    input wire [               `OOE_WIDTH-1:0] rob_write_valid,
    input wire [`OOE_WIDTH*`OOE_ROB_IDX_W-1:0] rob_write_idx,
    input wire [   `OOE_WIDTH*`OOE_ROBE_W-1:0] rob_write_entry,

    // COMPLETION
    input wire [               `OOE_NUM_CMPL-1:0] cmpl_valid,
    input wire [`OOE_NUM_CMPL*`OOE_ROB_IDX_W-1:0] cmpl_rob,
    input wire [               `OOE_NUM_CMPL-1:0] cmpl_exc,
    input wire [  `OOE_NUM_CMPL*`OOE_CAUSE_W-1:0] cmpl_cause,
    input wire [     `OOE_NUM_CMPL*`OOE_XLEN-1:0] cmpl_tval,

    // ISSUE, register-read stage of every port
    input wire [               `OOE_NUM_PORTS-1:0] issue_valid,
    input wire [`OOE_NUM_PORTS*`OOE_ROB_IDX_W-1:0] issue_rob,

    // ORDERING VIOLATION MARK
    input wire                      order_valid,
    input wire [`OOE_ROB_IDX_W-1:0] order_rob,

    // RECOVERY
    input wire                      kill_valid,
    input wire [`OOE_ROB_IDX_W-1:0] kill_rob,
    input wire                      flush_valid,

    // RETIRE
    input  wire [                       2:0] retire_count,
    output wire [        `OOE_ROB_IDX_W-1:0] rob_head,
    output wire [            `OOE_WIDTH-1:0] head_valid,
    output wire [`OOE_WIDTH*`OOE_ROBE_W-1:0] head_entry,
    output wire [            `OOE_WIDTH-1:0] head_order,
    output wire [             `OOE_XLEN-1:0] exc_tval
);

  localparam IDX_W = `OOE_ROB_IDX_W;
  localparam ROWS = ROB_DEPTH / `OOE_WIDTH;
  localparam ROW_W = $clog2(ROWS);
  localparam CAND = 2 * `OOE_WIDTH;  // head entries seen before the retire shift
  localparam META_LSB = `OOE_ROBE_INSN_LSB;
  localparam META_W = `OOE_ROBE_IS_STORE - `OOE_ROBE_INSN_LSB + 2;
  localparam CAUSE_W = `OOE_CAUSE_W;

  // ---------------------------------------------------------------------------
  // INDEX ARITHMETIC
  // ---------------------------------------------------------------------------
  function automatic [IDX_W-1:0] wrap_add;
    input [IDX_W-1:0] base;
    input [IDX_W-1:0] offset;
    reg [IDX_W:0] sum;
    begin
      sum = {1'b0, base} + {1'b0, offset};
      if (sum >= ROB_DEPTH[IDX_W:0]) begin
        sum = sum - ROB_DEPTH[IDX_W:0];
      end
      wrap_add = sum[IDX_W-1:0];
    end
  endfunction

  // distance from older to newer, both valid indices
  function automatic [IDX_W-1:0] wrap_dist;
    input [IDX_W-1:0] newer;
    input [IDX_W-1:0] older;
    /* verilator lint_off UNUSEDSIGNAL */
    // the borrow bit is always clear for indices below ROB_DEPTH
    reg [IDX_W:0] diff;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      if (newer >= older) begin
        diff = {1'b0, newer} - {1'b0, older};
      end else begin
        diff = {1'b0, newer} + ROB_DEPTH[IDX_W:0] - {1'b0, older};
      end
      wrap_dist = diff[IDX_W-1:0];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // POINTERS
  // ---------------------------------------------------------------------------
  reg  [IDX_W-1:0] head_reg;
  reg  [IDX_W-1:0] head_next;
  reg  [IDX_W-1:0] tail_reg;
  reg  [IDX_W-1:0] tail_next;
  reg  [  IDX_W:0] count_reg;
  reg  [  IDX_W:0] count_next;
  reg  [IDX_W-1:0] free_count_reg;
  reg  [IDX_W-1:0] free_count_next;
  wire [      2:0] alloc_count;
  wire [IDX_W-1:0] kill_age;

  assign alloc_count = (kill_valid | flush_valid) ? 3'd0 : rob_alloc_count;
  assign kill_age    = wrap_dist(kill_rob, head_reg);

  always @(*) begin
    head_next = wrap_add(head_reg, {{(IDX_W - 3) {1'b0}}, retire_count});
    tail_next = wrap_add(tail_reg, {{(IDX_W - 3) {1'b0}}, alloc_count});
    count_next = count_reg + {{(IDX_W - 2) {1'b0}}, alloc_count} -
        {{(IDX_W - 2) {1'b0}}, retire_count};
    if (flush_valid) begin
      head_next  = tail_reg;
      tail_next  = tail_reg;
      count_next = {(IDX_W + 1) {1'b0}};
    end else if (kill_valid) begin
      tail_next  = wrap_add(kill_rob, {{(IDX_W - 1) {1'b0}}, 1'b1});
      count_next = {1'b0, kill_age} + 1'b1 - {{(IDX_W - 2) {1'b0}}, retire_count};
    end
    free_count_next = ROB_DEPTH[IDX_W-1:0] - count_next[IDX_W-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg       <= {IDX_W{1'b0}};
      tail_reg       <= {IDX_W{1'b0}};
      count_reg      <= {(IDX_W + 1) {1'b0}};
      free_count_reg <= ROB_DEPTH[IDX_W-1:0];
    end else begin
      head_reg       <= head_next;
      tail_reg       <= tail_next;
      count_reg      <= count_next;
      free_count_reg <= free_count_next;
    end
  end

  assign rob_head       = head_reg;
  assign rob_tail       = tail_reg;
  assign rob_free_count = free_count_reg;

  // ---------------------------------------------------------------------------
  // ENTRY STATUS
  // ---------------------------------------------------------------------------
  reg [ROB_DEPTH-1:0] written_reg;
  reg [ROB_DEPTH-1:0] written_next;
  reg [ROB_DEPTH-1:0] done_reg;
  reg [ROB_DEPTH-1:0] done_next;
  reg [ROB_DEPTH-1:0] exc_reg;
  reg [ROB_DEPTH-1:0] exc_next;
  reg [ROB_DEPTH*CAUSE_W-1:0] cause_reg;
  reg [ROB_DEPTH*CAUSE_W-1:0] cause_next;
  reg [ROB_DEPTH-1:0] order_reg;
  reg [ROB_DEPTH-1:0] order_next;
  reg [ROB_DEPTH-1:0] status_write;  // written, done and mark bits
  reg [ROB_DEPTH-1:0] cause_write;  // exception bit and cause
  reg [`OOE_WIDTH*IDX_W-1:0] alloc_idx;

  integer entry;
  integer slot;
  integer port;
  reg [2:0] shift;

  always @(*) begin
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      alloc_idx[slot*IDX_W+:IDX_W] = wrap_add(tail_reg, slot[IDX_W-1:0]);
    end
  end

  // PORT DECODES
  // Each index port is decoded once into a vector over the entries, from two
  // 16-way predecodes, and every entry takes its bit from that vector.
  localparam LOW_W = 4;
  localparam LOW_WAYS = 1 << LOW_W;
  localparam HIGH_WAYS = 1 << (IDX_W - LOW_W);

  function automatic [ROB_DEPTH-1:0] entry_select;
    input [IDX_W-1:0] idx;
    input enable;
    reg     [ LOW_WAYS-1:0] low;
    reg     [HIGH_WAYS-1:0] high;
    reg     [    IDX_W-1:0] entry_bits;
    integer                 index;
    begin
      low = {LOW_WAYS{1'b0}};
      high = {HIGH_WAYS{1'b0}};
      low[idx[LOW_W-1:0]] = enable;
      high[idx[IDX_W-1:LOW_W]] = 1'b1;
      for (index = 0; index < ROB_DEPTH; index = index + 1) begin
        entry_bits = index[IDX_W-1:0];
        entry_select[index] = low[entry_bits[LOW_W-1:0]] & high[entry_bits[IDX_W-1:LOW_W]];
      end
    end
  endfunction

  reg [              ROB_DEPTH-1:0] alloc_select;
  reg [              ROB_DEPTH-1:0] order_select;
  reg [   `OOE_WIDTH*ROB_DEPTH-1:0] write_select;
  reg [`OOE_NUM_CMPL*ROB_DEPTH-1:0] cmpl_select;
  reg [              ROB_DEPTH-1:0] issue_select;

  always @(*) begin
    alloc_select = {ROB_DEPTH{1'b0}};
    issue_select = {ROB_DEPTH{1'b0}};
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      alloc_select = alloc_select |
          entry_select(alloc_idx[slot*IDX_W+:IDX_W], {1'b0, slot[1:0]} < alloc_count);
      write_select[slot*ROB_DEPTH+:ROB_DEPTH] =
          entry_select(rob_write_idx[slot*IDX_W+:IDX_W], rob_write_valid[slot] && !flush_valid);
    end
    order_select = entry_select(order_rob, order_valid);
    for (port = 0; port < `OOE_NUM_CMPL; port = port + 1) begin
      cmpl_select[port*ROB_DEPTH+:ROB_DEPTH] =
          entry_select(cmpl_rob[port*IDX_W+:IDX_W], cmpl_valid[port]);
    end
    for (port = 0; port < `OOE_NUM_PORTS; port = port + 1) begin
      issue_select = issue_select | entry_select(issue_rob[port*IDX_W+:IDX_W], issue_valid[port]);
    end
  end

  // A freshly allocated entry is marked unwritten, so a stale bit from a
  // killed occupant never makes it look dispatched. An issue clears the done
  // bit, because an op that completed and was then reissued must not retire
  // before its new execution completes.
  always @(*) begin
    written_next = written_reg;
    done_next    = done_reg;
    exc_next     = exc_reg;
    cause_next   = cause_reg;
    order_next   = order_reg;
    cause_write  = {ROB_DEPTH{1'b0}};
    for (entry = 0; entry < ROB_DEPTH; entry = entry + 1) begin
      for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
        cause_write[entry] = cause_write[entry] | write_select[slot*ROB_DEPTH+entry];
      end
      for (port = 0; port < `OOE_NUM_CMPL; port = port + 1) begin
        cause_write[entry] = cause_write[entry] | cmpl_select[port*ROB_DEPTH+entry];
      end
      status_write[entry] = alloc_select[entry] | order_select[entry] | issue_select[entry] |
          cause_write[entry];
      if (alloc_select[entry]) begin
        written_next[entry] = 1'b0;
        order_next[entry]   = 1'b0;
      end
      if (order_select[entry]) begin
        order_next[entry] = 1'b1;
      end
      for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
        if (write_select[slot*ROB_DEPTH+entry]) begin
          written_next[entry] = 1'b1;
          done_next[entry] = rob_write_entry[slot*`OOE_ROBE_W+`OOE_ROBE_DONE];
          exc_next[entry] = rob_write_entry[slot*`OOE_ROBE_W+`OOE_ROBE_EXC];
          cause_next[entry*CAUSE_W+:CAUSE_W] =
              rob_write_entry[slot*`OOE_ROBE_W+`OOE_ROBE_CAUSE_LSB+:CAUSE_W];
        end
      end
      for (port = 0; port < `OOE_NUM_CMPL; port = port + 1) begin
        if (cmpl_select[port*ROB_DEPTH+entry]) begin
          done_next[entry] = 1'b1;
          exc_next[entry] = cmpl_exc[port];
          cause_next[entry*CAUSE_W+:CAUSE_W] = cmpl_cause[port*CAUSE_W+:CAUSE_W];
        end
      end
      if (issue_select[entry]) begin
        done_next[entry] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin : status_update
    integer index;
    if (!rst_n) begin
      written_reg <= {ROB_DEPTH{1'b0}};
      done_reg    <= {ROB_DEPTH{1'b0}};
      exc_reg     <= {ROB_DEPTH{1'b0}};
      cause_reg   <= {(ROB_DEPTH * CAUSE_W) {1'b0}};
      order_reg   <= {ROB_DEPTH{1'b0}};
    end else begin
      for (index = 0; index < ROB_DEPTH; index = index + 1) begin
        if (status_write[index]) begin
          written_reg[index] <= written_next[index];
          done_reg[index] <= done_next[index];
          order_reg[index] <= order_next[index];
        end
        if (cause_write[index]) begin
          exc_reg[index] <= exc_next[index];
          cause_reg[index*CAUSE_W+:CAUSE_W] <= cause_next[index*CAUSE_W+:CAUSE_W];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OLDEST EXCEPTION VALUE
  // ---------------------------------------------------------------------------
  reg                 exc_track_valid_reg;
  reg [    IDX_W-1:0] exc_track_age;
  reg [    IDX_W-1:0] exc_track_idx_reg;
  reg [`OOE_XLEN-1:0] exc_tval_reg;
  reg                 best_valid;
  reg [    IDX_W-1:0] best_age;
  reg [    IDX_W-1:0] best_idx;
  reg [`OOE_XLEN-1:0] best_tval;
  reg [    IDX_W-1:0] port_age;

  always @(*) begin
    exc_track_age = wrap_dist(exc_track_idx_reg, head_reg);
    best_valid    = exc_track_valid_reg;
    best_age      = exc_track_age;
    best_idx      = exc_track_idx_reg;
    best_tval     = exc_tval_reg;
    for (port = 0; port < `OOE_NUM_CMPL; port = port + 1) begin
      port_age = wrap_dist(cmpl_rob[port*IDX_W+:IDX_W], head_reg);
      if (cmpl_valid[port] && cmpl_exc[port] && (!best_valid || (port_age < best_age))) begin
        best_valid = 1'b1;
        best_age   = port_age;
        best_idx   = cmpl_rob[port*IDX_W+:IDX_W];
        best_tval  = cmpl_tval[port*`OOE_XLEN+:`OOE_XLEN];
      end
    end
    if (flush_valid || (kill_valid && (best_age > kill_age))) begin
      best_valid = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      exc_track_valid_reg <= 1'b0;
      exc_track_idx_reg   <= {IDX_W{1'b0}};
    end else begin
      exc_track_valid_reg <= best_valid;
      exc_track_idx_reg   <= best_idx;
    end
  end

  always @(posedge clk) begin
    if (best_valid) begin
      exc_tval_reg <= best_tval;
    end
  end

  assign exc_tval = exc_tval_reg;

  // ---------------------------------------------------------------------------
  // HEAD WINDOW
  // ---------------------------------------------------------------------------
  // The next status of head+0..7, which already holds this cycle's writes,
  // completions and marks, is read at the registered head and then shifted by
  // the retire count, so the retire decision never feeds a read of the status
  // array. Status is read by bank like the entry fields. A bank holds one entry
  // of head+0..3, in its near row, and the next of head+4..7, in its far row.
  localparam STATUS_W = 4 + CAUSE_W;  // written, done, exception, mark, cause
  localparam LAST_ROW = ROWS - 1;
  localparam ROW_WAYS = 1 << ROW_W;

  reg  [               CAND-1:0] cand_valid;
  reg  [               CAND-1:0] cand_done;
  reg  [               CAND-1:0] cand_exc;
  reg  [               CAND-1:0] cand_order;
  reg  [       CAND*CAUSE_W-1:0] cand_cause;
  reg  [               CAND-1:0] cand_far;
  reg  [                    1:0] cand_bank;
  reg  [           STATUS_W-1:0] cand_status;
  reg  [   `OOE_WIDTH*ROW_W-1:0] near_rows;
  reg  [   `OOE_WIDTH*ROW_W-1:0] far_rows;
  wire [`OOE_WIDTH*STATUS_W-1:0] near_status;
  wire [`OOE_WIDTH*STATUS_W-1:0] far_status;
  wire [              ROW_W-1:0] head_row;
  wire [                    1:0] head_bank;
  wire [            CAUSE_W-1:0] cand_cause_of            [0:CAND-1];

  // Rows use index bits above the bank bits, so the upper index bit stays
  // unused for the smaller depths.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              IDX_W-1:0] head_idx_bits = head_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_row  = head_idx_bits[2+:ROW_W];
  assign head_bank = head_idx_bits[1:0];

  function automatic [ROW_W-1:0] row_after;
    input [ROW_W-1:0] row;
    begin
      if (row == LAST_ROW[ROW_W-1:0]) begin
        row_after = {ROW_W{1'b0}};
      end else begin
        row_after = row + 1'b1;
      end
    end
  endfunction

  integer bank;

  // HEAD ROWS
  always @(*) begin
    for (bank = 0; bank < `OOE_WIDTH; bank = bank + 1) begin
      near_rows[bank*ROW_W+:ROW_W] = (bank[1:0] < head_bank) ? row_after(head_row) : head_row;
      far_rows[bank*ROW_W+:ROW_W]  = row_after(near_rows[bank*ROW_W+:ROW_W]);
    end
  end

  // STATUS BY BANK
  genvar gentry;
  genvar gstatus;
  generate
    for (gstatus = 0; gstatus < `OOE_WIDTH; gstatus = gstatus + 1) begin : g_status_bank
      wire [STATUS_W-1:0] row_status[0:ROW_WAYS-1];

      for (gentry = 0; gentry < ROW_WAYS; gentry = gentry + 1) begin : g_row
        if (gentry < ROWS) begin : g_used
          assign row_status[gentry] = {
            written_next[gentry*`OOE_WIDTH+gstatus],
            done_next[gentry*`OOE_WIDTH+gstatus],
            exc_next[gentry*`OOE_WIDTH+gstatus],
            order_next[gentry*`OOE_WIDTH+gstatus],
            cause_next[(gentry*`OOE_WIDTH+gstatus)*CAUSE_W+:CAUSE_W]
          };
        end else begin : g_unused
          assign row_status[gentry] = {STATUS_W{1'b0}};
        end
      end

      assign near_status[gstatus*STATUS_W+:STATUS_W] = row_status[near_rows[gstatus*ROW_W+:ROW_W]];
      assign far_status[gstatus*STATUS_W+:STATUS_W]  = row_status[far_rows[gstatus*ROW_W+:ROW_W]];
    end

    for (gentry = 0; gentry < CAND; gentry = gentry + 1) begin : g_cand_view
      assign cand_cause_of[gentry] = cand_cause[gentry*CAUSE_W+:CAUSE_W];
    end
  endgenerate

  always @(*) begin
    for (slot = 0; slot < CAND; slot = slot + 1) begin
      cand_bank = head_bank + slot[1:0];
      cand_far[slot] = slot[2];
      if (cand_far[slot]) begin
        cand_status = far_status[cand_bank*STATUS_W+:STATUS_W];
      end else begin
        cand_status = near_status[cand_bank*STATUS_W+:STATUS_W];
      end
      cand_valid[slot] = cand_status[STATUS_W-1];
      cand_done[slot] = cand_status[STATUS_W-2];
      cand_exc[slot] = cand_status[STATUS_W-3];
      cand_order[slot] = cand_status[STATUS_W-4];
      cand_cause[slot*CAUSE_W+:CAUSE_W] = cand_status[CAUSE_W-1:0];
      // entries allocated this cycle cannot be written yet
      if (({{(IDX_W - 2) {1'b0}}, slot[2:0]} >= count_reg) ||
          (kill_valid && ({{(IDX_W - 3) {1'b0}}, slot[2:0]} > kill_age)) || flush_valid) begin
        cand_valid[slot] = 1'b0;
      end
    end
  end

  reg [        `OOE_WIDTH-1:0] window_valid_reg;
  reg [        `OOE_WIDTH-1:0] window_done_reg;
  reg [        `OOE_WIDTH-1:0] window_exc_reg;
  reg [        `OOE_WIDTH-1:0] window_order_reg;
  reg [`OOE_WIDTH*CAUSE_W-1:0] window_cause_reg;
  reg [        `OOE_WIDTH-1:0] window_valid_next;
  reg [        `OOE_WIDTH-1:0] window_done_next;
  reg [        `OOE_WIDTH-1:0] window_exc_next;
  reg [        `OOE_WIDTH-1:0] window_order_next;
  reg [`OOE_WIDTH*CAUSE_W-1:0] window_cause_next;

  always @(*) begin
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      shift = {1'b0, slot[1:0]} + retire_count;
      window_valid_next[slot] = cand_valid[shift];
      window_done_next[slot] = cand_done[shift];
      window_exc_next[slot] = cand_exc[shift];
      window_order_next[slot] = cand_order[shift];
      window_cause_next[slot*CAUSE_W+:CAUSE_W] = cand_cause_of[shift];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      window_valid_reg <= {`OOE_WIDTH{1'b0}};
      window_done_reg  <= {`OOE_WIDTH{1'b0}};
      window_exc_reg   <= {`OOE_WIDTH{1'b0}};
      window_order_reg <= {`OOE_WIDTH{1'b0}};
      window_cause_reg <= {(`OOE_WIDTH * CAUSE_W) {1'b0}};
    end else begin
      window_valid_reg <= window_valid_next;
      window_done_reg  <= window_done_next;
      window_exc_reg   <= window_exc_next;
      window_order_reg <= window_order_next;
      window_cause_reg <= window_cause_next;
    end
  end

  // ---------------------------------------------------------------------------
  // ENTRY BANKS
  // ---------------------------------------------------------------------------
  // Bank b holds the entries whose index is b modulo 4, so the four head
  // entries and the four dispatch writes each touch every bank at most once.
  // A bank is read one cycle ahead, at the rows of the next head window.
  localparam FIELD_W = `OOE_XLEN + META_W;

  wire [`OOE_WIDTH*FIELD_W-1:0] bank_data;
  reg  [  `OOE_WIDTH*ROW_W-1:0] bank_read_row;
  reg  [  `OOE_WIDTH*ROW_W-1:0] bank_write_row;
  reg  [        `OOE_WIDTH-1:0] bank_write_en;
  reg  [`OOE_WIDTH*FIELD_W-1:0] bank_write_data;
  reg  [        `OOE_WIDTH-1:0] bank_read_en;
  reg  [             ROW_W-1:0] tail_near_row;
  reg  [                   1:0] bank_offset;
  wire [             ROW_W-1:0] tail_row;
  wire [                   1:0] tail_bank;

  // the index is sized for 192 entries, so its top bits are unused at smaller depths
  /* verilator lint_off UNUSEDSIGNAL */
  wire [             IDX_W-1:0] tail_idx_bits = tail_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tail_row  = tail_idx_bits[2+:ROW_W];
  assign tail_bank = tail_idx_bits[1:0];

  // READ ROWS
  // Each bank holds one entry of the window head+0..3 and the next of
  // head+4..7. The retire count only picks between the two rows, so it meets
  // the macro address setup through one small mux. A flush moves the head to
  // the tail.
  // The row read in a cycle is the near row of the next head, so a bank's
  // address moves only on a flush or when its head entry retires. The read
  // register loads then, in reset and in the cycle after it, and the RAM
  // wrapper adds the cycle after a write to the row it holds. The cycle after
  // reset is needed because a reset can last a single edge, and the row read
  // at that edge is still taken from the old head.
  reg after_reset_reg;

  always @(posedge clk) begin
    after_reset_reg <= !rst_n;
  end

  always @(*) begin
    for (bank = 0; bank < `OOE_WIDTH; bank = bank + 1) begin
      tail_near_row = (bank[1:0] < tail_bank) ? row_after(tail_row) : tail_row;
      bank_offset = bank[1:0] - head_bank;
      bank_read_en[bank] = !rst_n || after_reset_reg || flush_valid ||
          ({1'b0, bank_offset} < retire_count);
      if (flush_valid) begin
        bank_read_row[bank*ROW_W+:ROW_W] = tail_near_row;
      end else if ({1'b0, bank_offset} < retire_count) begin
        bank_read_row[bank*ROW_W+:ROW_W] = far_rows[bank*ROW_W+:ROW_W];
      end else begin
        bank_read_row[bank*ROW_W+:ROW_W] = near_rows[bank*ROW_W+:ROW_W];
      end
    end
  end

  // WRITES
  always @(*) begin
    for (bank = 0; bank < `OOE_WIDTH; bank = bank + 1) begin
      bank_write_en[bank] = 1'b0;
      bank_write_row[bank*ROW_W+:ROW_W] = {ROW_W{1'b0}};
      bank_write_data[bank*FIELD_W+:FIELD_W] = {FIELD_W{1'b0}};
      for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
        if (rob_write_valid[slot] && (rob_write_idx[slot*IDX_W+:2] == bank[1:0])) begin
          bank_write_en[bank] = 1'b1;
          bank_write_row[bank*ROW_W+:ROW_W] = rob_write_idx[slot*IDX_W+2+:ROW_W];
          bank_write_data[bank*FIELD_W+:FIELD_W] = {
            rob_write_entry[slot*`OOE_ROBE_W+`OOE_ROBE_SERIALIZE],
            rob_write_entry[slot*`OOE_ROBE_W+META_LSB+:META_W-1],
            rob_write_entry[slot*`OOE_ROBE_W+`OOE_ROBE_PC_LSB+:`OOE_XLEN]
          };
        end
      end
    end
  end

  // An entry written in the cycle that it is read for the next window comes
  // from the bypass, because it can retire in that next cycle.
  genvar gbank;
  generate
    for (gbank = 0; gbank < `OOE_WIDTH; gbank = gbank + 1) begin : g_bank
      ooe_ram_1r1w #(
          .DEPTH   (ROWS),
          .WIDTH   (FIELD_W),
          .ADDR_W  (ROW_W),
          .READ_REG(1),
          .BYPASS  (1)
      ) u_entry_ram (
          .clk       (clk),
          .write_en  (bank_write_en[gbank]),
          .write_addr(bank_write_row[gbank*ROW_W+:ROW_W]),
          .write_data(bank_write_data[gbank*FIELD_W+:FIELD_W]),
          .read_en   (bank_read_en[gbank]),
          .read_addr (bank_read_row[gbank*ROW_W+:ROW_W]),
          .read_data (bank_data[gbank*FIELD_W+:FIELD_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // HEAD ENTRIES
  // ---------------------------------------------------------------------------
  reg  [`OOE_WIDTH*`OOE_ROBE_W-1:0] head_entry_mux;
  reg  [                       1:0] slot_bank;
  wire [             `OOE_XLEN-1:0] pc_of_bank     [0:`OOE_WIDTH-1];
  wire [                META_W-1:0] meta_of_bank   [0:`OOE_WIDTH-1];

  generate
    for (gbank = 0; gbank < `OOE_WIDTH; gbank = gbank + 1) begin : g_bank_view
      assign pc_of_bank[gbank]   = bank_data[gbank*FIELD_W+:`OOE_XLEN];
      assign meta_of_bank[gbank] = bank_data[gbank*FIELD_W+`OOE_XLEN+:META_W];
    end
  endgenerate

  always @(*) begin
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      slot_bank = head_bank + slot[1:0];
      head_entry_mux[slot*`OOE_ROBE_W+:`OOE_ROBE_W] = {
        meta_of_bank[slot_bank][META_W-1],
        window_cause_reg[slot*CAUSE_W+:CAUSE_W],
        window_exc_reg[slot],
        window_done_reg[slot],
        meta_of_bank[slot_bank][META_W-2:0],
        pc_of_bank[slot_bank]
      };
    end
  end

  assign head_valid = window_valid_reg;
  assign head_order = window_order_reg;
  assign head_entry = head_entry_mux;

endmodule
