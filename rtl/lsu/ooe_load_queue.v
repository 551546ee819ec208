// Load queue: circular entries with wait states and an oldest-first replay pick.
`include "ooe_defs.vh"

module ooe_load_queue #(
    parameter NUM_TAGS = 16,
    parameter TAG_W    = $clog2(NUM_TAGS)
) (
    input wire clk,
    input wire rst_n,

    // ALLOCATION AND CHECKPOINTS
    input  wire [                         2:0] alloc_count,
    input  wire [              `OOE_WIDTH-1:0] alloc_predicted,
    input  wire [              `OOE_WIDTH-1:0] alloc_lap_valid,
    input  wire [ `OOE_WIDTH*`OOE_PADDR_W-1:0] alloc_lap_addr,
    input  wire [  `OOE_WIDTH*`OOE_PREG_W-1:0] alloc_dst_preg,
    input  wire [        `OOE_WIDTH*TAG_W-1:0] alloc_own_tag,
    input  wire [            `OOE_WIDTH*3-1:0] alloc_func,
    input  wire [`OOE_WIDTH*`OOE_SQ_IDX_W-1:0] alloc_sq,
    input  wire                     ckpt_take_valid,
    input  wire [  `OOE_CKPT_W-1:0] ckpt_take_id,
    output wire [`OOE_LQ_IDX_W-1:0] tail,
    output wire [  `OOE_LQ_IDX_W:0] free_count,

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
    output wire                     check_lap_valid,
    output wire [ `OOE_PADDR_W-1:0] check_lap_addr,

    // TAG BROADCASTS
    input wire [NUM_TAGS-1:0] tag_clear,
    input wire [NUM_TAGS-1:0] tag_misspeculate,
    input wire                issue_own_valid,
    input wire [   TAG_W-1:0] issue_own_tag,

    // PREDICTED ACCESS PICK AND RESULT
    output wire                     access_valid,
    output wire [`OOE_LQ_IDX_W-1:0] access_idx,
    output wire [ `OOE_PADDR_W-1:0] access_addr,
    output wire [              2:0] access_func,
    output wire [  `OOE_PREG_W-1:0] access_dst,
    output wire [        TAG_W-1:0] access_tag,
    output wire [`OOE_SQ_IDX_W-1:0] access_sq,
    output wire                     access_sq_full,
    input  wire                     access_take,
    input  wire                     access_done_valid,
    input  wire [`OOE_LQ_IDX_W-1:0] access_done_idx,
    input  wire                     access_done_deliver,
    output wire [`OOE_LQ_DEPTH-1:0] entry_killed,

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
  reg  [         PTR_W-1:0] head_reg;
  reg  [         PTR_W-1:0] tail_reg;
  reg  [         PTR_W-1:0] snap_reg                                               [`OOE_NUM_CKPT];

  reg  [               3:0] state_reg                                              [        DEPTH];
  reg  [         DEPTH-1:0] sq_full_reg;
  reg  [         DEPTH-1:0] fault_reg;

  // payload, written at the address stage
  reg  [`OOE_ROB_IDX_W-1:0] rob_reg                                                [        DEPTH];
  reg  [   `OOE_PREG_W-1:0] dst_reg                                                [        DEPTH];
  reg  [         DEPTH-1:0] dst_valid_reg;
  reg  [               2:0] func_reg                                      [        DEPTH];
  reg  [ `OOE_SQ_IDX_W-1:0] sq_reg                                        [        DEPTH];
  reg  [  `OOE_PADDR_W-1:0] addr_reg                                      [        DEPTH];
  reg  [ `OOE_BRMASK_W-1:0] br_mask_reg                                   [        DEPTH];
  reg  [               3:0] mshr_reg                                      [        DEPTH];
  reg  [ `OOE_SQ_IDX_W-1:0] store_reg                                     [        DEPTH];
  reg  [         DEPTH-1:0] forward_reg;
  reg  [     `OOE_XLEN-1:0] pc_reg                                        [        DEPTH];

  // store-set wait, written at allocation
  reg  [         DEPTH-1:0] wait_valid_reg;
  reg  [ `OOE_SQ_IDX_W-1:0] wait_sq_reg                                   [        DEPTH];


  // predicted-access fields, written at allocation
  reg  [         DEPTH-1:0] predicted_reg;
  reg  [         DEPTH-1:0] lap_valid_reg;
  reg  [         DEPTH-1:0] pending_reg;  // predicted access not yet sent
  reg  [         DEPTH-1:0] delivered_reg;  // predicted data written and announced
  reg  [         DEPTH-1:0] stale_reg;  // an older store's address met the predicted access later
  reg  [         DEPTH-1:0] stale_mark;
  reg  [  `OOE_PADDR_W-1:0] lap_addr_reg                                           [        DEPTH];
  reg  [   `OOE_PREG_W-1:0] access_dst_reg                                         [        DEPTH];
  reg  [         TAG_W-1:0] own_tag_reg                                            [        DEPTH];

  // tags the load's address depends on, from its queue issue
  reg  [      NUM_TAGS-1:0] vector_reg                                             [        DEPTH];

  reg                       pick_valid_reg;
  reg  [         IDX_W-1:0] pick_idx_reg;
  reg                       access_valid_reg;
  reg  [         IDX_W-1:0] access_idx_reg;

  // POINTERS
  wire [           IDX_W:0] count_now = ptr_dist(tail_reg, head_reg);
  wire [         PTR_W-1:0] tail_alloc = ptr_add(tail_reg, alloc_count);
  wire [         PTR_W-1:0] head_commit = ptr_add(head_reg, commit_count);
  wire [         PTR_W-1:0] kill_tail = snap_reg[kill_ckpt];
  wire [           IDX_W:0] kill_keep = ptr_dist(kill_tail, head_reg);
  wire                      alloc_live = !flush_valid && !kill_valid;

  reg  [         PTR_W-1:0] tail_next;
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
  reg     [        IDX_W-1:0] rel                                            [DEPTH];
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
  reg     [        DEPTH-1:0] store_empty;
  reg     [              1:0] alloc_slot                                     [DEPTH];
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

          if (ag_write_valid && ag_write_idx == s[IDX_W-1:0]) begin
            state_reg[s] <= ag_write_atomic ? ST_ATOMIC : ST_PIPE;
          end else if (vector_kill[s]) begin
            state_reg[s] <= ST_ALLOC;
          end else if (replay_take && pick_idx_reg == s[IDX_W-1:0]) begin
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
    end else begin
      for (s = 0; s < DEPTH; s = s + 1) begin
        if (is_alloc[s]) begin
          predicted_reg[s] <= alloc_predicted[alloc_slot[s]];
          pending_reg[s]   <= alloc_predicted[alloc_slot[s]];
          delivered_reg[s] <= 1'b0;
          stale_reg[s]     <= 1'b0;
        end else if (is_killed[s]) begin
          pending_reg[s] <= 1'b0;
        end else begin
          if (cancel_hit[s] || (access_take && access_idx_reg == s[IDX_W-1:0]) ||
              (ag_write_valid && ag_write_idx == s[IDX_W-1:0]))
            pending_reg[s] <= 1'b0;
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
  wire [ `OOE_PADDR_W-1:0] slot_lap_addr[`OOE_WIDTH];
  wire [  `OOE_PREG_W-1:0] slot_dst     [`OOE_WIDTH];
  wire [        TAG_W-1:0] slot_tag     [`OOE_WIDTH];
  wire [              2:0] slot_func    [`OOE_WIDTH];
  wire [`OOE_SQ_IDX_W-1:0] slot_sq      [`OOE_WIDTH];

  genvar g;
  generate
    for (g = 0; g < `OOE_WIDTH; g = g + 1) begin : g_alloc_slot
      assign slot_lap_addr[g] = alloc_lap_addr[g*`OOE_PADDR_W+:`OOE_PADDR_W];
      assign slot_dst[g]      = alloc_dst_preg[g*`OOE_PREG_W+:`OOE_PREG_W];
      assign slot_tag[g]      = alloc_own_tag[g*TAG_W+:TAG_W];
      assign slot_func[g]     = alloc_func[g*3+:3];
      assign slot_sq[g]       = alloc_sq[g*`OOE_SQ_IDX_W+:`OOE_SQ_IDX_W];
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
      if (ag_write_valid && ag_write_idx == q[IDX_W-1:0])
        br_mask_reg[q] <= ag_write_br_mask & ~resolve_mask;
      else br_mask_reg[q] <= br_mask_reg[q] & ~resolve_mask;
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
      if (is_alloc[a])
        wait_sq_reg[a] <= alloc_wait_sq[alloc_slot[a]*`OOE_SQ_IDX_W+:`OOE_SQ_IDX_W];
    end
  end

  assign dc1_wait = wait_pending[dc1_idx];

  // ---------------------------------------------------------------------------
  // ORDERING CHECK
  // ---------------------------------------------------------------------------
  // The check runs the cycle after the store's address is written. A load in
  // DC1 then already sees that address, and the load in DC2 is taken from its
  // outcome, so it counts as delivered in the same cycle as an entry in
  // ST_DONE. Candidates are registered and the oldest is picked a cycle later.
  localparam [`OOE_SQ_IDX_W:0] SQ_FULL_COUNT = `OOE_SQ_DEPTH;

  reg [DEPTH-1:0] order_cand;
  reg [DEPTH-1:0] order_cand_reg;
  reg [`OOE_XLEN-1:0] order_store_pc_reg;
  reg [7:0] entry_mask;
  reg [`OOE_SQ_IDX_W-1:0] entry_gap;
  reg [`OOE_SQ_IDX_W:0] entry_older;
  reg [`OOE_SQ_IDX_W-1:0] load_dist;
  reg [`OOE_SQ_IDX_W:0] load_span;
  reg [`OOE_SQ_IDX_W-1:0] forward_dist;
  reg entry_updated;
  reg entry_delivered;
  reg entry_forward;
  reg [`OOE_SQ_IDX_W-1:0] entry_store;
  reg entry_overlap;
  reg entry_predicted_overlap;
  reg entry_younger;
  reg forward_after;
  integer o;

  wire [`OOE_SQ_IDX_W-1:0] check_gap = check_sq - sq_head;

  always @(*) begin
    for (o = 0; o < DEPTH; o = o + 1) begin
      case (func_reg[o][1:0])
        2'd0:    entry_mask = 8'h01;
        2'd1:    entry_mask = 8'h03;
        2'd2:    entry_mask = 8'h0f;
        default: entry_mask = 8'hff;
      endcase
      entry_overlap = (addr_reg[o][`OOE_PADDR_W-1:3] == check_word) &&
          (((entry_mask << addr_reg[o][2:0]) & check_mask) != 8'd0);

      // A predicted access ignored older stores without an address, so a store
      // that meets its data before the verifying issue makes that data stale.
      entry_predicted_overlap = predicted_reg[o] && delivered_reg[o] &&
          (lap_addr_reg[o][`OOE_PADDR_W-1:3] == check_word) &&
          (((entry_mask << lap_addr_reg[o][2:0]) & check_mask) != 8'd0);

      // the store is among the load's older stores
      entry_gap = sq_reg[o] - sq_head;
      if (sq_full_reg[o] && entry_gap == {`OOE_SQ_IDX_W{1'b0}}) entry_older = SQ_FULL_COUNT;
      else entry_older = {1'b0, entry_gap};
      entry_younger = {1'b0, check_gap} < entry_older;

      entry_updated = update_valid && update_idx == o[IDX_W-1:0];
      entry_delivered = (state_reg[o] == ST_DONE) || (entry_updated && update_done);
      entry_forward = entry_updated ? update_forward : forward_reg[o];
      entry_store = entry_updated ? update_store : store_reg[o];

      // Data forwarded from a store between this store and the load is current.
      // Distances are taken from this store, and a load distance of zero means
      // that all 32 entries are older than the load.
      load_dist = sq_reg[o] - check_sq;
      load_span = (load_dist == {`OOE_SQ_IDX_W{1'b0}}) ? SQ_FULL_COUNT : {1'b0, load_dist};
      forward_dist = entry_store - check_sq;
      forward_after = entry_forward && (forward_dist != {`OOE_SQ_IDX_W{1'b0}}) &&
          ({1'b0, forward_dist} < load_span);

      order_cand[o] = check_valid && in_queue[o] && !is_killed[o] && entry_younger &&
          entry_delivered && entry_overlap && !forward_after;

      // The verifying issue of such an entry fails its check and reads again.
      stale_mark[o] = check_valid && in_queue[o] && !is_killed[o] && entry_younger &&
          entry_predicted_overlap;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) order_cand_reg <= {DEPTH{1'b0}};
    else order_cand_reg <= order_cand;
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
      order_upper[u] = order_live[u] && (u[IDX_W-1:0] >= head_reg[IDX_W-1:0]);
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

  wire [IDX_W-1:0] order_idx = upper_found ? upper_idx : lower_idx;

  assign order_valid    = lower_found;
  assign order_rob      = rob_reg[order_idx];
  assign order_load_pc  = pc_reg[order_idx];
  assign order_store_pc = order_store_pc_reg;

  // REPLAY PICK, oldest ready entry, registered
  reg [DEPTH-1:0] ready_rot;
  reg pick_found;
  reg [IDX_W-1:0] pick_offset;
  reg [IDX_W-1:0] pick_next;
  integer k;
  always @(*) begin
    for (k = 0; k < DEPTH; k = k + 1) begin
      ready_rot[k] = ready_vec[idx_wrap({1'b0, head_reg[IDX_W-1:0]}+k[IDX_W:0])];
    end
    pick_found  = 1'b0;
    pick_offset = {IDX_W{1'b0}};
    for (k = DEPTH - 1; k >= 0; k = k - 1) begin
      if (ready_rot[k]) begin
        pick_found  = 1'b1;
        pick_offset = k[IDX_W-1:0];
      end
    end
    pick_next = idx_wrap({1'b0, head_reg[IDX_W-1:0]} + {1'b0, pick_offset});
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
      pick_idx_reg   <= {IDX_W{1'b0}};
    end else begin
      pick_valid_reg <= pick_found && !flush_valid && !kill_valid;
      pick_idx_reg   <= pick_next;
    end
  end

  assign pick_valid     = pick_valid_reg && ready_vec[pick_idx_reg];
  assign pick_idx       = pick_idx_reg;
  assign pick_rob       = rob_reg[pick_idx_reg];
  assign pick_dst       = dst_reg[pick_idx_reg];
  assign pick_dst_valid = dst_valid_reg[pick_idx_reg];
  assign pick_func      = func_reg[pick_idx_reg];
  assign pick_sq        = sq_reg[pick_idx_reg];
  assign pick_sq_full   = sq_full_reg[pick_idx_reg];
  assign pick_addr      = addr_reg[pick_idx_reg];
  assign pick_br_mask   = br_mask_reg[pick_idx_reg];
  assign pick_fault     = fault_reg[pick_idx_reg];
  assign pick_vector    = vector_reg[pick_idx_reg];
  assign sq_full_flags  = sq_full_reg;

  // PREDICTED-ACCESS PICK, oldest pending entry, registered
  reg [DEPTH-1:0] pending_rot;
  reg access_found;
  reg [IDX_W-1:0] access_offset;
  reg [IDX_W-1:0] access_next;
  always @(*) begin
    for (a = 0; a < DEPTH; a = a + 1) begin
      pending_rot[a] = pending_vec[idx_wrap({1'b0, head_reg[IDX_W-1:0]}+a[IDX_W:0])];
    end
    access_found  = 1'b0;
    access_offset = {IDX_W{1'b0}};
    for (a = DEPTH - 1; a >= 0; a = a - 1) begin
      if (pending_rot[a]) begin
        access_found  = 1'b1;
        access_offset = a[IDX_W-1:0];
      end
    end
    access_next = idx_wrap({1'b0, head_reg[IDX_W-1:0]} + {1'b0, access_offset});
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      access_valid_reg <= 1'b0;
      access_idx_reg   <= {IDX_W{1'b0}};
    end else begin
      access_valid_reg <= access_found && !flush_valid && !kill_valid;
      access_idx_reg   <= access_next;
    end
  end

  assign access_valid = access_valid_reg && pending_vec[access_idx_reg] && !is_killed[access_idx_reg];
  assign access_idx = access_idx_reg;
  assign access_addr = lap_addr_reg[access_idx_reg];
  assign access_func = func_reg[access_idx_reg];
  assign access_dst = access_dst_reg[access_idx_reg];
  assign access_tag = own_tag_reg[access_idx_reg];
  assign access_sq = sq_reg[access_idx_reg];
  assign access_sq_full = sq_full_reg[access_idx_reg];
  assign entry_killed = is_killed;

  // VERIFYING ISSUE LOOKUP
  assign check_predicted = predicted_reg[check_idx];
  assign check_delivered = delivered_reg[check_idx];
  assign check_stale = stale_reg[check_idx];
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
