// Load-queue ordering check: loads that a store's new address overlaps.
`include "ooe_defs.vh"

module ooe_lq_order_check #(
    parameter DEPTH = `OOE_LQ_DEPTH,
    parameter IDX_W = `OOE_LQ_IDX_W
) (
    input wire clk,
    input wire rst_n,

    // QUEUE POSITION
    input wire [        IDX_W-1:0] head,
    input wire [`OOE_SQ_IDX_W-1:0] sq_head,
    input wire [        DEPTH-1:0] in_queue,
    input wire [        DEPTH-1:0] is_killed,

    // ENTRY FIELDS
    input wire [            DEPTH*2-1:0] entry_size,
    input wire [ DEPTH*`OOE_PADDR_W-1:0] entry_addr,
    input wire [ DEPTH*`OOE_PADDR_W-1:0] entry_lap_addr,
    input wire [              DEPTH-1:0] entry_predicted,
    input wire [              DEPTH-1:0] entry_delivered,
    input wire [              DEPTH-1:0] entry_done,
    input wire [DEPTH*`OOE_SQ_IDX_W-1:0] entry_sq,
    input wire [              DEPTH-1:0] entry_sq_full,
    input wire [              DEPTH-1:0] entry_forward,
    input wire [DEPTH*`OOE_SQ_IDX_W-1:0] entry_store,

    // OUTCOME FROM DC2
    input wire                     update_valid,
    input wire [        IDX_W-1:0] update_idx,
    input wire                     update_done,
    input wire [`OOE_SQ_IDX_W-1:0] update_store,
    input wire                     update_forward,

    // STORE WHOSE ADDRESS BECAME KNOWN
    input wire                     check_valid,
    input wire [`OOE_SQ_IDX_W-1:0] check_sq,
    input wire [ `OOE_PADDR_W-4:0] check_word,
    input wire [              7:0] check_mask,
    input wire [    `OOE_XLEN-1:0] check_pc,

    // RESULTS
    output reg  [    DEPTH-1:0] stale_mark,
    output wire                 order_valid,
    output wire [    IDX_W-1:0] order_idx,
    output wire [`OOE_XLEN-1:0] order_store_pc
);

  // The check runs the cycle after the store's address is written. A load in
  // DC1 then already sees that address, and the load in DC2 is taken from its
  // outcome, so it counts as delivered in the same cycle as an entry in
  // ST_DONE. Candidates are registered and the oldest is picked a cycle later.
  localparam [`OOE_SQ_IDX_W:0] SQ_FULL_COUNT = `OOE_SQ_DEPTH;

  reg [DEPTH-1:0] order_cand;
  reg [DEPTH-1:0] order_cand_reg;
  reg [`OOE_XLEN-1:0] order_store_pc_reg;
  reg [7:0] entry_mask;
  reg [`OOE_PADDR_W-1:0] load_addr;
  reg [`OOE_PADDR_W-1:0] lap_addr;
  reg [`OOE_SQ_IDX_W-1:0] load_sq;
  reg [`OOE_SQ_IDX_W-1:0] entry_gap;
  reg [`OOE_SQ_IDX_W:0] entry_older;
  reg [`OOE_SQ_IDX_W-1:0] load_dist;
  reg [`OOE_SQ_IDX_W:0] load_span;
  reg [`OOE_SQ_IDX_W-1:0] forward_dist;
  reg entry_updated;
  reg delivered;
  reg forward;
  reg entry_overlap;
  reg entry_predicted_overlap;
  reg entry_younger;
  reg forward_after;
  integer o;

  wire [`OOE_SQ_IDX_W-1:0] check_gap = check_sq - sq_head;
  wire [`OOE_SQ_IDX_W-1:0] update_dist = update_store - check_sq;

  // CANDIDATES
  always @(*) begin
    for (o = 0; o < DEPTH; o = o + 1) begin
      load_addr = entry_addr[o*`OOE_PADDR_W+:`OOE_PADDR_W];
      lap_addr  = entry_lap_addr[o*`OOE_PADDR_W+:`OOE_PADDR_W];
      load_sq   = entry_sq[o*`OOE_SQ_IDX_W+:`OOE_SQ_IDX_W];
      case (entry_size[o*2+:2])
        2'd0:    entry_mask = 8'h01;
        2'd1:    entry_mask = 8'h03;
        2'd2:    entry_mask = 8'h0f;
        default: entry_mask = 8'hff;
      endcase
      entry_overlap = (load_addr[`OOE_PADDR_W-1:3] == check_word) &&
          (((entry_mask << load_addr[2:0]) & check_mask) != 8'd0);

      // A predicted access ignored older stores without an address, so a store
      // that meets its data before the verifying issue makes that data stale.
      entry_predicted_overlap = entry_predicted[o] && entry_delivered[o] &&
          (lap_addr[`OOE_PADDR_W-1:3] == check_word) &&
          (((entry_mask << lap_addr[2:0]) & check_mask) != 8'd0);

      // the store is among the load's older stores
      entry_gap = load_sq - sq_head;
      if (entry_sq_full[o] && entry_gap == {`OOE_SQ_IDX_W{1'b0}}) entry_older = SQ_FULL_COUNT;
      else entry_older = {1'b0, entry_gap};
      entry_younger = {1'b0, check_gap} < entry_older;

      entry_updated = update_valid && update_idx == o[IDX_W-1:0];
      delivered = entry_done[o] || (entry_updated && update_done);
      // The update is bypassed after the subtract and through gates, so the
      // load queue's store_reg and forward_reg keep multiplexers of their own,
      // which synthesis turns into their enables.
      forward = (entry_updated && update_forward) || (!entry_updated && entry_forward[o]);

      // Data forwarded from a store between this store and the load is current.
      // Distances are taken from this store, and a load distance of zero means
      // that all 32 entries are older than the load.
      load_dist = load_sq - check_sq;
      load_span = (load_dist == {`OOE_SQ_IDX_W{1'b0}}) ? SQ_FULL_COUNT : {1'b0, load_dist};
      forward_dist = entry_updated ? update_dist :
          entry_store[o*`OOE_SQ_IDX_W+:`OOE_SQ_IDX_W] - check_sq;
      forward_after = forward && (forward_dist != {`OOE_SQ_IDX_W{1'b0}}) &&
          ({1'b0, forward_dist} < load_span);

      order_cand[o] = check_valid && in_queue[o] && !is_killed[o] && entry_younger &&
          delivered && entry_overlap && !forward_after;

      // The verifying issue of such an entry fails its check and reads again.
      stale_mark[o] = check_valid && in_queue[o] && !is_killed[o] && entry_younger &&
          entry_predicted_overlap;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) order_cand_reg <= {DEPTH{1'b0}};
    else if (check_valid || (|order_cand_reg)) order_cand_reg <= order_cand;
  end

  always @(posedge clk) begin
    if (check_valid) order_store_pc_reg <= check_pc;
  end

  // OLDEST CANDIDATE, first from the head up, else first from entry 0
  wire [DEPTH-1:0] order_live = order_cand_reg & in_queue & ~is_killed;
  reg [DEPTH-1:0] order_upper;
  reg upper_found;
  reg lower_found;
  reg [IDX_W-1:0] upper_idx;
  reg [IDX_W-1:0] lower_idx;
  integer u;
  always @(*) begin
    upper_found = 1'b0;
    lower_found = 1'b0;
    upper_idx   = {IDX_W{1'b0}};
    lower_idx   = {IDX_W{1'b0}};
    for (u = DEPTH - 1; u >= 0; u = u - 1) begin
      order_upper[u] = order_live[u] && (u[IDX_W-1:0] >= head);
      if (order_upper[u]) begin
        upper_found = 1'b1;
        upper_idx   = u[IDX_W-1:0];
      end
      if (order_live[u]) begin
        lower_found = 1'b1;
        lower_idx   = u[IDX_W-1:0];
      end
    end
  end

  assign order_valid    = lower_found;
  assign order_idx      = upper_found ? upper_idx : lower_idx;
  assign order_store_pc = order_store_pc_reg;

endmodule
