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
    input  wire [               `OOE_WIDTH-1:0] insert_valid,
    input  wire [    `OOE_WIDTH*`OOE_MOP_W-1:0] insert_mop,
    input  wire [ `OOE_WIDTH*`OOE_BRMASK_W-1:0] insert_br_mask,
    input  wire [`OOE_WIDTH*`OOE_IQ_PORT_W-1:0] insert_port,
    input  wire [               `OOE_WIDTH-1:0] insert_own_valid,
    input  wire [         `OOE_WIDTH*TAG_W-1:0] insert_own_tag,
    output wire [                          5:0] free_count,
    output wire [               `OOE_WIDTH-1:0] insert_accept,
    output wire [         `OOE_WIDTH*DEPTH-1:0] insert_row_select,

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
  localparam PREGS = `OOE_NUM_PREGS;
  localparam PREG_W = `OOE_PREG_W;
  localparam COUNT_W = 6;
  localparam CAP_SUM_W = COUNT_W + 1;
  localparam PICKS_LOW = (SLOTS + 1) / 2;
  localparam PICKS_HIGH = SLOTS / 2;

  // Cap slack covers this cycle's selects and the selects of the cycle that
  // the registered count has not seen yet.
  localparam [CAP_SUM_W-1:0] CAP_SLACK = 2 * NUM_PORTS;
  localparam [COUNT_W-1:0] DEPTH_COUNT = DEPTH[COUNT_W-1:0];

  // ---------------------------------------------------------------------------
  // ROW STATE
  // ---------------------------------------------------------------------------
  reg     [          DEPTH-1:0] valid_reg;
  reg     [          DEPTH-1:0] issued_reg;  // no-request bit
  reg     [    DEPTH*MOP_W-1:0] payload_reg;
  reg     [   DEPTH*MASK_W-1:0] br_mask_reg;
  reg     [    DEPTH*PREGS-1:0] dep_reg;  // one column per physical register
  reg     [DEPTH*NUM_PORTS-1:0] bound_reg;  // one-hot local port per row
  reg     [    DEPTH*DEPTH-1:0] older_reg;  // [i*DEPTH+j]: row j is older than row i
  reg     [    SLOTS*DEPTH-1:0] pick_reg;  // free row offered to each insert position
  reg     [        COUNT_W-1:0] free_count_reg;
  reg     [        COUNT_W-1:0] pending_count_reg;
  reg     [          DEPTH-1:0] own_valid_reg;  // row owns an unresolved tag
  reg     [    DEPTH*TAG_W-1:0] own_tag_reg;

  reg     [          DEPTH-1:0] valid_next;
  reg     [          DEPTH-1:0] issued_next;
  reg     [    DEPTH*MOP_W-1:0] payload_next;
  reg     [   DEPTH*MASK_W-1:0] br_mask_next;
  reg     [    DEPTH*PREGS-1:0] dep_next;
  reg     [DEPTH*NUM_PORTS-1:0] bound_next;
  reg     [    DEPTH*DEPTH-1:0] older_next;
  reg     [    SLOTS*DEPTH-1:0] pick_next;
  reg     [        COUNT_W-1:0] free_count_next;
  reg     [        COUNT_W-1:0] pending_count_next;
  reg     [          DEPTH-1:0] own_valid_next;
  reg     [    DEPTH*TAG_W-1:0] own_tag_next;

  // ---------------------------------------------------------------------------
  // INSERT
  // ---------------------------------------------------------------------------
  reg     [          SLOTS-1:0] insert_live;
  reg     [    SLOTS*DEPTH-1:0] insert_rows;  // one-hot row per insert slot
  reg     [          DEPTH-1:0] insert_any;
  reg     [    SLOTS*PREGS-1:0] insert_dep;
  reg     [SLOTS*NUM_PORTS-1:0] insert_bound;

  integer                       slot;
  integer                       position;
  integer                       row;
  integer                       col;
  integer                       port;

  function automatic [PREGS-1:0] preg_onehot;
    input [PREG_W-1:0] preg;
    input valid;
    begin
      preg_onehot = {PREGS{1'b0}};
      if (valid && (preg != {PREG_W{1'b0}})) begin
        preg_onehot[preg] = 1'b1;
      end
    end
  endfunction

  always @* begin
    insert_rows  = {SLOTS * DEPTH{1'b0}};
    insert_dep   = {SLOTS * PREGS{1'b0}};
    insert_bound = {SLOTS * NUM_PORTS{1'b0}};
    position     = 0;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      insert_live[slot] = insert_valid[slot] && !flush_valid &&
          !(kill_valid && |(insert_br_mask[slot*MASK_W+:MASK_W] & kill_mask));
      if (insert_live[slot]) begin
        insert_rows[slot*DEPTH+:DEPTH] = pick_reg[position*DEPTH+:DEPTH];
        position = position + 1;
      end
      insert_dep[slot*PREGS+:PREGS] = preg_onehot(insert_mop[slot*MOP_W+`OOE_MOP_SRC1_LSB+:PREG_W],
                                                  insert_mop[slot*MOP_W+`OOE_MOP_SRC1_VALID]) |
          preg_onehot(insert_mop[slot*MOP_W+`OOE_MOP_SRC2_LSB+:PREG_W],
                      insert_mop[slot*MOP_W+`OOE_MOP_SRC2_VALID]);
      for (port = 0; port < NUM_PORTS; port = port + 1) begin
        insert_bound[slot*NUM_PORTS+port] =
            (insert_port[slot*`OOE_IQ_PORT_W+:`OOE_IQ_PORT_W] == port[`OOE_IQ_PORT_W-1:0]);
      end
    end
    insert_any = {DEPTH{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      insert_any = insert_any | insert_rows[slot*DEPTH+:DEPTH];
    end
  end

  // ---------------------------------------------------------------------------
  // REQUEST
  // ---------------------------------------------------------------------------
  reg  [DEPTH-1:0] row_killed;
  reg  [DEPTH-1:0] row_ready;
  reg  [DEPTH-1:0] row_request;
  wire             cap_block;

  assign cap_block = ({1'b0, pending_count_reg} + CAP_SLACK) > {1'b0, reserve_cap};

  always @* begin
    for (row = 0; row < DEPTH; row = row + 1) begin
      row_killed[row] = kill_valid && |(br_mask_reg[row*MASK_W+:MASK_W] & kill_mask);
      row_ready[row] = &(preg_ready | ~dep_reg[row*PREGS+:PREGS]);
      row_request[row] = valid_reg[row] && !issued_reg[row] && !row_killed[row] &&
          !flush_valid && row_ready[row] && !(row_pending_tags[row] && cap_block) &&
          !select_inhibit_rows[row] &&
          (!payload_reg[row*MOP_W+`OOE_MOP_HEAD_ONLY] || (head_exec_enable &&
          (payload_reg[row*MOP_W+`OOE_MOP_ROB_LSB+:`OOE_ROB_IDX_W] == rob_head)));
    end
  end

  // ---------------------------------------------------------------------------
  // SELECT
  // ---------------------------------------------------------------------------
  // Each row is bound to one port, so a port's oldest requester is the row
  // with no older requester on the same port.
  reg [   DEPTH*NUM_PORTS-1:0] grant_rows;  // [port*DEPTH+row]
  reg [         NUM_PORTS-1:0] grant_any;
  reg [             DEPTH-1:0] grant_union;
  reg [         NUM_PORTS-1:0] select_valid_comb;
  reg [  NUM_PORTS*PREG_W-1:0] select_dst_comb;
  reg [   NUM_PORTS*MOP_W-1:0] grant_mop;
  reg [  NUM_PORTS*MASK_W-1:0] grant_mask;
  reg [             DEPTH-1:0] port_request;
  reg [         NUM_PORTS-1:0] grant_own_valid;
  reg [   NUM_PORTS*TAG_W-1:0] grant_own_tag;
  reg [NUM_PORTS*NUM_TAGS-1:0] grant_vector;

  always @* begin
    grant_union = {DEPTH{1'b0}};
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      for (row = 0; row < DEPTH; row = row + 1) begin
        port_request[row] = row_request[row] && bound_reg[row*NUM_PORTS+port] &&
            !select_inhibit[port];
      end
      for (row = 0; row < DEPTH; row = row + 1) begin
        grant_rows[port*DEPTH+row] = port_request[row] &&
            !(|(port_request & older_reg[row*DEPTH+:DEPTH]));
      end
      grant_any[port] = |grant_rows[port*DEPTH+:DEPTH];
      grant_union = grant_union | grant_rows[port*DEPTH+:DEPTH];
    end
  end

  // one-hot read of the granted rows
  always @* begin
    grant_mop = {NUM_PORTS * MOP_W{1'b0}};
    grant_mask = {NUM_PORTS * MASK_W{1'b0}};
    grant_own_valid = {NUM_PORTS{1'b0}};
    grant_own_tag = {NUM_PORTS * TAG_W{1'b0}};
    grant_vector = {NUM_PORTS * NUM_TAGS{1'b0}};
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      for (row = 0; row < DEPTH; row = row + 1) begin
        grant_vector[port*NUM_TAGS+:NUM_TAGS] = grant_vector[port*NUM_TAGS+:NUM_TAGS] |
            (row_vector[row*NUM_TAGS+:NUM_TAGS] & {NUM_TAGS{grant_rows[port*DEPTH+row]}});
        grant_own_valid[port] = grant_own_valid[port] |
            (own_valid_next[row] & grant_rows[port*DEPTH+row]);
        grant_own_tag[port*TAG_W+:TAG_W] = grant_own_tag[port*TAG_W+:TAG_W] |
            (own_tag_reg[row*TAG_W+:TAG_W] & {TAG_W{grant_rows[port*DEPTH+row]}});
        grant_mop[port*MOP_W+:MOP_W] = grant_mop[port*MOP_W+:MOP_W] |
            (payload_reg[row*MOP_W+:MOP_W] & {MOP_W{grant_rows[port*DEPTH+row]}});
        grant_mask[port*MASK_W+:MASK_W] = grant_mask[port*MASK_W+:MASK_W] |
            (br_mask_reg[row*MASK_W+:MASK_W] & {MASK_W{grant_rows[port*DEPTH+row]}});
      end
      select_valid_comb[port] = grant_mop[port*MOP_W+`OOE_MOP_DST_VALID];
      select_dst_comb[port*PREG_W+:PREG_W] = grant_mop[port*MOP_W+`OOE_MOP_DST_LSB+:PREG_W];
    end
  end

  assign select_valid     = select_valid_comb;
  assign select_dst_preg  = select_dst_comb;
  assign select_own_valid = grant_own_valid;
  assign select_rows      = grant_union;

  // ---------------------------------------------------------------------------
  // ROW UPDATE
  // ---------------------------------------------------------------------------
  always @* begin
    payload_next = payload_reg;
    dep_next     = dep_reg;
    bound_next   = bound_reg;
    own_tag_next = own_tag_reg;
    for (row = 0; row < DEPTH; row = row + 1) begin
      own_valid_next[row] = own_valid_reg[row] && !tag_clear[own_tag_reg[row*TAG_W+:TAG_W]];
      valid_next[row] = insert_any[row] || (valid_reg[row] && !flush_valid && !row_killed[row] &&
          !(remove_rows[row] && issued_reg[row]));
      issued_next[row] = !insert_any[row] && valid_next[row] &&
          ((issued_reg[row] && !reissue_rows[row]) || grant_union[row]);
      br_mask_next[row*MASK_W+:MASK_W] = br_mask_reg[row*MASK_W+:MASK_W] & ~resolve_mask;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (insert_rows[slot*DEPTH+row]) begin
          payload_next[row*MOP_W+:MOP_W] = insert_mop[slot*MOP_W+:MOP_W];
          dep_next[row*PREGS+:PREGS] = insert_dep[slot*PREGS+:PREGS];
          bound_next[row*NUM_PORTS+:NUM_PORTS] = insert_bound[slot*NUM_PORTS+:NUM_PORTS];
          br_mask_next[row*MASK_W+:MASK_W] = insert_br_mask[slot*MASK_W+:MASK_W] & ~resolve_mask;
          own_valid_next[row] = insert_own_valid[slot] &&
              !tag_clear[insert_own_tag[slot*TAG_W+:TAG_W]];
          own_tag_next[row*TAG_W+:TAG_W] = insert_own_tag[slot*TAG_W+:TAG_W];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AGE MATRIX
  // ---------------------------------------------------------------------------
  // A new row is younger than every valid row and than the rows written by
  // lower insert slots in the same cycle.
  reg [SLOTS*DEPTH-1:0] earlier_rows;

  always @* begin
    earlier_rows = {SLOTS * DEPTH{1'b0}};
    for (slot = 1; slot < SLOTS; slot = slot + 1) begin
      earlier_rows[slot*DEPTH+:DEPTH] = earlier_rows[(slot-1)*DEPTH+:DEPTH] |
          insert_rows[(slot-1)*DEPTH+:DEPTH];
    end
    older_next = older_reg;
    for (row = 0; row < DEPTH; row = row + 1) begin
      for (col = 0; col < DEPTH; col = col + 1) begin
        if (insert_any[col] && !insert_any[row]) begin
          older_next[row*DEPTH+col] = 1'b0;
        end
      end
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (insert_rows[slot*DEPTH+row]) begin
          older_next[row*DEPTH+:DEPTH] = (valid_reg & ~insert_any) |
              earlier_rows[slot*DEPTH+:DEPTH];
        end
      end
    end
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
      older_reg         <= {DEPTH * DEPTH{1'b0}};
      free_count_reg    <= DEPTH_COUNT;
      pending_count_reg <= {COUNT_W{1'b0}};
      pick_reg          <= pick_reset;
      own_valid_reg     <= {DEPTH{1'b0}};
    end else begin
      own_valid_reg     <= own_valid_next;
      valid_reg         <= valid_next;
      issued_reg        <= issued_next;
      older_reg         <= older_next;
      free_count_reg    <= free_count_next;
      pending_count_reg <= pending_count_next;
      pick_reg          <= pick_next;
    end
  end

  // row contents change only on insert and resolve
  always @(posedge clk) begin
    payload_reg <= payload_next;
    dep_reg     <= dep_next;
    bound_reg   <= bound_next;
    br_mask_reg <= br_mask_next;
    own_tag_reg <= own_tag_next;
  end

  assign free_count = free_count_reg;

  // ---------------------------------------------------------------------------
  // ISSUE PACKET
  // ---------------------------------------------------------------------------
  reg [         NUM_PORTS-1:0] issue_valid_reg;
  reg [   NUM_PORTS*MOP_W-1:0] issue_mop_reg;
  reg [  NUM_PORTS*MASK_W-1:0] issue_br_mask_reg;
  reg [         NUM_PORTS-1:0] issue_live;
  reg [         NUM_PORTS-1:0] issue_own_valid_reg;
  reg [   NUM_PORTS*TAG_W-1:0] issue_own_tag_reg;
  reg [         NUM_PORTS-1:0] issue_own_live;
  reg [NUM_PORTS*NUM_TAGS-1:0] issue_vector_reg;
  reg [         NUM_PORTS-1:0] issue_misspeculated;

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
          issue_mop_reg[issue_port*MOP_W+:MOP_W] <= grant_mop[issue_port*MOP_W+:MOP_W];
          issue_br_mask_reg[issue_port*MASK_W+:MASK_W] <=
              grant_mask[issue_port*MASK_W+:MASK_W] & ~resolve_mask;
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
    end
  end

  assign issue_valid = issue_live;
  assign issue_mop = issue_mop_reg;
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
            (payload_reg[row*MOP_W+`OOE_MOP_ROB_LSB+:`OOE_ROB_IDX_W] ==
            retire_rob[slot*`OOE_ROB_IDX_W+:`OOE_ROB_IDX_W]));
      end
    end
  end

  assign insert_accept     = insert_live;
  assign insert_row_select = insert_rows;
  assign row_kill          = valid_reg & (row_killed | {DEPTH{flush_valid}});
  assign retire_busy       = busy;

endmodule
