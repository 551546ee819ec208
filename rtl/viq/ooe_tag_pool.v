// Speculation tag pool with registered resolve broadcast.
`include "ooe_defs.vh"

module ooe_tag_pool #(
    parameter NUM_TAGS = 16,
    parameter TAG_W    = $clog2(NUM_TAGS)
) (
    input wire clk,
    input wire rst_n,

    // ALLOCATION, rename stage
    input  wire [              `OOE_WIDTH-1:0] alloc_request,
    input  wire [`OOE_WIDTH*`OOE_BRMASK_W-1:0] alloc_br_mask,
    output wire [              `OOE_WIDTH-1:0] alloc_grant,
    output wire [        `OOE_WIDTH*TAG_W-1:0] alloc_tag,
    output wire [                     TAG_W:0] free_count,

    // RESOLUTION
    input  wire [NUM_TAGS-1:0] verify_request,
    input  wire [NUM_TAGS-1:0] misspeculate_request,
    output wire [NUM_TAGS-1:0] tag_clear,
    output wire [NUM_TAGS-1:0] tag_misspeculate,
    output wire [NUM_TAGS-1:0] owned,

    // RECOVERY
    input wire                     kill_valid,
    input wire [`OOE_BRMASK_W-1:0] kill_mask,
    input wire [`OOE_BRMASK_W-1:0] resolve_mask,
    input wire                     flush_valid
);

  localparam SLOTS = `OOE_WIDTH;
  localparam MASK_W = `OOE_BRMASK_W;
  localparam COUNT_W = TAG_W + 1;
  localparam POS_W = 3;  // 0 to SLOTS
  localparam [COUNT_W-1:0] TAG_COUNT = NUM_TAGS[COUNT_W-1:0];

  integer                       slot;
  integer                       tag;

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  reg     [       NUM_TAGS-1:0] owned_reg;
  reg     [NUM_TAGS*MASK_W-1:0] owner_mask_reg;
  reg     [       NUM_TAGS-1:0] clear_reg;
  reg     [       NUM_TAGS-1:0] misspeculate_reg;
  reg     [        COUNT_W-1:0] free_count_reg;
  reg     [    SLOTS*TAG_W-1:0] pick_reg;  // k-th lowest free tag for the k-th request

  reg     [       NUM_TAGS-1:0] owned_next;
  reg     [NUM_TAGS*MASK_W-1:0] owner_mask_next;
  reg     [       NUM_TAGS-1:0] clear_next;
  reg     [       NUM_TAGS-1:0] misspeculate_next;
  reg     [        COUNT_W-1:0] free_count_next;
  reg     [    SLOTS*TAG_W-1:0] pick_next;

  // ---------------------------------------------------------------------------
  // KILL AND FLUSH
  // ---------------------------------------------------------------------------
  reg     [       NUM_TAGS-1:0] dropped;  // owners killed or flushed this cycle

  always @* begin
    for (tag = 0; tag < NUM_TAGS; tag = tag + 1) begin
      dropped[tag] = owned_reg[tag] &&
          (flush_valid || (kill_valid && |(owner_mask_reg[tag*MASK_W+:MASK_W] & kill_mask)));
    end
  end

  // The broadcast leaves the pool straight from its registers. A tag whose owner
  // dies in this cycle is still named, because every holder is younger than the
  // owner and dies with it, and keeping the kill off this path keeps the branch
  // kill and the flush out of every unit's misspeculate squash.
  assign tag_clear        = clear_reg;
  assign tag_misspeculate = misspeculate_reg;
  assign owned            = owned_reg;

  // ---------------------------------------------------------------------------
  // GRANT
  // ---------------------------------------------------------------------------
  reg [      SLOTS-1:0] grant;
  reg [SLOTS*TAG_W-1:0] grant_tag;
  reg [   NUM_TAGS-1:0] granted;
  reg [      POS_W-1:0] position;
  reg [    COUNT_W-1:0] position_wide;

  always @* begin
    grant     = {SLOTS{1'b0}};
    grant_tag = {SLOTS * TAG_W{1'b0}};
    granted   = {NUM_TAGS{1'b0}};
    position  = {POS_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      position_wide = {{(COUNT_W - POS_W) {1'b0}}, position};
      if (alloc_request[slot] && !kill_valid && !flush_valid &&
          (position_wide < free_count_reg)) begin
        grant[slot] = 1'b1;
        grant_tag[slot*TAG_W+:TAG_W] = pick_reg[position*TAG_W+:TAG_W];
        granted[pick_reg[position*TAG_W+:TAG_W]] = 1'b1;
      end
      if (alloc_request[slot]) begin
        position = position + {{(POS_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  assign alloc_grant = grant;
  assign alloc_tag   = grant_tag;
  assign free_count  = free_count_reg;

  // ---------------------------------------------------------------------------
  // OWNERSHIP
  // ---------------------------------------------------------------------------
  reg [NUM_TAGS-1:0] mask_write;

  always @* begin
    owned_next      = (owned_reg & ~tag_clear & ~dropped) | granted;
    owner_mask_next = owner_mask_reg;
    for (tag = 0; tag < NUM_TAGS; tag = tag + 1) begin
      owner_mask_next[tag*MASK_W+:MASK_W] = owner_mask_reg[tag*MASK_W+:MASK_W] & ~resolve_mask;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (grant[slot] && (grant_tag[slot*TAG_W+:TAG_W] == tag[TAG_W-1:0])) begin
          owner_mask_next[tag*MASK_W+:MASK_W] = alloc_br_mask[slot*MASK_W+:MASK_W] & ~resolve_mask;
        end
      end
      mask_write[tag] = granted[tag] ||
          (owned_reg[tag] && |(owner_mask_reg[tag*MASK_W+:MASK_W] & resolve_mask));
    end
  end

  // ---------------------------------------------------------------------------
  // REQUESTS
  // ---------------------------------------------------------------------------
  // A request is taken only for a tag that stays owned through this cycle, so
  // the broadcast of the next cycle never names a free tag.
  reg [NUM_TAGS-1:0] request_live;

  always @* begin
    request_live      = owned_reg & ~tag_clear & ~dropped;
    clear_next        = (verify_request | misspeculate_request) & request_live;
    misspeculate_next = misspeculate_request & request_live;
  end

  // ---------------------------------------------------------------------------
  // FREE TAGS
  // ---------------------------------------------------------------------------
  function automatic [NUM_TAGS-1:0] lowest_one;
    input [NUM_TAGS-1:0] vector;
    begin
      lowest_one = vector & (~vector + {{(NUM_TAGS - 1) {1'b0}}, 1'b1});
    end
  endfunction

  function automatic [TAG_W-1:0] encode;
    input [NUM_TAGS-1:0] onehot;
    integer index;
    begin
      encode = {TAG_W{1'b0}};
      for (index = 0; index < NUM_TAGS; index = index + 1) begin
        if (onehot[index]) begin
          encode = encode | index[TAG_W-1:0];
        end
      end
    end
  endfunction

  reg [NUM_TAGS-1:0] free_left;
  reg [NUM_TAGS-1:0] found;
  reg [ COUNT_W-1:0] owned_total;

  always @* begin
    free_left = ~owned_next;
    pick_next = {SLOTS * TAG_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      found = lowest_one(free_left);
      free_left = free_left & ~found;
      pick_next[slot*TAG_W+:TAG_W] = encode(found);
    end
    owned_total = {COUNT_W{1'b0}};
    for (tag = 0; tag < NUM_TAGS; tag = tag + 1) begin
      owned_total = owned_total + {{(COUNT_W - 1) {1'b0}}, owned_next[tag]};
    end
    free_count_next = TAG_COUNT - owned_total;
  end

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  reg  [SLOTS*TAG_W-1:0] pick_reset;
  wire                   pool_enable;
  wire [   NUM_TAGS-1:0] broadcast_enable;

  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      pick_reset[slot*TAG_W+:TAG_W] = slot[TAG_W-1:0];
    end
  end

  // A broadcast bit loads only while it is set or its own tag is requested.
  // The requests arrive late in the cycle, so no OR over every tag sits in
  // front of the enables.
  assign pool_enable      = (owned_next != owned_reg);
  assign broadcast_enable = clear_reg | verify_request | misspeculate_request;

  always @(posedge clk) begin
    if (!rst_n) begin
      owned_reg      <= {NUM_TAGS{1'b0}};
      free_count_reg <= TAG_COUNT;
      pick_reg       <= pick_reset;
    end else if (pool_enable) begin
      owned_reg      <= owned_next;
      free_count_reg <= free_count_next;
      pick_reg       <= pick_next;
    end
  end

  genvar tag_index;
  generate
    for (tag_index = 0; tag_index < NUM_TAGS; tag_index = tag_index + 1) begin : g_broadcast
      always @(posedge clk) begin
        if (!rst_n) begin
          clear_reg[tag_index]        <= 1'b0;
          misspeculate_reg[tag_index] <= 1'b0;
        end else if (broadcast_enable[tag_index]) begin
          clear_reg[tag_index]        <= clear_next[tag_index];
          misspeculate_reg[tag_index] <= misspeculate_next[tag_index];
        end
      end
    end

    for (tag_index = 0; tag_index < NUM_TAGS; tag_index = tag_index + 1) begin : g_owner_mask
      always @(posedge clk) begin
        if (mask_write[tag_index]) begin
          owner_mask_reg[tag_index*MASK_W+:MASK_W] <= owner_mask_next[tag_index*MASK_W+:MASK_W];
        end
      end
    end
  endgenerate

endmodule
