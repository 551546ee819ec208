// Dependence-matrix issue queue with age-ordered select per port.
`include "ooe_defs.vh"

module ooe_issue_queue #(
    parameter DEPTH     = 24,
    parameter NUM_PORTS = 2,
    parameter NUM_TAGS  = 16,
    parameter TAG_W     = $clog2(NUM_TAGS)
) (
    input wire clk,
    input wire rst_n,

    // INSERT, dispatch stage
    input wire [`OOE_WIDTH-1:0] insert_valid,
    input wire [`OOE_WIDTH*`OOE_MOP_W-1:0] insert_mop,
    input wire [`OOE_WIDTH*`OOE_BRMASK_W-1:0] insert_br_mask,
    input wire [`OOE_WIDTH*`OOE_IQ_PORT_W-1:0] insert_port,
    input wire [`OOE_WIDTH-1:0] insert_own_valid,
    input wire [`OOE_WIDTH*TAG_W-1:0] insert_own_tag,
    output wire [5:0] free_count,
    output wire [5:0] held_count,  // issued rows waiting for their tags
    output wire [5:0] unissued_count,  // valid rows not issued, a cycle late
    output wire [`OOE_WIDTH-1:0] insert_accept,
    output wire [`OOE_WIDTH*DEPTH-1:0] insert_row_select,

    // WAKEUP AND SELECT CONTROL
    input wire [`OOE_NUM_PREGS-1:0] preg_ready,
    input wire [`OOE_ROB_IDX_W-1:0] rob_head,
    input wire                      head_exec_enable,
    input wire [     NUM_PORTS-1:0] select_inhibit,
    input wire [               5:0] reserve_cap,
    input wire [         DEPTH-1:0] row_pending_tags,
    input wire [         DEPTH-1:0] select_inhibit_rows,
    input wire [DEPTH*NUM_TAGS-1:0] row_vector,

    // SELECT, to the scoreboard in the select cycle
    output wire [            NUM_PORTS-1:0] select_valid,
    output wire [NUM_PORTS*`OOE_PREG_W-1:0] select_dst_preg,
    output wire [            NUM_PORTS-1:0] select_own_valid,
    output wire [                DEPTH-1:0] select_rows,

    // ISSUE, register-read stage
    output wire [              NUM_PORTS-1:0] issue_valid,
    output wire [              NUM_PORTS-1:0] issue_issued,     // before the cycle's recovery
    output wire [   NUM_PORTS*`OOE_MOP_W-1:0] issue_mop,
    output wire [NUM_PORTS*`OOE_BRMASK_W-1:0] issue_br_mask,
    output wire [              NUM_PORTS-1:0] issue_own_valid,
    output wire [        NUM_PORTS*TAG_W-1:0] issue_own_tag,
    output wire [     NUM_PORTS*NUM_TAGS-1:0] issue_vector,

    // ROW RELEASE
    input  wire [DEPTH-1:0] remove_rows,
    input  wire [DEPTH-1:0] reissue_rows,
    output wire [DEPTH-1:0] row_kill,

    // TAG BROADCAST
    input wire [NUM_TAGS-1:0] tag_clear,
    input wire [NUM_TAGS-1:0] tag_misspeculate,

    // RETIRE CHECK, ROB indices of the head slots
    input  wire [`OOE_WIDTH*`OOE_ROB_IDX_W-1:0] retire_rob,
    output wire [               `OOE_WIDTH-1:0] retire_busy,

    // RECOVERY
    input wire                     flush_valid,
    input wire                     kill_valid,
    input wire [`OOE_BRMASK_W-1:0] kill_mask,
    input wire [`OOE_BRMASK_W-1:0] resolve_mask
);

  localparam SLOTS = `OOE_WIDTH;
  localparam MOP_W = `OOE_MOP_W;
  localparam MASK_W = `OOE_BRMASK_W;
  localparam PREG_W = `OOE_PREG_W;
  localparam ROB_W = `OOE_ROB_IDX_W;
  localparam ROW_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_W = 6;
  localparam CAP_SUM_W = COUNT_W + 1;
  localparam PICKS_LOW = (SLOTS + 1) / 2;
  localparam PICKS_HIGH = SLOTS / 2;

  // Select reads the destination, ROB index and head-only bit of a row, so
  // those fields live here. The payload store keeps the rest of the micro-op.
  localparam DST_LSB = `OOE_MOP_DST_LSB;
  localparam DST_VALID = `OOE_MOP_DST_VALID;
  localparam ROB_LSB = `OOE_MOP_ROB_LSB;
  localparam ROB_MSB = `OOE_MOP_ROB_MSB;
  localparam HEAD_ONLY = `OOE_MOP_HEAD_ONLY;
  localparam LOW_W = DST_LSB;  // operation and sources
  localparam MIDDLE_W = ROB_LSB - DST_VALID - 1;  // immediate and PC
  localparam UPPER_W = HEAD_ONLY - ROB_MSB - 1;  // checkpoint and queue indices
  localparam TOP_W = MOP_W - HEAD_ONLY - 1;
  localparam PAYLOAD_W = LOW_W + MIDDLE_W + UPPER_W + TOP_W;

  // Cap slack covers this cycle's selects and the selects of the cycle that
  // the registered count has not seen yet.
  localparam [CAP_SUM_W-1:0] CAP_SLACK = 2 * NUM_PORTS;
  localparam [COUNT_W-1:0] DEPTH_COUNT = DEPTH[COUNT_W-1:0];

  // ---------------------------------------------------------------------------
  // ROW STATE
  // ---------------------------------------------------------------------------
  reg     [       DEPTH-1:0] valid_reg;
  reg     [       DEPTH-1:0] issued_reg;  // no-request bit
  reg     [DEPTH*MASK_W-1:0] br_mask_reg;
  reg     [DEPTH*PREG_W-1:0] dst_reg;
  reg     [       DEPTH-1:0] dst_valid_reg;
  reg     [ DEPTH*ROB_W-1:0] rob_reg;
  reg     [       DEPTH-1:0] head_only_reg;
  reg     [ SLOTS*DEPTH-1:0] pick_reg;  // free row offered to each insert position
  reg     [     COUNT_W-1:0] free_count_reg;
  reg     [     COUNT_W-1:0] pending_count_reg;
  reg     [       DEPTH-1:0] own_valid_reg;  // row owns an unresolved tag
  reg     [ DEPTH*TAG_W-1:0] own_tag_reg;

  reg     [       DEPTH-1:0] valid_next;
  reg     [       DEPTH-1:0] issued_next;
  reg     [DEPTH*MASK_W-1:0] br_mask_next;
  reg     [       DEPTH-1:0] br_mask_write;
  reg     [DEPTH*PREG_W-1:0] dst_next;
  reg     [       DEPTH-1:0] dst_valid_next;
  reg     [ DEPTH*ROB_W-1:0] rob_next;
  reg     [       DEPTH-1:0] head_only_next;
  reg     [ SLOTS*DEPTH-1:0] pick_next;
  reg     [     COUNT_W-1:0] free_count_next;
  reg     [     COUNT_W-1:0] pending_count_next;
  reg     [       DEPTH-1:0] own_valid_next;
  reg     [ DEPTH*TAG_W-1:0] own_tag_next;

  integer                    slot;
  integer                    position;
  integer                    row;
  integer                    port;

  function automatic [ROW_W-1:0] row_index;
    input [DEPTH-1:0] rows;
    integer bit_index;
    begin
      row_index = {ROW_W{1'b0}};
      for (bit_index = 0; bit_index < DEPTH; bit_index = bit_index + 1) begin
        row_index = row_index | (bit_index[ROW_W-1:0] & {ROW_W{rows[bit_index]}});
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // INSERT
  // ---------------------------------------------------------------------------
  reg [SLOTS-1:0] insert_live;
  reg [SLOTS*DEPTH-1:0] insert_rows;  // one-hot row per insert slot
  reg [DEPTH-1:0] insert_any;
  reg [SLOTS-1:0] insert_write;
  reg [SLOTS*ROW_W-1:0] insert_index;
  reg [SLOTS*PREG_W-1:0] insert_src1_preg;
  reg [SLOTS-1:0] insert_src1_valid;
  reg [SLOTS*PREG_W-1:0] insert_src2_preg;
  reg [SLOTS-1:0] insert_src2_valid;
  reg [SLOTS*PAYLOAD_W-1:0] insert_payload;

  always @* begin
    insert_rows = {SLOTS * DEPTH{1'b0}};
    position    = 0;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      insert_live[slot] = insert_valid[slot] && !flush_valid &&
          !(kill_valid && |(insert_br_mask[slot*MASK_W+:MASK_W] & kill_mask));
      if (insert_live[slot]) begin
        insert_rows[slot*DEPTH+:DEPTH] = pick_reg[position*DEPTH+:DEPTH];
        position = position + 1;
      end
    end
    insert_any = {DEPTH{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      insert_any = insert_any | insert_rows[slot*DEPTH+:DEPTH];
    end
  end

  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      insert_write[slot] = |insert_rows[slot*DEPTH+:DEPTH];
      insert_index[slot*ROW_W+:ROW_W] = row_index(insert_rows[slot*DEPTH+:DEPTH]);
      insert_src1_preg[slot*PREG_W+:PREG_W] = insert_mop[slot*MOP_W+`OOE_MOP_SRC1_LSB+:PREG_W];
      insert_src1_valid[slot] = insert_mop[slot*MOP_W+`OOE_MOP_SRC1_VALID];
      insert_src2_preg[slot*PREG_W+:PREG_W] = insert_mop[slot*MOP_W+`OOE_MOP_SRC2_LSB+:PREG_W];
      insert_src2_valid[slot] = insert_mop[slot*MOP_W+`OOE_MOP_SRC2_VALID];
      insert_payload[slot*PAYLOAD_W+:PAYLOAD_W] = {
        insert_mop[slot*MOP_W+HEAD_ONLY+1+:TOP_W],
        insert_mop[slot*MOP_W+ROB_MSB+1+:UPPER_W],
        insert_mop[slot*MOP_W+DST_VALID+1+:MIDDLE_W],
        insert_mop[slot*MOP_W+:LOW_W]
      };
    end
  end

  // ---------------------------------------------------------------------------
  // REQUEST
  // ---------------------------------------------------------------------------
  reg  [DEPTH-1:0] row_killed;
  reg  [DEPTH-1:0] row_eligible;
  wire             cap_block;

  assign cap_block = ({1'b0, pending_count_reg} + CAP_SLACK) > {1'b0, reserve_cap};

  always @* begin
    for (row = 0; row < DEPTH; row = row + 1) begin
      row_killed[row] = kill_valid && |(br_mask_reg[row*MASK_W+:MASK_W] & kill_mask);
      row_eligible[row] = valid_reg[row] && !issued_reg[row] && !row_killed[row] &&
          !flush_valid && !(row_pending_tags[row] && cap_block) &&
          !select_inhibit_rows[row] &&
          (!head_only_reg[row] || (head_exec_enable && (rob_reg[row*ROB_W+:ROB_W] == rob_head)));
    end
  end

  // ---------------------------------------------------------------------------
  // WAKEUP AND SELECT
  // ---------------------------------------------------------------------------
  wire [DEPTH*NUM_PORTS-1:0] grant_rows;  // [port*DEPTH+row]

  ooe_issue_matrix #(
      .DEPTH    (DEPTH),
      .NUM_PORTS(NUM_PORTS)
  ) u_matrix (
      .clk              (clk),
      .rst_n            (rst_n),
      .insert_rows      (insert_rows),
      .insert_src1_preg (insert_src1_preg),
      .insert_src1_valid(insert_src1_valid),
      .insert_src2_preg (insert_src2_preg),
      .insert_src2_valid(insert_src2_valid),
      .insert_port      (insert_port),
      .valid_rows       (valid_reg),
      .preg_ready       (preg_ready),
      .row_eligible     (row_eligible),
      .select_inhibit   (select_inhibit),
      .grant_rows       (grant_rows)
  );

  // one-hot read of the granted rows
  reg [         NUM_PORTS-1:0] grant_any;
  reg [             DEPTH-1:0] grant_union;
  reg [   NUM_PORTS*ROW_W-1:0] grant_index;
  reg [  NUM_PORTS*PREG_W-1:0] grant_dst;
  reg [         NUM_PORTS-1:0] grant_dst_valid;
  reg [   NUM_PORTS*ROB_W-1:0] grant_rob;
  reg [         NUM_PORTS-1:0] grant_head_only;
  reg [  NUM_PORTS*MASK_W-1:0] grant_mask;
  reg [         NUM_PORTS-1:0] grant_own_valid;
  reg [   NUM_PORTS*TAG_W-1:0] grant_own_tag;
  reg [NUM_PORTS*NUM_TAGS-1:0] grant_vector;

  always @* begin
    grant_union = {DEPTH{1'b0}};
    grant_dst = {NUM_PORTS * PREG_W{1'b0}};
    grant_dst_valid = {NUM_PORTS{1'b0}};
    grant_rob = {NUM_PORTS * ROB_W{1'b0}};
    grant_head_only = {NUM_PORTS{1'b0}};
    grant_mask = {NUM_PORTS * MASK_W{1'b0}};
    grant_own_valid = {NUM_PORTS{1'b0}};
    grant_own_tag = {NUM_PORTS * TAG_W{1'b0}};
    grant_vector = {NUM_PORTS * NUM_TAGS{1'b0}};
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      grant_any[port] = |grant_rows[port*DEPTH+:DEPTH];
      grant_union = grant_union | grant_rows[port*DEPTH+:DEPTH];
      grant_index[port*ROW_W+:ROW_W] = row_index(grant_rows[port*DEPTH+:DEPTH]);
      for (row = 0; row < DEPTH; row = row + 1) begin
        grant_vector[port*NUM_TAGS+:NUM_TAGS] = grant_vector[port*NUM_TAGS+:NUM_TAGS] |
            (row_vector[row*NUM_TAGS+:NUM_TAGS] & {NUM_TAGS{grant_rows[port*DEPTH+row]}});
        grant_own_valid[port] = grant_own_valid[port] |
            (own_valid_next[row] & grant_rows[port*DEPTH+row]);
        grant_own_tag[port*TAG_W+:TAG_W] = grant_own_tag[port*TAG_W+:TAG_W] |
            (own_tag_reg[row*TAG_W+:TAG_W] & {TAG_W{grant_rows[port*DEPTH+row]}});
        grant_dst[port*PREG_W+:PREG_W] = grant_dst[port*PREG_W+:PREG_W] |
            (dst_reg[row*PREG_W+:PREG_W] & {PREG_W{grant_rows[port*DEPTH+row]}});
        grant_dst_valid[port] = grant_dst_valid[port] |
            (dst_valid_reg[row] & grant_rows[port*DEPTH+row]);
        grant_rob[port*ROB_W+:ROB_W] = grant_rob[port*ROB_W+:ROB_W] |
            (rob_reg[row*ROB_W+:ROB_W] & {ROB_W{grant_rows[port*DEPTH+row]}});
        grant_head_only[port] = grant_head_only[port] |
            (head_only_reg[row] & grant_rows[port*DEPTH+row]);
        grant_mask[port*MASK_W+:MASK_W] = grant_mask[port*MASK_W+:MASK_W] |
            (br_mask_reg[row*MASK_W+:MASK_W] & {MASK_W{grant_rows[port*DEPTH+row]}});
      end
    end
  end

  assign select_valid     = grant_dst_valid;
  assign select_dst_preg  = grant_dst;
  assign select_own_valid = grant_own_valid;
  assign select_rows      = grant_union;

  // ---------------------------------------------------------------------------
  // ROW UPDATE
  // ---------------------------------------------------------------------------
  always @* begin
    dst_next       = dst_reg;
    dst_valid_next = dst_valid_reg;
    rob_next       = rob_reg;
    head_only_next = head_only_reg;
    own_tag_next   = own_tag_reg;
    for (row = 0; row < DEPTH; row = row + 1) begin
      own_valid_next[row] = own_valid_reg[row] && !tag_clear[own_tag_reg[row*TAG_W+:TAG_W]];
      valid_next[row] = insert_any[row] || (valid_reg[row] && !flush_valid && !row_killed[row] &&
          !(remove_rows[row] && issued_reg[row]));
      issued_next[row] = !insert_any[row] && valid_next[row] &&
          ((issued_reg[row] && !reissue_rows[row]) || grant_union[row]);
      br_mask_next[row*MASK_W+:MASK_W] = br_mask_reg[row*MASK_W+:MASK_W] & ~resolve_mask;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (insert_rows[slot*DEPTH+row]) begin
          dst_next[row*PREG_W+:PREG_W] = insert_mop[slot*MOP_W+DST_LSB+:PREG_W];
          dst_valid_next[row] = insert_mop[slot*MOP_W+DST_VALID];
          rob_next[row*ROB_W+:ROB_W] = insert_mop[slot*MOP_W+ROB_LSB+:ROB_W];
          head_only_next[row] = insert_mop[slot*MOP_W+HEAD_ONLY];
          br_mask_next[row*MASK_W+:MASK_W] = insert_br_mask[slot*MASK_W+:MASK_W] & ~resolve_mask;
          own_valid_next[row] = insert_own_valid[slot] &&
              !tag_clear[insert_own_tag[slot*TAG_W+:TAG_W]];
          own_tag_next[row*TAG_W+:TAG_W] = insert_own_tag[slot*TAG_W+:TAG_W];
        end
      end
    end
  end

  // BRANCH MASK ENABLES
  // A mask loads on a resolve or when its row is among the picks offered to
  // this cycle's valid inserts. The picks are counted from insert_valid rather
  // than insert_live to keep the kill off the enable.
  reg [DEPTH-1:0] insert_offer;
  integer offer_count;

  always @* begin
    insert_offer = {DEPTH{1'b0}};
    offer_count  = 0;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (insert_valid[slot]) begin
        insert_offer = insert_offer | pick_reg[offer_count*DEPTH+:DEPTH];
        offer_count  = offer_count + 1;
      end
    end
    br_mask_write = insert_offer | {DEPTH{|resolve_mask}};
  end

  // ---------------------------------------------------------------------------
  // FREE ROWS AND COUNTS
  // ---------------------------------------------------------------------------
  // Insert positions take free rows alternately from the bottom and the top,
  // so two short find-first chains cover four inserts.
  function automatic [DEPTH-1:0] lowest_one;
    input [DEPTH-1:0] vector;
    begin
      lowest_one = vector & (~vector + {{(DEPTH - 1) {1'b0}}, 1'b1});
    end
  endfunction

  function automatic [DEPTH-1:0] reverse_bits;
    input [DEPTH-1:0] vector;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < DEPTH; bit_index = bit_index + 1) begin
        reverse_bits[bit_index] = vector[DEPTH-1-bit_index];
      end
    end
  endfunction

  reg [  DEPTH-1:0] free_low;
  reg [  DEPTH-1:0] free_high;
  reg [  DEPTH-1:0] found;
  reg [COUNT_W-1:0] valid_total;
  reg [COUNT_W-1:0] pending_total;

  always @* begin
    free_low  = ~valid_next;
    free_high = reverse_bits(~valid_next);
    pick_next = {SLOTS * DEPTH{1'b0}};
    for (slot = 0; slot < PICKS_LOW; slot = slot + 1) begin
      found = lowest_one(free_low);
      free_low = free_low & ~found;
      pick_next[2*slot*DEPTH+:DEPTH] = found;
    end
    for (slot = 0; slot < PICKS_HIGH; slot = slot + 1) begin
      found = lowest_one(free_high);
      free_high = free_high & ~found;
      pick_next[(2*slot+1)*DEPTH+:DEPTH] = reverse_bits(found);
    end

    valid_total   = {COUNT_W{1'b0}};
    pending_total = {COUNT_W{1'b0}};
    for (row = 0; row < DEPTH; row = row + 1) begin
      valid_total = valid_total + {{(COUNT_W - 1) {1'b0}}, valid_next[row]};
      pending_total = pending_total +
          {{(COUNT_W - 1) {1'b0}}, valid_reg[row] & issued_reg[row] & row_pending_tags[row]};
    end
    free_count_next = DEPTH_COUNT - valid_total;
    pending_count_next = pending_total;
  end

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  reg [SLOTS*DEPTH-1:0] pick_reset;

  // The picks follow valid_next alone, so they hold while no row changes.
  wire pick_load = valid_next != valid_reg;

  always @* begin
    pick_reset = {SLOTS * DEPTH{1'b0}};
    for (slot = 0; slot < PICKS_LOW; slot = slot + 1) begin
      pick_reset[2*slot*DEPTH+slot] = 1'b1;
    end
    for (slot = 0; slot < PICKS_HIGH; slot = slot + 1) begin
      pick_reset[(2*slot+1)*DEPTH+DEPTH-1-slot] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg         <= {DEPTH{1'b0}};
      issued_reg        <= {DEPTH{1'b0}};
      free_count_reg    <= DEPTH_COUNT;
      pending_count_reg <= {COUNT_W{1'b0}};
      pick_reg          <= pick_reset;
      own_valid_reg     <= {DEPTH{1'b0}};
    end else begin
      own_valid_reg     <= own_valid_next;
      valid_reg         <= valid_next;
      issued_reg        <= issued_next;
      free_count_reg    <= free_count_next;
      pending_count_reg <= pending_count_next;
      if (pick_load) pick_reg <= pick_next;
    end
  end

  // row contents change only on insert and resolve
  genvar mask_row;
  generate
    for (mask_row = 0; mask_row < DEPTH; mask_row = mask_row + 1) begin : g_br_mask
      always @(posedge clk) begin
        if (br_mask_write[mask_row]) begin
          br_mask_reg[mask_row*MASK_W+:MASK_W] <= br_mask_next[mask_row*MASK_W+:MASK_W];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    dst_reg       <= dst_next;
    dst_valid_reg <= dst_valid_next;
    rob_reg       <= rob_next;
    head_only_reg <= head_only_next;
    own_tag_reg   <= own_tag_next;
  end

  assign free_count = free_count_reg;
  assign held_count = pending_count_reg;

  // UNISSUED ROWS
  // Counted from the row registers, so the count lags by a cycle and stays off the select path.
  reg [COUNT_W-1:0] unissued_reg;
  reg [COUNT_W-1:0] unissued_next;

  always @* begin
    unissued_next = {COUNT_W{1'b0}};
    for (row = 0; row < DEPTH; row = row + 1) begin
      unissued_next = unissued_next + {{(COUNT_W - 1) {1'b0}}, valid_reg[row] & ~issued_reg[row]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      unissued_reg <= {COUNT_W{1'b0}};
    end else if (unissued_next != unissued_reg) begin
      unissued_reg <= unissued_next;
    end
  end

  assign unissued_count = unissued_reg;

  // ---------------------------------------------------------------------------
  // PAYLOAD STORE
  // ---------------------------------------------------------------------------
  // A granted row is neither written nor freed in its select cycle, so the
  // store reads it at the grant and the word is the issue packet's micro-op.
  wire [NUM_PORTS*PAYLOAD_W-1:0] issue_payload;

  ooe_ram_multiport #(
      .DEPTH    (DEPTH),
      .WIDTH    (PAYLOAD_W),
      .NUM_WRITE(SLOTS),
      .NUM_READ (NUM_PORTS),
      .ADDR_W   (ROW_W)
  ) u_payload (
      .clk       (clk),
      .write_en  (insert_write),
      .write_addr(insert_index),
      .write_data(insert_payload),
      .read_en   (grant_any),
      .read_addr (grant_index),
      .read_data (issue_payload)
  );

  // ---------------------------------------------------------------------------
  // ISSUE PACKET
  // ---------------------------------------------------------------------------
  reg [         NUM_PORTS-1:0] issue_valid_reg;
  reg [  NUM_PORTS*MASK_W-1:0] issue_br_mask_reg;
  reg [  NUM_PORTS*PREG_W-1:0] issue_dst_reg;
  reg [         NUM_PORTS-1:0] issue_dst_valid_reg;
  reg [   NUM_PORTS*ROB_W-1:0] issue_rob_reg;
  reg [         NUM_PORTS-1:0] issue_head_only_reg;
  reg [         NUM_PORTS-1:0] issue_live;
  reg [         NUM_PORTS-1:0] issue_own_valid_reg;
  reg [   NUM_PORTS*TAG_W-1:0] issue_own_tag_reg;
  reg [         NUM_PORTS-1:0] issue_own_live;
  reg [NUM_PORTS*NUM_TAGS-1:0] issue_vector_reg;
  reg [         NUM_PORTS-1:0] issue_misspeculated;
  reg [   NUM_PORTS*MOP_W-1:0] issue_mop_word;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_reg     <= {NUM_PORTS{1'b0}};
      issue_own_valid_reg <= {NUM_PORTS{1'b0}};
    end else begin
      issue_valid_reg     <= grant_any;
      issue_own_valid_reg <= grant_own_valid;
    end
  end

  genvar issue_port;
  generate
    for (issue_port = 0; issue_port < NUM_PORTS; issue_port = issue_port + 1) begin : g_issue
      always @(posedge clk) begin
        if (grant_any[issue_port]) begin
          issue_br_mask_reg[issue_port*MASK_W+:MASK_W] <=
              grant_mask[issue_port*MASK_W+:MASK_W] & ~resolve_mask;
          issue_dst_reg[issue_port*PREG_W+:PREG_W] <= grant_dst[issue_port*PREG_W+:PREG_W];
          issue_dst_valid_reg[issue_port] <= grant_dst_valid[issue_port];
          issue_rob_reg[issue_port*ROB_W+:ROB_W] <= grant_rob[issue_port*ROB_W+:ROB_W];
          issue_head_only_reg[issue_port] <= grant_head_only[issue_port];
          issue_own_tag_reg[issue_port*TAG_W+:TAG_W] <= grant_own_tag[issue_port*TAG_W+:TAG_W];
          issue_vector_reg[issue_port*NUM_TAGS+:NUM_TAGS] <=
              grant_vector[issue_port*NUM_TAGS+:NUM_TAGS] & ~tag_clear;
        end
      end
    end
  endgenerate

  always @* begin
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      issue_misspeculated[port] = |(issue_vector_reg[port*NUM_TAGS+:NUM_TAGS] & tag_misspeculate);
      issue_live[port] = issue_valid_reg[port] && !flush_valid && !issue_misspeculated[port] &&
          !(kill_valid && |(issue_br_mask_reg[port*MASK_W+:MASK_W] & kill_mask));
      issue_own_live[port] = issue_own_valid_reg[port] &&
          !tag_clear[issue_own_tag_reg[port*TAG_W+:TAG_W]];
      issue_mop_word[port*MOP_W+:MOP_W] = {
        issue_payload[port*PAYLOAD_W+LOW_W+MIDDLE_W+UPPER_W+:TOP_W],
        issue_head_only_reg[port],
        issue_payload[port*PAYLOAD_W+LOW_W+MIDDLE_W+:UPPER_W],
        issue_rob_reg[port*ROB_W+:ROB_W],
        issue_payload[port*PAYLOAD_W+LOW_W+:MIDDLE_W],
        issue_dst_valid_reg[port],
        issue_dst_reg[port*PREG_W+:PREG_W],
        issue_payload[port*PAYLOAD_W+:LOW_W]
      };
    end
  end

  assign issue_valid = issue_live;
  assign issue_issued = issue_valid_reg;
  assign issue_mop = issue_mop_word;
  assign issue_br_mask = issue_br_mask_reg & {NUM_PORTS{~resolve_mask}};
  assign issue_own_valid = issue_own_live;
  assign issue_own_tag = issue_own_tag_reg;
  assign issue_vector = issue_vector_reg & {NUM_PORTS{~tag_clear}};

  // ---------------------------------------------------------------------------
  // VIQ SLICE AND RETIRE VIEWS
  // ---------------------------------------------------------------------------
  reg [SLOTS-1:0] busy;

  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      busy[slot] = 1'b0;
      for (row = 0; row < DEPTH; row = row + 1) begin
        busy[slot] = busy[slot] || (valid_reg[row] &&
            (rob_reg[row*ROB_W+:ROB_W] == retire_rob[slot*ROB_W+:ROB_W]));
      end
    end
  end

  assign insert_accept     = insert_live;
  assign insert_row_select = insert_rows;
  assign row_kill          = valid_reg & (row_killed | {DEPTH{flush_valid}});
  assign retire_busy       = busy;

endmodule
