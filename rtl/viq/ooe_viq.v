// Verification issue queue slice: verify, invalidate and decision logic per row.
`include "ooe_defs.vh"

module ooe_viq #(
    parameter DEPTH    = 24,
    parameter NUM_TAGS = 16,
    parameter TAG_W    = $clog2(NUM_TAGS)
) (
    input wire clk,
    input wire rst_n,

    // INSERT, dispatch stage
    input wire [            `OOE_WIDTH-1:0] insert_valid,
    input wire [      `OOE_WIDTH*DEPTH-1:0] insert_rows,
    input wire [   `OOE_WIDTH*NUM_TAGS-1:0] insert_vector,
    input wire [            `OOE_WIDTH-1:0] insert_own_valid,
    input wire [      `OOE_WIDTH*TAG_W-1:0] insert_own_tag,
    input wire [            `OOE_WIDTH-1:0] insert_dst_valid,
    input wire [`OOE_WIDTH*`OOE_PREG_W-1:0] insert_dst_preg,
    input wire [            `OOE_WIDTH-1:0] insert_branch,
    input wire [`OOE_WIDTH*`OOE_CKPT_W-1:0] insert_checkpoint,

    // QUEUE EVENTS
    input wire [DEPTH-1:0] select_rows,
    input wire [DEPTH-1:0] row_kill,

    // TAG BROADCAST
    input wire [NUM_TAGS-1:0] tag_clear,
    input wire [NUM_TAGS-1:0] tag_misspeculate,

    // LSU CHECK REPORT
    input wire             report_valid,
    input wire             report_pass,
    input wire [TAG_W-1:0] report_tag,

    // TO THE QUEUE AND SCOREBOARD
    output wire [         DEPTH-1:0] remove_rows,
    output wire [         DEPTH-1:0] reissue_rows,
    output wire [         DEPTH-1:0] select_inhibit_rows,
    output wire [         DEPTH-1:0] pending_rows,
    output wire [`OOE_NUM_PREGS-1:0] unavailable_pregs,

    // TO THE TAG POOL AND BRANCH UNIT
    output wire [     NUM_TAGS-1:0] verify_request,
    output wire [     NUM_TAGS-1:0] misspeculate_request,
    output wire [`OOE_NUM_CKPT-1:0] branch_verified,
    output wire [`OOE_NUM_CKPT-1:0] branch_reissued,

    // ROW VECTORS, read by the queue's select
    output wire [DEPTH*NUM_TAGS-1:0] row_vector
);

  localparam SLOTS = `OOE_WIDTH;
  localparam PREGS = `OOE_NUM_PREGS;
  localparam PREG_W = `OOE_PREG_W;
  localparam CKPTS = `OOE_NUM_CKPT;
  localparam CKPT_W = `OOE_CKPT_W;

  integer                      row;
  integer                      slot;

  // ---------------------------------------------------------------------------
  // ROW STATE
  // ---------------------------------------------------------------------------
  reg     [         DEPTH-1:0] valid_reg;
  reg     [         DEPTH-1:0] issued_reg;
  reg     [         DEPTH-1:0] own_valid_reg;
  reg     [         DEPTH-1:0] memo_reg;  // check passed, waiting for the vector
  reg     [DEPTH*NUM_TAGS-1:0] vector_reg;
  reg     [   DEPTH*TAG_W-1:0] own_tag_reg;
  reg     [         DEPTH-1:0] dst_valid_reg;
  reg     [  DEPTH*PREG_W-1:0] dst_preg_reg;
  reg     [         DEPTH-1:0] branch_reg;
  reg     [  DEPTH*CKPT_W-1:0] checkpoint_reg;

  reg     [         DEPTH-1:0] valid_next;
  reg     [         DEPTH-1:0] issued_next;
  reg     [         DEPTH-1:0] own_valid_next;
  reg     [         DEPTH-1:0] memo_next;
  reg     [DEPTH*NUM_TAGS-1:0] vector_next;
  reg     [   DEPTH*TAG_W-1:0] own_tag_next;
  reg     [         DEPTH-1:0] dst_valid_next;
  reg     [  DEPTH*PREG_W-1:0] dst_preg_next;
  reg     [         DEPTH-1:0] branch_next;
  reg     [  DEPTH*CKPT_W-1:0] checkpoint_next;

  // ---------------------------------------------------------------------------
  // INSERT
  // ---------------------------------------------------------------------------
  reg     [         DEPTH-1:0] insert_any;

  always @* begin
    insert_any = {DEPTH{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      insert_any = insert_any | (insert_rows[slot*DEPTH+:DEPTH] & {DEPTH{insert_valid[slot]}});
    end
  end

  // ---------------------------------------------------------------------------
  // VERIFY AND INVALIDATE
  // ---------------------------------------------------------------------------
  // Every term here is a flop of this slice or of the tag pool, one vector
  // level deep, so the queue sees remove, reissue and inhibit early.
  // A row sees the broadcasts only while it is valid, and its own tag only
  // while that tag is unresolved, because an invalid row keeps the vector it
  // was killed with and would otherwise follow every broadcast.
  // The inhibit leaves out row_kill to keep the late branch kill off the
  // path into the queue's select. The queue drops a row that is killed this
  // cycle from its own request, so the selected rows do not change.
  reg [DEPTH*NUM_TAGS-1:0] clear_terms;  // held columns that clear
  reg [DEPTH*NUM_TAGS-1:0] invalidate_terms;  // held columns that misspeculate
  reg [DEPTH-1:0] live;
  reg [DEPTH-1:0] vector_empty;
  reg [DEPTH-1:0] invalidate;
  reg [DEPTH-1:0] remove;
  reg [DEPTH-1:0] reissue;
  reg [DEPTH-1:0] inhibit;
  reg [DEPTH-1:0] pending;
  reg [DEPTH-1:0] cleared_empty;  // vector empty after this cycle's clear
  reg [DEPTH-1:0] own_resolving;

  always @* begin
    for (row = 0; row < DEPTH; row = row + 1) begin
      clear_terms[row*NUM_TAGS+:NUM_TAGS] = vector_reg[row*NUM_TAGS+:NUM_TAGS] & tag_clear &
          {NUM_TAGS{valid_reg[row]}};
      invalidate_terms[row*NUM_TAGS+:NUM_TAGS] = vector_reg[row*NUM_TAGS+:NUM_TAGS] &
          tag_misspeculate & {NUM_TAGS{valid_reg[row]}};

      live[row] = valid_reg[row] && !row_kill[row];
      vector_empty[row] = ~|vector_reg[row*NUM_TAGS+:NUM_TAGS];
      invalidate[row] = |invalidate_terms[row*NUM_TAGS+:NUM_TAGS];
      remove[row] = live[row] && issued_reg[row] && vector_empty[row] && !own_valid_reg[row];
      reissue[row] = live[row] && issued_reg[row] && invalidate[row];
      inhibit[row] = valid_reg[row] && invalidate[row];
      pending[row] = valid_reg[row] && !vector_empty[row];
      cleared_empty[row] = ~|(vector_reg[row*NUM_TAGS+:NUM_TAGS] &
          ~clear_terms[row*NUM_TAGS+:NUM_TAGS]);
      own_resolving[row] = own_valid_reg[row] && tag_clear[own_tag_reg[row*TAG_W+:TAG_W]];
    end
  end

  assign remove_rows         = remove;
  assign reissue_rows        = reissue;
  assign select_inhibit_rows = inhibit;
  assign pending_rows        = pending;
  assign row_vector          = vector_reg;

  // ---------------------------------------------------------------------------
  // DECISION LOGIC
  // ---------------------------------------------------------------------------
  reg [   DEPTH-1:0] report_hit;
  reg [   DEPTH-1:0] check_pass;
  reg [   DEPTH-1:0] check_fail;
  reg [   DEPTH-1:0] verify_now;
  reg [   DEPTH-1:0] memo_set;
  reg [NUM_TAGS-1:0] verify_tags;
  reg [NUM_TAGS-1:0] fail_tags;

  always @* begin
    verify_tags = {NUM_TAGS{1'b0}};
    fail_tags   = {NUM_TAGS{1'b0}};
    for (row = 0; row < DEPTH; row = row + 1) begin
      report_hit[row] = report_valid && live[row] && issued_reg[row] && own_valid_reg[row] &&
          !invalidate[row] && (own_tag_reg[row*TAG_W+:TAG_W] == report_tag);
      check_pass[row] = report_hit[row] && report_pass;
      check_fail[row] = report_hit[row] && !report_pass;
      verify_now[row] = cleared_empty[row] &&
          (check_pass[row] || (live[row] && memo_reg[row] && !invalidate[row]));
      memo_set[row] = check_pass[row] && !cleared_empty[row];
      if (verify_now[row]) begin
        verify_tags[own_tag_reg[row*TAG_W+:TAG_W]] = 1'b1;
      end
      if (check_fail[row]) begin
        fail_tags[own_tag_reg[row*TAG_W+:TAG_W]] = 1'b1;
      end
    end
  end

  assign verify_request       = verify_tags;
  assign misspeculate_request = fail_tags;

  // ---------------------------------------------------------------------------
  // DESTINATIONS AND CHECKPOINTS
  // ---------------------------------------------------------------------------
  // At most one row fails a check in a cycle, so its register is muxed out and
  // decoded once. Reissued rows decode their own registers.
  reg [ PREGS-1:0] unavailable;
  reg [PREG_W-1:0] fail_preg;
  reg              fail_dst;
  reg [ CKPTS-1:0] verified_ckpts;
  reg [ CKPTS-1:0] reissued_ckpts;

  always @* begin
    unavailable    = {PREGS{1'b0}};
    fail_preg      = {PREG_W{1'b0}};
    fail_dst       = 1'b0;
    verified_ckpts = {CKPTS{1'b0}};
    reissued_ckpts = {CKPTS{1'b0}};
    for (row = 0; row < DEPTH; row = row + 1) begin
      if (reissue[row] && dst_valid_reg[row]) begin
        unavailable[dst_preg_reg[row*PREG_W+:PREG_W]] = 1'b1;
      end
      if (check_fail[row] && dst_valid_reg[row]) begin
        fail_dst  = 1'b1;
        fail_preg = fail_preg | dst_preg_reg[row*PREG_W+:PREG_W];
      end
      if (remove[row] && branch_reg[row]) begin
        verified_ckpts[checkpoint_reg[row*CKPT_W+:CKPT_W]] = 1'b1;
      end
      if (reissue[row] && branch_reg[row]) begin
        reissued_ckpts[checkpoint_reg[row*CKPT_W+:CKPT_W]] = 1'b1;
      end
    end
    if (fail_dst) begin
      unavailable[fail_preg] = 1'b1;
    end
  end

  assign unavailable_pregs = unavailable;
  assign branch_verified   = verified_ckpts;
  assign branch_reissued   = reissued_ckpts;

  // ---------------------------------------------------------------------------
  // ROW UPDATE
  // ---------------------------------------------------------------------------
  reg [DEPTH-1:0] control_enable;
  reg [DEPTH-1:0] vector_enable;

  always @* begin
    vector_next     = vector_reg;
    own_tag_next    = own_tag_reg;
    dst_valid_next  = dst_valid_reg;
    dst_preg_next   = dst_preg_reg;
    branch_next     = branch_reg;
    checkpoint_next = checkpoint_reg;
    for (row = 0; row < DEPTH; row = row + 1) begin
      valid_next[row] = live[row] && !remove[row];
      issued_next[row]    = live[row] && !remove[row] && !reissue[row] &&
          (issued_reg[row] || select_rows[row]);
      own_valid_next[row] = live[row] && own_valid_reg[row] && !own_resolving[row];
      memo_next[row]      = live[row] && !reissue[row] && !verify_now[row] &&
          (memo_reg[row] || memo_set[row]);
      vector_next[row*NUM_TAGS+:NUM_TAGS] = vector_reg[row*NUM_TAGS+:NUM_TAGS] &
          ~clear_terms[row*NUM_TAGS+:NUM_TAGS];

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (insert_valid[slot] && insert_rows[slot*DEPTH+row]) begin
          valid_next[row] = 1'b1;
          issued_next[row] = 1'b0;
          memo_next[row] = 1'b0;
          own_valid_next[row] = insert_own_valid[slot] &&
              !tag_clear[insert_own_tag[slot*TAG_W+:TAG_W]];
          vector_next[row*NUM_TAGS+:NUM_TAGS] = insert_vector[slot*NUM_TAGS+:NUM_TAGS] & ~tag_clear;
          own_tag_next[row*TAG_W+:TAG_W] = insert_own_tag[slot*TAG_W+:TAG_W];
          dst_valid_next[row] = insert_dst_valid[slot];
          dst_preg_next[row*PREG_W+:PREG_W] = insert_dst_preg[slot*PREG_W+:PREG_W];
          branch_next[row] = insert_branch[slot];
          checkpoint_next[row*CKPT_W+:CKPT_W] = insert_checkpoint[slot*CKPT_W+:CKPT_W];
        end
      end

      // Rows evaluate only while they hold a tag, a pending check or a queue
      // event, and their vectors load only when a held column clears.
      control_enable[row] = insert_any[row] || (valid_reg[row] && (row_kill[row] ||
          select_rows[row] || remove[row] || reissue[row] || report_hit[row] ||
          own_resolving[row] || memo_reg[row]));
      vector_enable[row] = insert_any[row] || |clear_terms[row*NUM_TAGS+:NUM_TAGS];
    end
  end

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  genvar row_index;
  generate
    for (row_index = 0; row_index < DEPTH; row_index = row_index + 1) begin : g_row
      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg[row_index]     <= 1'b0;
          issued_reg[row_index]    <= 1'b0;
          own_valid_reg[row_index] <= 1'b0;
          memo_reg[row_index]      <= 1'b0;
        end else if (control_enable[row_index]) begin
          valid_reg[row_index]     <= valid_next[row_index];
          issued_reg[row_index]    <= issued_next[row_index];
          own_valid_reg[row_index] <= own_valid_next[row_index];
          memo_reg[row_index]      <= memo_next[row_index];
        end
      end

      always @(posedge clk) begin
        if (vector_enable[row_index]) begin
          vector_reg[row_index*NUM_TAGS+:NUM_TAGS] <= vector_next[row_index*NUM_TAGS+:NUM_TAGS];
        end
      end

      // payload changes only on insert
      always @(posedge clk) begin
        if (insert_any[row_index]) begin
          own_tag_reg[row_index*TAG_W+:TAG_W]      <= own_tag_next[row_index*TAG_W+:TAG_W];
          dst_valid_reg[row_index]                 <= dst_valid_next[row_index];
          dst_preg_reg[row_index*PREG_W+:PREG_W]   <= dst_preg_next[row_index*PREG_W+:PREG_W];
          branch_reg[row_index]                    <= branch_next[row_index];
          checkpoint_reg[row_index*CKPT_W+:CKPT_W] <= checkpoint_next[row_index*CKPT_W+:CKPT_W];
        end
      end
    end
  endgenerate

endmodule
