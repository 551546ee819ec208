// Load queue: circular entries with wait states and an oldest-first replay pick.
`include "ooe_defs.vh"

module ooe_load_queue #(
    parameter NUM_TAGS = 16,
    parameter TAG_W    = $clog2(NUM_TAGS)
) (
    input wire clk,
    input wire rst_n,

    // ALLOCATION AND CHECKPOINTS
    input  wire [                            2:0] alloc_count,
    input  wire [                 `OOE_WIDTH-1:0] alloc_predicted,
    input  wire [                 `OOE_WIDTH-1:0] alloc_fill_allow,
    input  wire [`OOE_WIDTH*`OOE_LAP_ENTRY_W-1:0] alloc_lap_entry,
    input  wire [                 `OOE_WIDTH-1:0] alloc_lap_valid,
    input  wire [    `OOE_WIDTH*`OOE_PADDR_W-1:0] alloc_lap_addr,
    input  wire [     `OOE_WIDTH*`OOE_PREG_W-1:0] alloc_dst_preg,
    input  wire [           `OOE_WIDTH*TAG_W-1:0] alloc_own_tag,
    input  wire [               `OOE_WIDTH*3-1:0] alloc_func,
    input  wire [   `OOE_WIDTH*`OOE_SQ_IDX_W-1:0] alloc_sq,
    input  wire [              `OOE_BRMASK_W-1:0] alloc_br_mask,     // one mask for the group
    input  wire                                   ckpt_take_valid,
    input  wire [                `OOE_CKPT_W-1:0] ckpt_take_id,
    output wire [              `OOE_LQ_IDX_W-1:0] tail,
    output wire [                `OOE_LQ_IDX_W:0] free_count,

    // STORE-SET WAIT of each allocated load
    input wire [              `OOE_WIDTH-1:0] alloc_wait_valid,
    input wire [`OOE_WIDTH*`OOE_SQ_IDX_W-1:0] alloc_wait_sq,

    // RECOVERY AND COMMIT
    input wire                     flush_valid,
    input wire                     kill_valid,
    input wire [  `OOE_CKPT_W-1:0] kill_ckpt,
    input wire [`OOE_BRMASK_W-1:0] resolve_mask,
    input wire [              2:0] commit_count,

    // ADDRESS-STAGE WRITE, queue-issued loads and LR
    input  wire                      ag_write_valid,
    input  wire [ `OOE_LQ_IDX_W-1:0] ag_write_idx,
    input  wire                      ag_write_atomic,
    input  wire [`OOE_ROB_IDX_W-1:0] ag_write_rob,
    input  wire [   `OOE_PREG_W-1:0] ag_write_dst,
    input  wire                      ag_write_dst_valid,
    input  wire [               2:0] ag_write_func,
    input  wire [ `OOE_SQ_IDX_W-1:0] ag_write_sq,
    input  wire [  `OOE_PADDR_W-1:0] ag_write_addr,
    input  wire [ `OOE_BRMASK_W-1:0] ag_write_br_mask,
    input  wire [     `OOE_XLEN-1:0] ag_write_pc,
    input  wire [      NUM_TAGS-1:0] ag_write_vector,
    output wire [ `OOE_LQ_DEPTH-1:0] sq_full_flags,

    // VERIFYING ISSUE, entry of the load at the address stage
    input  wire [`OOE_LQ_IDX_W-1:0] check_idx,
    output wire                     check_predicted,
    output wire                     check_delivered,
    output wire                     check_stale,
    output wire                     check_dropped,
    output wire                     check_lap_valid,
    output wire [ `OOE_PADDR_W-1:0] check_lap_addr,

    // TAG BROADCASTS
    input wire [NUM_TAGS-1:0] tag_clear,
    input wire [NUM_TAGS-1:0] tag_misspeculate,
    input wire                issue_own_valid,
    input wire [   TAG_W-1:0] issue_own_tag,

    // PREDICTED ACCESS PICK AND RESULT
    output wire                        access_valid,
    output wire [   `OOE_LQ_IDX_W-1:0] access_idx,
    output wire [    `OOE_PADDR_W-1:0] access_addr,
    output wire [                 2:0] access_func,
    output wire [     `OOE_PREG_W-1:0] access_dst,
    output wire [           TAG_W-1:0] access_tag,
    output wire [   `OOE_SQ_IDX_W-1:0] access_sq,
    output wire                        access_sq_full,
    output wire [   `OOE_BRMASK_W-1:0] access_br_mask,
    output wire                        access_fill_allow,
    input  wire                        access_take,
    input  wire                        access_done_valid,
    input  wire [   `OOE_LQ_IDX_W-1:0] access_done_idx,
    input  wire                        access_done_deliver,
    input  wire                        access_flush,
    input  wire [`OOE_LAP_ENTRY_W-1:0] access_flush_entry,

    // STORE-SET WAIT of the load in DC1
    input  wire [`OOE_LQ_IDX_W-1:0] dc1_idx,
    output wire                     dc1_wait,

    // REPLAY PICK
    output wire                      pick_valid,
    output wire [ `OOE_LQ_IDX_W-1:0] pick_idx,
    output wire [`OOE_ROB_IDX_W-1:0] pick_rob,
    output wire [   `OOE_PREG_W-1:0] pick_dst,
    output wire                      pick_dst_valid,
    output wire [               2:0] pick_func,
    output wire [ `OOE_SQ_IDX_W-1:0] pick_sq,
    output wire                      pick_sq_full,
    output wire [  `OOE_PADDR_W-1:0] pick_addr,
    output wire [ `OOE_BRMASK_W-1:0] pick_br_mask,
    output wire                      pick_fault,
    output wire [      NUM_TAGS-1:0] pick_vector,
    input  wire                      replay_take,

    // OUTCOME FROM DC2
    input wire                     update_valid,
    input wire [`OOE_LQ_IDX_W-1:0] update_idx,
    input wire                     update_done,
    input wire                     update_sta,
    input wire                     update_fill,
    input wire                     update_mshr_wait,
    input wire                     update_drain,
    input wire                     update_block,
    input wire [              3:0] update_mshr,
    input wire [`OOE_SQ_IDX_W-1:0] update_store,
    input wire                     update_forward,

    // WAKEUP EVENTS
    input wire                     fill_valid,
    input wire [              3:0] fill_mshr,
    input wire                     fill_error,
    input wire                     mshr_free,
    input wire [`OOE_SQ_IDX_W-1:0] sq_head,
    input wire [`OOE_SQ_DEPTH-1:0] sq_addr_pending,
    input wire                     sq_release,
    input wire                     sq_full_next,
    input wire [`OOE_SQ_DEPTH-1:0] sq_vector_empty,

    // ORDERING CHECK of a store whose address became known
    input wire                     check_valid,
    input wire [`OOE_SQ_IDX_W-1:0] check_sq,
    input wire [ `OOE_PADDR_W-4:0] check_word,
    input wire [              7:0] check_mask,
    input wire [    `OOE_XLEN-1:0] check_pc,

    // VIOLATION, the oldest load found by the check
    output wire                      order_valid,
    output wire [`OOE_ROB_IDX_W-1:0] order_rob,
    output wire [     `OOE_XLEN-1:0] order_load_pc,
    output wire [     `OOE_XLEN-1:0] order_store_pc,

    // TRACE WINDOW
    output wire [`OOE_WIDTH*`OOE_PADDR_W-1:0] lq_window_addr,
    output wire [           `OOE_WIDTH*2-1:0] lq_window_size
);

  localparam DEPTH = `OOE_LQ_DEPTH;
  localparam IDX_W = `OOE_LQ_IDX_W;
  localparam PTR_W = `OOE_LQ_IDX_W + 1;

  // entry states
  localparam [3:0] ST_FREE = 4'd0;
  localparam [3:0] ST_ALLOC = 4'd1;
  localparam [3:0] ST_PIPE = 4'd2;
  localparam [3:0] ST_STA = 4'd3;
  localparam [3:0] ST_FILL = 4'd4;
  localparam [3:0] ST_MSHR = 4'd5;
  localparam [3:0] ST_DRAIN = 4'd6;
  localparam [3:0] ST_READY = 4'd7;
  localparam [3:0] ST_DONE = 4'd8;
  localparam [3:0] ST_ATOMIC = 4'd9;
  localparam [3:0] ST_BLOCK = 4'd10;

  // POINTER ARITHMETIC, index with a wrap bit, modulo DEPTH
  function automatic [PTR_W-1:0] ptr_add;
    input [PTR_W-1:0] ptr;
    input [2:0] amount;
    reg [IDX_W:0] sum;
    begin
      sum = {1'b0, ptr[IDX_W-1:0]} + {{(IDX_W - 2) {1'b0}}, amount};
      if (sum >= DEPTH[IDX_W:0]) ptr_add = {~ptr[IDX_W], sum[IDX_W-1:0] - DEPTH[IDX_W-1:0]};
      else ptr_add = {ptr[IDX_W], sum[IDX_W-1:0]};
    end
  endfunction

  function automatic [IDX_W:0] ptr_dist;
    input [PTR_W-1:0] newer;
    input [PTR_W-1:0] older;
    begin
      if (newer[IDX_W] == older[IDX_W])
        ptr_dist = {1'b0, newer[IDX_W-1:0]} - {1'b0, older[IDX_W-1:0]};
      else ptr_dist = {1'b0, newer[IDX_W-1:0]} + DEPTH[IDX_W:0] - {1'b0, older[IDX_W-1:0]};
    end
  endfunction

  function automatic [IDX_W-1:0] idx_rel;
    input [IDX_W-1:0] idx;
    input [IDX_W-1:0] base;
    begin
      if (idx >= base) idx_rel = idx - base;
      else idx_rel = idx + DEPTH[IDX_W-1:0] - base;
    end
  endfunction

  function automatic [IDX_W-1:0] idx_wrap;
    input [IDX_W:0] sum;
    begin
      if (sum >= DEPTH[IDX_W:0]) idx_wrap = sum[IDX_W-1:0] - DEPTH[IDX_W-1:0];
      else idx_wrap = sum[IDX_W-1:0];
    end
  endfunction

  // STATE
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] tail_reg;
  reg [PTR_W-1:0] snap_reg[0:`OOE_NUM_CKPT-1];

  reg [3:0] state_reg[0:DEPTH-1];
  reg [DEPTH-1:0] sq_full_reg;
  reg [DEPTH-1:0] fault_reg;

  // payload, written at the address stage
  reg [`OOE_ROB_IDX_W-1:0] rob_reg[0:DEPTH-1];
  reg [`OOE_PREG_W-1:0] dst_reg[0:DEPTH-1];
  reg [DEPTH-1:0] dst_valid_reg;
  reg [2:0] func_reg[0:DEPTH-1];
  reg [`OOE_SQ_IDX_W-1:0] sq_reg[0:DEPTH-1];
  reg [`OOE_PADDR_W-1:0] addr_reg[0:DEPTH-1];
  reg [`OOE_BRMASK_W-1:0] br_mask_reg[0:DEPTH-1];
  reg [3:0] mshr_reg[0:DEPTH-1];
  reg [`OOE_SQ_IDX_W-1:0] store_reg[0:DEPTH-1];
  reg [DEPTH-1:0] forward_reg;
  reg [`OOE_XLEN-1:0] pc_reg[0:DEPTH-1];

  // store-set wait, written at allocation
  reg [DEPTH-1:0] wait_valid_reg;
  reg [`OOE_SQ_IDX_W-1:0] wait_sq_reg[0:DEPTH-1];


  // predicted-access fields, written at allocation
  reg [DEPTH-1:0] predicted_reg;
  reg [DEPTH-1:0] lap_valid_reg;
  reg [DEPTH-1:0] pending_reg;  // predicted access not yet sent
  reg [DEPTH-1:0] delivered_reg;  // predicted data written and announced
  reg [DEPTH-1:0] stale_reg;  // an older store's address met the predicted access later
  reg [DEPTH-1:0] fill_allow_reg;  // the access may start a line fill
  reg [DEPTH-1:0] dropped_reg;  // a wrong check of the same LAP entry dropped the access unsent
  reg [`OOE_LAP_ENTRY_W-1:0] lap_entry_reg[0:DEPTH-1];
  wire [DEPTH-1:0] stale_mark;
  reg [`OOE_PADDR_W-1:0] lap_addr_reg[0:DEPTH-1];
  reg [`OOE_PREG_W-1:0] access_dst_reg[0:DEPTH-1];
  reg [TAG_W-1:0] own_tag_reg[0:DEPTH-1];

  // tags the load's address depends on, from its queue issue
  reg [NUM_TAGS-1:0] vector_reg[0:DEPTH-1];

  // registered picks
  wire replay_picked;
  wire [IDX_W-1:0] replay_idx;
  wire access_picked;
  wire [IDX_W-1:0] access_pick_idx;

  // POINTERS
  wire [IDX_W:0] count_now = ptr_dist(tail_reg, head_reg);
  wire [PTR_W-1:0] tail_alloc = ptr_add(tail_reg, alloc_count);
  wire [PTR_W-1:0] head_commit = ptr_add(head_reg, commit_count);
  wire [PTR_W-1:0] kill_tail = snap_reg[kill_ckpt];
  wire [IDX_W:0] kill_keep = ptr_dist(kill_tail, head_reg);
  wire alloc_live = !flush_valid && !kill_valid;

  reg [PTR_W-1:0] tail_next;
  always @(*) begin
    if (flush_valid) tail_next = head_commit;
    else if (kill_valid) tail_next = kill_tail;
    else tail_next = tail_alloc;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= {PTR_W{1'b0}};
      tail_reg <= {PTR_W{1'b0}};
    end else begin
      head_reg <= head_commit;
      tail_reg <= tail_next;
    end
  end

  // checkpoint snapshots of the tail after this cycle's allocation
  integer c;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < `OOE_NUM_CKPT; c = c + 1) snap_reg[c] <= {PTR_W{1'b0}};
    end else if (ckpt_take_valid && alloc_live) begin
      snap_reg[ckpt_take_id] <= tail_alloc;
    end
  end

  assign tail       = tail_reg[IDX_W-1:0];
  assign free_count = DEPTH[IDX_W:0] - count_now;

  // PER-ENTRY POSITION
  reg     [        IDX_W-1:0] rel                                            [0:DEPTH-1];
  reg     [        DEPTH-1:0] in_queue;
  reg     [        DEPTH-1:0] is_alloc;
  reg     [        DEPTH-1:0] is_commit;
  reg     [        DEPTH-1:0] is_killed;
  reg     [        DEPTH-1:0] sta_clear;
  reg     [        DEPTH-1:0] wait_pending;
  reg     [`OOE_SQ_IDX_W-1:0] wait_gap;
  reg     [        DEPTH-1:0] store_gone;
  reg     [        DEPTH-1:0] ready_vec;
  reg     [        DEPTH-1:0] pending_vec;
  reg     [        DEPTH-1:0] vector_empty;
  reg     [        DEPTH-1:0] vector_kill;
  reg     [        DEPTH-1:0] cancel_hit;
  reg     [        DEPTH-1:0] flush_hit;
  reg     [        DEPTH-1:0] store_empty;
  reg     [              1:0] alloc_slot                                     [0:DEPTH-1];
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [        IDX_W-1:0] alloc_rel;  // a group holds at most four loads
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [  `OOE_SQ_IDX_W:0] older_stores;
  reg     [`OOE_SQ_IDX_W-1:0] sq_gap;
  integer                     e;
  integer                     s;
  integer                     q;
  always @(*) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      rel[e] = idx_rel(e[IDX_W-1:0], head_reg[IDX_W-1:0]);
      in_queue[e] = {1'b0, rel[e]} < count_now;
      is_alloc[e] = alloc_live && ({1'b0, idx_rel(e[IDX_W-1:0], tail_reg[IDX_W-1:0])} <
                                   {{(IDX_W - 2) {1'b0}}, alloc_count});
      is_commit[e] = {1'b0, rel[e]} < {{(IDX_W - 2) {1'b0}}, commit_count};
      is_killed[e] = flush_valid || (kill_valid && ({1'b0, rel[e]} >= kill_keep));

      // The named store holds the load only while it is older than the load
      // and has no address, so a store that left the queue or was killed, or
      // a younger store that took its entry, never holds it.
      sq_gap = sq_reg[e] - sq_head;
      if (sq_full_reg[e] && sq_gap == {`OOE_SQ_IDX_W{1'b0}}) older_stores = `OOE_SQ_DEPTH;
      else older_stores = {1'b0, sq_gap};
      wait_gap = wait_sq_reg[e] - sq_head;
      wait_pending[e] = wait_valid_reg[e] && ({1'b0, wait_gap} < older_stores) &&
          sq_addr_pending[wait_sq_reg[e]];
      sta_clear[e] = !wait_pending[e];

      // A drain wait compares the store's age with the head, not its entry
      // valid bit, because a store released in the load's DC2 cycle can have
      // its entry reused by a younger store in the next cycle.
      store_gone[e] = {1'b0, store_reg[e] - sq_head} >= older_stores;

      // A predicted load replays only once its vector is empty, because its
      // consumers do not carry the tags of its base.
      vector_empty[e] = vector_reg[e] == {NUM_TAGS{1'b0}};
      vector_kill[e] = (vector_reg[e] & tag_misspeculate) != {NUM_TAGS{1'b0}};
      ready_vec[e] = in_queue[e] && (state_reg[e] == ST_READY) &&
          (!predicted_reg[e] || vector_empty[e]) && !vector_kill[e];

      // predicted access, cancelled once the load's row is selected
      cancel_hit[e] = issue_own_valid && predicted_reg[e] && own_tag_reg[e] == issue_own_tag;
      pending_vec[e] = in_queue[e] && pending_reg[e] && !cancel_hit[e];

      // A wrong check drops only the unsent accesses of its own LAP entry.
      flush_hit[e] = access_flush && lap_entry_reg[e] == access_flush_entry;

      alloc_rel = idx_rel(e[IDX_W-1:0], tail_reg[IDX_W-1:0]);
      alloc_slot[e] = alloc_rel[1:0];
      store_empty[e] = sq_vector_empty[store_reg[e]];
    end
  end

  // ENTRY STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < DEPTH; s = s + 1) state_reg[s] <= ST_FREE;
      sq_full_reg <= {DEPTH{1'b0}};
      fault_reg   <= {DEPTH{1'b0}};
    end else begin
      for (s = 0; s < DEPTH; s = s + 1) begin
        if (is_alloc[s]) begin
          state_reg[s]   <= ST_ALLOC;
          sq_full_reg[s] <= sq_full_next;
          fault_reg[s]   <= 1'b0;
        end else if (is_killed[s] || (in_queue[s] && is_commit[s])) begin
          state_reg[s] <= ST_FREE;
        end else begin
          if (sq_release) sq_full_reg[s] <= 1'b0;

          // A queue issue brings the load's own address, so a fill error
          // left by a predicted access to another line must not stay.
          if (ag_write_valid && ag_write_idx == s[IDX_W-1:0]) begin
            state_reg[s] <= ag_write_atomic ? ST_ATOMIC : ST_PIPE;
            fault_reg[s] <= 1'b0;
          end else if (vector_kill[s]) begin
            state_reg[s] <= ST_ALLOC;
          end else if (replay_take && replay_idx == s[IDX_W-1:0]) begin
            state_reg[s] <= ST_PIPE;
          end else if (update_valid && update_idx == s[IDX_W-1:0]) begin
            if (update_done) state_reg[s] <= ST_DONE;
            else if (update_sta) state_reg[s] <= ST_STA;
            else if (update_fill) state_reg[s] <= ST_FILL;
            else if (update_mshr_wait) state_reg[s] <= ST_MSHR;
            else if (update_drain) state_reg[s] <= ST_DRAIN;
            else if (update_block) state_reg[s] <= ST_BLOCK;
            else state_reg[s] <= ST_READY;
          end else begin
            case (state_reg[s])
              ST_STA:   if (sta_clear[s]) state_reg[s] <= ST_READY;
              ST_FILL: begin
                if (fill_valid && fill_mshr == mshr_reg[s]) begin
                  state_reg[s] <= ST_READY;
                  fault_reg[s] <= fill_error;
                end
              end
              ST_MSHR:  if (mshr_free) state_reg[s] <= ST_READY;
              ST_DRAIN: if (store_gone[s]) state_reg[s] <= ST_READY;
              ST_BLOCK: if (store_empty[s] || store_gone[s]) state_reg[s] <= ST_READY;
              default:  ;
            endcase
          end
        end
      end
    end
  end

  // PREDICTED-ACCESS STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      predicted_reg <= {DEPTH{1'b0}};
      pending_reg   <= {DEPTH{1'b0}};
      delivered_reg <= {DEPTH{1'b0}};
      stale_reg     <= {DEPTH{1'b0}};
      dropped_reg   <= {DEPTH{1'b0}};
    end else begin
      for (s = 0; s < DEPTH; s = s + 1) begin
        if (is_alloc[s]) begin
          predicted_reg[s] <= alloc_predicted[alloc_slot[s]];
          pending_reg[s]   <= alloc_predicted[alloc_slot[s]];
          delivered_reg[s] <= 1'b0;
          stale_reg[s]     <= 1'b0;
          dropped_reg[s]   <= 1'b0;
        end else if (is_killed[s]) begin
          pending_reg[s] <= 1'b0;
        end else begin
          if (cancel_hit[s] || flush_hit[s] || (access_take && access_pick_idx == s[IDX_W-1:0]) ||
              (ag_write_valid && ag_write_idx == s[IDX_W-1:0]))
            pending_reg[s] <= 1'b0;
          if (flush_hit[s] && pending_vec[s] &&
              !(access_take && access_pick_idx == s[IDX_W-1:0]) &&
              !(ag_write_valid && ag_write_idx == s[IDX_W-1:0]))
            dropped_reg[s] <= 1'b1;
          if (access_done_valid && access_done_deliver && access_done_idx == s[IDX_W-1:0])
            delivered_reg[s] <= 1'b1;
          if (stale_mark[s]) stale_reg[s] <= 1'b1;
        end
      end
    end
  end


  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < DEPTH; s = s + 1) vector_reg[s] <= {NUM_TAGS{1'b0}};
    end else begin
      for (s = 0; s < DEPTH; s = s + 1) begin
        if (is_alloc[s]) vector_reg[s] <= {NUM_TAGS{1'b0}};
        else if (ag_write_valid && ag_write_idx == s[IDX_W-1:0])
          vector_reg[s] <= ag_write_vector & ~tag_clear;
        else if ((vector_reg[s] & tag_clear) != {NUM_TAGS{1'b0}})
          vector_reg[s] <= vector_reg[s] & ~tag_clear;
      end
    end
  end

  // ALLOCATION FIELDS BY SLOT
  wire [    `OOE_PADDR_W-1:0] slot_lap_addr [0:`OOE_WIDTH-1];
  wire [     `OOE_PREG_W-1:0] slot_dst      [0:`OOE_WIDTH-1];
  wire [           TAG_W-1:0] slot_tag      [0:`OOE_WIDTH-1];
  wire [                 2:0] slot_func     [0:`OOE_WIDTH-1];
  wire [   `OOE_SQ_IDX_W-1:0] slot_sq       [0:`OOE_WIDTH-1];
  wire [`OOE_LAP_ENTRY_W-1:0] slot_lap_entry[0:`OOE_WIDTH-1];

  genvar g;
  generate
    for (g = 0; g < `OOE_WIDTH; g = g + 1) begin : g_alloc_slot
      assign slot_lap_addr[g]  = alloc_lap_addr[g*`OOE_PADDR_W+:`OOE_PADDR_W];
      assign slot_dst[g]       = alloc_dst_preg[g*`OOE_PREG_W+:`OOE_PREG_W];
      assign slot_tag[g]       = alloc_own_tag[g*TAG_W+:TAG_W];
      assign slot_func[g]      = alloc_func[g*3+:3];
      assign slot_sq[g]        = alloc_sq[g*`OOE_SQ_IDX_W+:`OOE_SQ_IDX_W];
      assign slot_lap_entry[g] = alloc_lap_entry[g*`OOE_LAP_ENTRY_W+:`OOE_LAP_ENTRY_W];
    end
  endgenerate

  // PAYLOAD
  always @(posedge clk) begin
    for (q = 0; q < DEPTH; q = q + 1) begin
      if (is_alloc[q]) begin
        lap_valid_reg[q]  <= alloc_lap_valid[alloc_slot[q]];
        lap_addr_reg[q]   <= slot_lap_addr[alloc_slot[q]];
        access_dst_reg[q] <= slot_dst[alloc_slot[q]];
        own_tag_reg[q]    <= slot_tag[alloc_slot[q]];
        fill_allow_reg[q] <= alloc_fill_allow[alloc_slot[q]];
        lap_entry_reg[q]  <= slot_lap_entry[alloc_slot[q]];
      end

      // The access needs the size and store-queue position before the address stage.
      if (is_alloc[q]) begin
        func_reg[q] <= slot_func[alloc_slot[q]];
        sq_reg[q]   <= slot_sq[alloc_slot[q]];
      end else if (ag_write_valid && ag_write_idx == q[IDX_W-1:0]) begin
        func_reg[q] <= ag_write_func;
        sq_reg[q]   <= ag_write_sq;
      end

      if (ag_write_valid && ag_write_idx == q[IDX_W-1:0]) begin
        rob_reg[q]       <= ag_write_rob;
        dst_reg[q]       <= ag_write_dst;
        dst_valid_reg[q] <= ag_write_dst_valid;
        addr_reg[q]      <= ag_write_addr;
        pc_reg[q]        <= ag_write_pc;
      end
      // A predicted access leaves before the queue issue, so it needs the mask from allocation.
      if (is_alloc[q]) br_mask_reg[q] <= alloc_br_mask & ~resolve_mask;
      else if (ag_write_valid && ag_write_idx == q[IDX_W-1:0])
        br_mask_reg[q] <= ag_write_br_mask & ~resolve_mask;
      else if (|resolve_mask) br_mask_reg[q] <= br_mask_reg[q] & ~resolve_mask;
      if (update_valid && update_idx == q[IDX_W-1:0]) begin
        mshr_reg[q]    <= update_mshr;
        store_reg[q]   <= update_store;
        forward_reg[q] <= update_forward;
      end
    end
  end

  // STORE-SET WAIT, field k of the group goes to entry tail + k
  integer a;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_valid_reg <= {DEPTH{1'b0}};
    end else begin
      for (a = 0; a < DEPTH; a = a + 1) begin
        if (is_alloc[a]) wait_valid_reg[a] <= alloc_wait_valid[alloc_slot[a]];
      end
    end
  end

  always @(posedge clk) begin
    for (a = 0; a < DEPTH; a = a + 1) begin
      if (is_alloc[a]) wait_sq_reg[a] <= alloc_wait_sq[alloc_slot[a]*`OOE_SQ_IDX_W+:`OOE_SQ_IDX_W];
    end
  end

  assign dc1_wait = wait_pending[dc1_idx];

  // ORDERING CHECK
  wire [            DEPTH*2-1:0] order_size;
  wire [ DEPTH*`OOE_PADDR_W-1:0] order_addr;
  wire [ DEPTH*`OOE_PADDR_W-1:0] order_lap_addr;
  wire [              DEPTH-1:0] order_done;
  wire [DEPTH*`OOE_SQ_IDX_W-1:0] order_sq;
  wire [DEPTH*`OOE_SQ_IDX_W-1:0] order_store;
  wire [              IDX_W-1:0] order_idx;

  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_order_fields
      assign order_size[g*2+:2] = func_reg[g][1:0];
      assign order_addr[g*`OOE_PADDR_W+:`OOE_PADDR_W] = addr_reg[g];
      assign order_lap_addr[g*`OOE_PADDR_W+:`OOE_PADDR_W] = lap_addr_reg[g];
      assign order_done[g] = state_reg[g] == ST_DONE;
      assign order_sq[g*`OOE_SQ_IDX_W+:`OOE_SQ_IDX_W] = sq_reg[g];
      assign order_store[g*`OOE_SQ_IDX_W+:`OOE_SQ_IDX_W] = store_reg[g];
    end
  endgenerate

  ooe_lq_order_check #(
      .DEPTH(DEPTH),
      .IDX_W(IDX_W)
  ) u_order_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .head           (head_reg[IDX_W-1:0]),
      .sq_head        (sq_head),
      .in_queue       (in_queue),
      .is_killed      (is_killed),
      .entry_size     (order_size),
      .entry_addr     (order_addr),
      .entry_lap_addr (order_lap_addr),
      .entry_predicted(predicted_reg),
      .entry_delivered(delivered_reg),
      .entry_done     (order_done),
      .entry_sq       (order_sq),
      .entry_sq_full  (sq_full_reg),
      .entry_forward  (forward_reg),
      .entry_store    (order_store),
      .update_valid   (update_valid),
      .update_idx     (update_idx),
      .update_done    (update_done),
      .update_store   (update_store),
      .update_forward (update_forward),
      .check_valid    (check_valid),
      .check_sq       (check_sq),
      .check_word     (check_word),
      .check_mask     (check_mask),
      .check_pc       (check_pc),
      .stale_mark     (stale_mark),
      .order_valid    (order_valid),
      .order_idx      (order_idx),
      .order_store_pc (order_store_pc)
  );

  assign order_rob     = rob_reg[order_idx];
  assign order_load_pc = pc_reg[order_idx];

  // REPLAY PICK, oldest ready entry
  ooe_lq_oldest_pick #(
      .DEPTH(DEPTH),
      .IDX_W(IDX_W)
  ) u_replay_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .head      (head_reg[IDX_W-1:0]),
      .request   (ready_vec),
      .cancel    (flush_valid || kill_valid),
      .pick_valid(replay_picked),
      .pick_idx  (replay_idx)
  );

  assign pick_valid     = replay_picked && ready_vec[replay_idx];
  assign pick_idx       = replay_idx;
  assign pick_rob       = rob_reg[replay_idx];
  assign pick_dst       = dst_reg[replay_idx];
  assign pick_dst_valid = dst_valid_reg[replay_idx];
  assign pick_func      = func_reg[replay_idx];
  assign pick_sq        = sq_reg[replay_idx];
  assign pick_sq_full   = sq_full_reg[replay_idx];
  assign pick_addr      = addr_reg[replay_idx];
  assign pick_br_mask   = br_mask_reg[replay_idx];
  assign pick_fault     = fault_reg[replay_idx];
  assign pick_vector    = vector_reg[replay_idx];
  assign sq_full_flags  = sq_full_reg;

  // PREDICTED-ACCESS PICK, oldest pending entry
  // The pick is registered, so the entry sent this cycle and the entries that
  // a wrong check drops this cycle are left out of the request. Otherwise the
  // next pick names one of them and the stage goes unused.
  reg [DEPTH-1:0] access_request;
  always @(*) begin
    access_request = pending_vec & ~flush_hit;
    if (access_take) access_request[access_pick_idx] = 1'b0;
  end

  ooe_lq_oldest_pick #(
      .DEPTH(DEPTH),
      .IDX_W(IDX_W)
  ) u_access_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .head      (head_reg[IDX_W-1:0]),
      .request   (access_request),
      .cancel    (flush_valid || kill_valid),
      .pick_valid(access_picked),
      .pick_idx  (access_pick_idx)
  );

  // A kill in this cycle is left to the load pipe, which checks the access's own
  // branch mask. The queue's kill check by position is too late for the cache request.
  assign access_valid = access_picked && pending_vec[access_pick_idx];
  assign access_idx = access_pick_idx;
  assign access_addr = lap_addr_reg[access_pick_idx];
  assign access_func = func_reg[access_pick_idx];
  assign access_dst = access_dst_reg[access_pick_idx];
  assign access_tag = own_tag_reg[access_pick_idx];
  assign access_sq = sq_reg[access_pick_idx];
  assign access_sq_full = sq_full_reg[access_pick_idx];
  assign access_br_mask = br_mask_reg[access_pick_idx];
  assign access_fill_allow = fill_allow_reg[access_pick_idx];

  // VERIFYING ISSUE LOOKUP
  assign check_predicted = predicted_reg[check_idx];
  assign check_delivered = delivered_reg[check_idx];
  assign check_stale = stale_reg[check_idx];
  assign check_dropped = dropped_reg[check_idx];
  assign check_lap_valid = lap_valid_reg[check_idx];
  assign check_lap_addr = lap_addr_reg[check_idx];

  // TRACE WINDOW, oldest uncommitted entries
  genvar w;
  generate
    for (w = 0; w < `OOE_WIDTH; w = w + 1) begin : g_window
      wire [IDX_W-1:0] slot = idx_wrap({1'b0, head_reg[IDX_W-1:0]} + w);
      assign lq_window_addr[w*`OOE_PADDR_W+:`OOE_PADDR_W] = addr_reg[slot];
      assign lq_window_size[w*2+:2] = func_reg[slot][1:0];
    end
  endgenerate

endmodule
