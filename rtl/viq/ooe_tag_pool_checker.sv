// Invariants of the speculation tag pool.
`include "ooe_defs.vh"

module ooe_tag_pool_checker #(
    parameter NUM_TAGS = 16,
    parameter TAG_W    = 4
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire [      `OOE_WIDTH-1:0] alloc_request,
    input wire [      `OOE_WIDTH-1:0] alloc_grant,
    input wire [`OOE_WIDTH*TAG_W-1:0] alloc_tag,
    input wire [             TAG_W:0] free_count,
    input wire [        NUM_TAGS-1:0] verify_request,
    input wire [        NUM_TAGS-1:0] misspeculate_request,
    input wire [        NUM_TAGS-1:0] tag_clear,
    input wire [        NUM_TAGS-1:0] tag_misspeculate,
    input wire [        NUM_TAGS-1:0] owned,
    input wire [        NUM_TAGS-1:0] dropped,
    input wire                        kill_valid,
    input wire                        flush_valid
);

  localparam SLOTS = `OOE_WIDTH;

  // ---------------------------------------------------------------------------
  // GRANT SUMMARIES
  // ---------------------------------------------------------------------------
  logic [NUM_TAGS-1:0] granted;
  logic                grants_fresh;
  logic                grants_ordered;
  logic [NUM_TAGS-1:0] owned_seen_reg;
  logic [NUM_TAGS-1:0] release_seen_reg;  // cleared or dropped last cycle
  logic                started_reg;

  always_comb begin
    granted        = '0;
    grants_fresh   = 1'b1;
    grants_ordered = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (alloc_grant[slot]) begin
        if (granted[alloc_tag[slot*TAG_W+:TAG_W]] || owned[alloc_tag[slot*TAG_W+:TAG_W]]) begin
          grants_fresh = 1'b0;
        end
        granted[alloc_tag[slot*TAG_W+:TAG_W]] = 1'b1;
      end
      // a slot is refused only when every free tag went to an earlier slot
      if (alloc_request[slot] && !alloc_grant[slot] && !kill_valid && !flush_valid && $countones(
              granted
          ) < free_count) begin
        grants_ordered = 1'b0;
      end
      if (alloc_grant[slot] && !alloc_request[slot]) begin
        grants_ordered = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_seen_reg   <= '0;
      release_seen_reg <= '0;
      started_reg      <= 1'b0;
    end else begin
      owned_seen_reg   <= owned;
      release_seen_reg <= tag_clear | dropped;
      started_reg      <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  a_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n) grants_fresh)
  else $error("tag granted while owned or granted twice");

  a_grant_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) grants_ordered)
  else $error("request refused while a tag was free, or grant without request");

  a_grant_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      (kill_valid || flush_valid) |-> alloc_grant == '0)
  else $error("grant in a kill or flush cycle");

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_count == ($bits(
      free_count
  ))'(NUM_TAGS - $countones(
      owned
  )))
  else $error("free count differs from the owned bits");

  a_request_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((verify_request | misspeculate_request) & ~(owned & ~tag_clear & ~dropped)) == '0)
  else $error("request for a tag that is not owned or is resolving");

  a_request_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      (verify_request & misspeculate_request) == '0)
  else $error("verify and misspeculate request for one tag in one cycle");

  a_clear_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tag_clear & ~owned) == '0 && (tag_misspeculate & ~tag_clear) == '0)
  else $error("broadcast of a free tag, or misspeculate outside the clear");

  a_free_on_release :
  assert property (@(posedge clk) disable iff (!rst_n || !started_reg)
      (owned_seen_reg & ~owned & ~release_seen_reg) == '0)
  else $error("tag freed without a clear, kill or flush");

endmodule

bind ooe_tag_pool ooe_tag_pool_checker #(
    .NUM_TAGS(NUM_TAGS),
    .TAG_W   (TAG_W)
) u_tag_pool_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .alloc_request       (alloc_request),
    .alloc_grant         (alloc_grant),
    .alloc_tag           (alloc_tag),
    .free_count          (free_count),
    .verify_request      (verify_request),
    .misspeculate_request(misspeculate_request),
    .tag_clear           (tag_clear),
    .tag_misspeculate    (tag_misspeculate),
    .owned               (owned),
    .dropped             (dropped),
    .kill_valid          (kill_valid),
    .flush_valid         (flush_valid)
);
