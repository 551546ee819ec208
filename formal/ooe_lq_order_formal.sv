// Formal wrapper of the load-queue ordering check.
`include "ooe_defs.vh"

module ooe_lq_order_formal #(
    parameter DEPTH = 4,
    parameter IDX_W = 2
) (
    input wire                     clk,
    input wire [              1:0] alloc_in,            // 1 load, 2 store
    input wire                     alloc_predicted_in,
    input wire [ `OOE_PADDR_W-1:0] alloc_lap_in,
    input wire [              1:0] alloc_size_in,
    input wire                     commit_in,
    input wire                     drain_in,
    input wire                     kill_in,
    input wire [          IDX_W:0] kill_lq_keep_in,
    input wire [  `OOE_SQ_IDX_W:0] kill_sq_keep_in,
    input wire                     ag_in,
    input wire [        IDX_W-1:0] ag_idx_in,
    input wire [ `OOE_PADDR_W-1:0] ag_addr_in,
    input wire                     update_in,
    input wire [        IDX_W-1:0] update_idx_in,
    input wire                     update_done_in,
    input wire                     update_forward_in,
    input wire [`OOE_SQ_IDX_W-1:0] update_store_in,
    input wire                     unread_in,
    input wire [        IDX_W-1:0] unread_idx_in,
    input wire                     deliver_in,
    input wire [        IDX_W-1:0] deliver_idx_in,
    input wire                     check_in,
    input wire [`OOE_SQ_IDX_W-1:0] check_sq_in,
    input wire [ `OOE_PADDR_W-1:0] check_addr_in,
    input wire [              1:0] check_size_in
);

  localparam SQ_DEPTH = `OOE_SQ_DEPTH;
  localparam SQ_W = `OOE_SQ_IDX_W;
  localparam ADDR_W = `OOE_PADDR_W;

  integer              load;
  integer              store;
  integer              other;

  // ---------------------------------------------------------------------------
  // RESET AND FREE INPUTS
  // ---------------------------------------------------------------------------
  wire                 rst_n;
  wire                 checking;
  wire    [       1:0] alloc_raw;
  wire                 alloc_predicted;
  wire    [ADDR_W-1:0] alloc_lap;
  wire    [       1:0] alloc_size;
  wire                 commit_raw;
  wire                 drain_raw;
  wire                 kill_raw;
  wire    [   IDX_W:0] kill_lq_keep;
  wire    [    SQ_W:0] kill_sq_keep;
  wire                 ag_raw;
  wire    [ IDX_W-1:0] ag_idx;
  wire    [ADDR_W-1:0] ag_addr;
  wire                 update_raw;
  wire    [ IDX_W-1:0] update_idx;
  wire                 update_done;
  wire                 update_forward;
  wire    [  SQ_W-1:0] update_store;
  wire                 unread_raw;
  wire    [ IDX_W-1:0] unread_idx;
  wire                 deliver_raw;
  wire    [ IDX_W-1:0] deliver_idx;
  wire                 check_raw;
  wire    [  SQ_W-1:0] check_sq;
  wire    [ADDR_W-1:0] check_addr;
  wire    [       1:0] check_size;

`ifdef FORMAL
  reg [1:0] cycle_reg = 2'd0;

  always @(posedge clk) begin
    if (cycle_reg != 2'd3) begin
      cycle_reg <= cycle_reg + 2'd1;
    end
  end

  assign rst_n           = cycle_reg != 2'd0;
  assign checking        = cycle_reg != 2'd0;
  assign alloc_raw       = alloc_in;
  assign alloc_predicted = alloc_predicted_in;
  assign alloc_lap       = alloc_lap_in;
  assign alloc_size      = alloc_size_in;
  assign commit_raw      = commit_in;
  assign drain_raw       = drain_in;
  assign kill_raw        = kill_in;
  assign kill_lq_keep    = kill_lq_keep_in;
  assign kill_sq_keep    = kill_sq_keep_in;
  assign ag_raw          = ag_in;
  assign ag_idx          = ag_idx_in;
  assign ag_addr         = ag_addr_in;
  assign update_raw      = update_in;
  assign update_idx      = update_idx_in;
  assign update_done     = update_done_in;
  assign update_forward  = update_forward_in;
  assign update_store    = update_store_in;
  assign unread_raw      = unread_in;
  assign unread_idx      = unread_idx_in;
  assign deliver_raw     = deliver_in;
  assign deliver_idx     = deliver_idx_in;
  assign check_raw       = check_in;
  assign check_sq        = check_sq_in;
  assign check_addr      = check_addr_in;
  assign check_size      = check_size_in;
`else
  // random stimulus for the simulation run
  reg [       3:0] cycle_reg = 4'd0;
  reg [       1:0] alloc_sim;
  reg              predicted_sim;
  reg [ADDR_W-1:0] lap_sim;
  reg [       1:0] size_sim;
  reg              commit_sim;
  reg              drain_sim;
  reg              kill_sim;
  reg [   IDX_W:0] lq_keep_sim;
  reg [    SQ_W:0] sq_keep_sim;
  reg              ag_sim;
  reg [ IDX_W-1:0] ag_idx_sim;
  reg [ADDR_W-1:0] ag_addr_sim;
  reg              update_sim;
  reg [ IDX_W-1:0] update_idx_sim;
  reg              update_done_sim;
  reg              update_forward_sim;
  reg [  SQ_W-1:0] update_store_sim;
  reg              unread_sim;
  reg [ IDX_W-1:0] unread_idx_sim;
  reg              deliver_sim;
  reg [ IDX_W-1:0] deliver_idx_sim;
  reg              check_sim;
  reg [  SQ_W-1:0] check_sq_sim;
  reg [ADDR_W-1:0] check_addr_sim;
  reg [       1:0] check_size_sim;

  always @(posedge clk) begin
    if (cycle_reg != 4'd15) begin
      cycle_reg <= cycle_reg + 4'd1;
    end
  end

  assign rst_n    = cycle_reg > 4'd2;
  assign checking = cycle_reg > 4'd3;

  always @(negedge clk) begin
    alloc_sim          = 2'($urandom % 3);
    predicted_sim      = 1'($urandom);
    lap_sim            = ADDR_W'($urandom);
    size_sim           = 2'($urandom);
    commit_sim         = $urandom % 3 == 0;
    drain_sim          = $urandom % 2 == 0;
    kill_sim           = $urandom % 16 == 0;
    lq_keep_sim        = (IDX_W + 1)'($urandom % (DEPTH + 1));
    sq_keep_sim        = (SQ_W + 1)'($urandom % (SQ_DEPTH + 1));
    ag_sim             = $urandom % 2 == 0;
    ag_idx_sim         = IDX_W'($urandom % DEPTH);
    ag_addr_sim        = ADDR_W'($urandom);
    update_sim         = $urandom % 2 == 0;
    update_idx_sim     = IDX_W'($urandom % DEPTH);
    update_done_sim    = $urandom % 4 != 0;
    update_forward_sim = $urandom % 3 == 0;
    update_store_sim   = SQ_W'($urandom);
    unread_sim         = $urandom % 8 == 0;
    unread_idx_sim     = IDX_W'($urandom % DEPTH);
    deliver_sim        = $urandom % 2 == 0;
    deliver_idx_sim    = IDX_W'($urandom % DEPTH);
    check_sim          = $urandom % 2 == 0;
    check_sq_sim       = SQ_W'($urandom);
    check_addr_sim     = ADDR_W'($urandom);
    check_size_sim     = 2'($urandom);
  end

  assign alloc_raw       = alloc_sim;
  assign alloc_predicted = predicted_sim;
  assign alloc_lap       = lap_sim;
  assign alloc_size      = size_sim;
  assign commit_raw      = commit_sim;
  assign drain_raw       = drain_sim;
  assign kill_raw        = kill_sim;
  assign kill_lq_keep    = lq_keep_sim;
  assign kill_sq_keep    = sq_keep_sim;
  assign ag_raw          = ag_sim;
  assign ag_idx          = ag_idx_sim;
  assign ag_addr         = ag_addr_sim;
  assign update_raw      = update_sim;
  assign update_idx      = update_idx_sim;
  assign update_done     = update_done_sim;
  assign update_forward  = update_forward_sim;
  assign update_store    = update_store_sim;
  assign unread_raw      = unread_sim;
  assign unread_idx      = unread_idx_sim;
  assign deliver_raw     = deliver_sim;
  assign deliver_idx     = deliver_idx_sim;
  assign check_raw       = check_sim;
  assign check_sq        = check_sq_sim;
  assign check_addr      = check_addr_sim;
  assign check_size      = check_size_sim;
`endif

  // ---------------------------------------------------------------------------
  // QUEUE POINTERS
  // ---------------------------------------------------------------------------
  // The load queue is kept as a head and a count so that a depth that is not a
  // power of two works as in the RTL. The store queue is a power of two.
  reg [IDX_W-1:0] lq_head_reg;
  reg [  IDX_W:0] lq_count_reg;
  reg [ SQ_W-1:0] sq_head_reg;
  reg [   SQ_W:0] sq_count_reg;
  reg [   SQ_W:0] sq_committed_reg;  // committed stores from the head, not drained

  reg [IDX_W-1:0] lq_rel                                                           [   0:DEPTH-1];
  reg [DEPTH-1:0] in_queue;
  reg [ SQ_W-1:0] sq_rel                                                           [0:SQ_DEPTH-1];

  function automatic [IDX_W-1:0] lq_wrap;
    input [IDX_W:0] sum;
    begin
      if (sum >= DEPTH) lq_wrap = sum[IDX_W-1:0] - DEPTH[IDX_W-1:0];
      else lq_wrap = sum[IDX_W-1:0];
    end
  endfunction

  always @* begin
    for (load = 0; load < DEPTH; load = load + 1) begin
      lq_rel[load]   = lq_wrap({1'b0, load[IDX_W-1:0]} + DEPTH[IDX_W:0] - {1'b0, lq_head_reg});
      in_queue[load] = {1'b0, lq_rel[load]} < lq_count_reg;
    end
    for (store = 0; store < SQ_DEPTH; store = store + 1) begin
      sq_rel[store] = store[SQ_W-1:0] - sq_head_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // PROGRAM ORDER
  // ---------------------------------------------------------------------------
  // The reference keeps program order as age matrices over the entries, set at
  // allocation and never derived from the queue positions that the RTL uses.
  reg [DEPTH-1:0] load_valid_reg;
  reg [SQ_DEPTH-1:0] store_valid_reg;
  reg [SQ_DEPTH-1:0] store_older_reg[0:DEPTH-1];  // stores older than a load
  reg [DEPTH-1:0] load_older_reg[0:DEPTH-1];  // loads older than a load
  reg [SQ_DEPTH-1:0] store_before_reg[0:SQ_DEPTH-1];  // stores older than a store
  reg [SQ_DEPTH-1:0] forward_link_reg[0:DEPTH-1];  // store that forwarded the data

  // ---------------------------------------------------------------------------
  // LEGAL EVENTS
  // ---------------------------------------------------------------------------
  wire [SQ_W-1:0] commit_store = sq_head_reg + sq_committed_reg[SQ_W-1:0];
  wire store_pending = sq_committed_reg < sq_count_reg;
  wire load_pending = lq_count_reg != {(IDX_W + 1) {1'b0}};
  reg kill_ok;
  wire kill_valid;
  reg [DEPTH-1:0] killed;
  reg [SQ_DEPTH-1:0] store_killed;
  wire commit_load;
  wire commit_valid;
  wire drain_valid;
  wire alloc_load;
  wire alloc_store;
  wire ag_valid;
  wire update_valid;
  wire unread_valid;
  wire deliver_valid;
  wire check_valid;

  // A kill keeps a program-order prefix of both queues and no committed store.
  always @* begin
    kill_ok = kill_raw && kill_lq_keep <= lq_count_reg && kill_sq_keep <= sq_count_reg &&
        kill_sq_keep >= sq_committed_reg;
    for (load = 0; load < DEPTH; load = load + 1) begin
      killed[load] = kill_raw && in_queue[load] && {1'b0, lq_rel[load]} >= kill_lq_keep;
    end
    for (store = 0; store < SQ_DEPTH; store = store + 1) begin
      store_killed[store] = kill_raw && {1'b0, sq_rel[store]} < sq_count_reg &&
          {1'b0, sq_rel[store]} >= kill_sq_keep;
    end
    for (load = 0; load < DEPTH; load = load + 1) begin
      for (store = 0; store < SQ_DEPTH; store = store + 1) begin
        if (in_queue[load] && {1'b0, sq_rel[store]} < sq_count_reg) begin
          if (!killed[load] && store_killed[store] && store_older_reg[load][store]) begin
            kill_ok = 1'b0;
          end
          if (killed[load] && !store_killed[store] && !store_older_reg[load][store]) begin
            kill_ok = 1'b0;
          end
        end
      end
    end
  end

  assign kill_valid = kill_ok;

  // Commit takes the oldest op, a load from the load-queue head or the oldest
  // uncommitted store, which stays in the store queue until it drains.
  assign commit_load  = load_pending &&
      !(store_pending && store_older_reg[lq_head_reg][commit_store]);
  assign commit_valid = commit_raw && !kill_valid && (load_pending || store_pending);
  assign drain_valid = drain_raw && sq_committed_reg != {(SQ_W + 1) {1'b0}};
  assign alloc_load = alloc_raw == 2'd1 && !kill_valid && lq_count_reg < DEPTH;
  assign alloc_store = alloc_raw == 2'd2 && !kill_valid && sq_count_reg < SQ_DEPTH;

  reg [ DEPTH-1:0] in_pipe_reg;  // address written, outcome not yet back
  reg [ DEPTH-1:0] done_reg;
  reg [ DEPTH-1:0] predicted_reg;
  reg [ DEPTH-1:0] delivered_reg;
  reg [ DEPTH-1:0] forward_reg;
  reg [ DEPTH-1:0] sq_full_reg;
  reg [       1:0] size_reg                                              [0:DEPTH-1];
  reg [ADDR_W-1:0] addr_reg                                              [0:DEPTH-1];
  reg [ADDR_W-1:0] lap_reg                                               [0:DEPTH-1];
  reg [  SQ_W-1:0] sq_reg                                                [0:DEPTH-1];
  reg [  SQ_W-1:0] store_reg                                             [0:DEPTH-1];

  function automatic [ADDR_W-1:0] align;
    input [ADDR_W-1:0] addr;
    input [1:0] size;
    begin
      case (size)
        2'd0:    align = addr;
        2'd1:    align = {addr[ADDR_W-1:1], 1'b0};
        2'd2:    align = {addr[ADDR_W-1:2], 2'b00};
        default: align = {addr[ADDR_W-1:3], 3'b000};
      endcase
    end
  endfunction

  wire update_store_live = {1'b0, update_store - sq_head_reg} < sq_count_reg;
  wire update_link = update_forward && update_store_live &&
      store_older_reg[update_idx][update_store];
  wire check_store_live = {1'b0, check_sq - sq_head_reg} < sq_count_reg &&
      {1'b0, check_sq - sq_head_reg} >= sq_committed_reg;

  // An address is written only to a waiting entry, and an outcome comes only
  // for an entry in the pipe. The forwarding store is left free, because it
  // can drain between the search and the outcome and its entry can be reused.
  assign ag_valid = ag_raw && in_queue[ag_idx] && !in_pipe_reg[ag_idx];
  assign update_valid = update_raw && in_queue[update_idx] && in_pipe_reg[update_idx];
  assign unread_valid  = unread_raw && in_queue[unread_idx] && done_reg[unread_idx] &&
      !(ag_valid && ag_idx == unread_idx) && !(update_valid && update_idx == unread_idx);
  assign deliver_valid = deliver_raw && in_queue[deliver_idx] && predicted_reg[deliver_idx];
  assign check_valid = check_raw && check_store_live;

  wire [ADDR_W-1:0] store_addr = align(check_addr, check_size);
  reg  [       7:0] check_mask;

  always @* begin
    case (check_size)
      2'd0:    check_mask = 8'h01 << store_addr[2:0];
      2'd1:    check_mask = 8'h03 << store_addr[2:0];
      2'd2:    check_mask = 8'h0f << store_addr[2:0];
      default: check_mask = 8'hff;
    endcase
  end

  // ---------------------------------------------------------------------------
  // ENVIRONMENT STATE
  // ---------------------------------------------------------------------------
  wire [IDX_W-1:0] lq_tail = lq_wrap({1'b0, lq_head_reg} + lq_count_reg);
  wire [ SQ_W-1:0] sq_tail = sq_head_reg + sq_count_reg[SQ_W-1:0];
  wire [   SQ_W:0] sq_count_next = sq_count_reg - {{SQ_W{1'b0}}, drain_valid};

  always @(posedge clk) begin
    if (!rst_n) begin
      lq_head_reg      <= {IDX_W{1'b0}};
      lq_count_reg     <= {(IDX_W + 1) {1'b0}};
      sq_head_reg      <= {SQ_W{1'b0}};
      sq_count_reg     <= {(SQ_W + 1) {1'b0}};
      sq_committed_reg <= {(SQ_W + 1) {1'b0}};
    end else begin
      sq_head_reg <= sq_head_reg + {{(SQ_W - 1) {1'b0}}, drain_valid};
      if (kill_valid) begin
        lq_count_reg <= kill_lq_keep;
        sq_count_reg <= kill_sq_keep - {{SQ_W{1'b0}}, drain_valid};
      end else begin
        lq_count_reg <= lq_count_reg + {{IDX_W{1'b0}}, alloc_load} -
            {{IDX_W{1'b0}}, commit_valid && commit_load};
        sq_count_reg <= sq_count_next + {{SQ_W{1'b0}}, alloc_store};
      end
      if (commit_valid && commit_load) begin
        lq_head_reg <= lq_wrap({1'b0, lq_head_reg} + 1'b1);
      end
      sq_committed_reg <= sq_committed_reg - {{SQ_W{1'b0}}, drain_valid} +
          {{SQ_W{1'b0}}, commit_valid && !commit_load};
    end
  end

  // load entries as the load queue keeps them
  always @(posedge clk) begin
    for (load = 0; load < DEPTH; load = load + 1) begin
      if (!rst_n) begin
        in_pipe_reg[load]   <= 1'b0;
        done_reg[load]      <= 1'b0;
        predicted_reg[load] <= 1'b0;
        delivered_reg[load] <= 1'b0;
        sq_full_reg[load]   <= 1'b0;
      end else if (alloc_load && lq_tail == load[IDX_W-1:0]) begin
        in_pipe_reg[load]   <= 1'b0;
        done_reg[load]      <= 1'b0;
        predicted_reg[load] <= alloc_predicted;
        delivered_reg[load] <= 1'b0;
        sq_full_reg[load]   <= sq_count_next == SQ_DEPTH;
        size_reg[load]      <= alloc_size;
        lap_reg[load]       <= align(alloc_lap, alloc_size);
        sq_reg[load]        <= sq_tail;
      end else begin
        if (drain_valid) begin
          sq_full_reg[load] <= 1'b0;
        end
        if (ag_valid && ag_idx == load[IDX_W-1:0]) begin
          in_pipe_reg[load] <= 1'b1;
          done_reg[load]    <= 1'b0;
          addr_reg[load]    <= align(ag_addr, size_reg[load]);
        end
        if (update_valid && update_idx == load[IDX_W-1:0]) begin
          in_pipe_reg[load] <= 1'b0;
          done_reg[load]    <= update_done;
          forward_reg[load] <= update_forward;
          store_reg[load]   <= update_store;
        end
        if (unread_valid && unread_idx == load[IDX_W-1:0]) begin
          done_reg[load] <= 1'b0;
        end
        if (deliver_valid && deliver_idx == load[IDX_W-1:0]) begin
          delivered_reg[load] <= 1'b1;
        end
      end
    end
  end

  // reference program order
  always @(posedge clk) begin
    if (!rst_n) begin
      load_valid_reg  <= {DEPTH{1'b0}};
      store_valid_reg <= {SQ_DEPTH{1'b0}};
    end else begin
      for (load = 0; load < DEPTH; load = load + 1) begin
        if (killed[load] && kill_valid) begin
          load_valid_reg[load] <= 1'b0;
        end
        if (commit_valid && commit_load && lq_head_reg == load[IDX_W-1:0]) begin
          load_valid_reg[load] <= 1'b0;
        end
        if (alloc_load && lq_tail == load[IDX_W-1:0]) begin
          load_valid_reg[load] <= 1'b1;
          store_older_reg[load]  <= store_valid_reg & ~({{(SQ_DEPTH - 1) {1'b0}}, drain_valid} <<
                                                        sq_head_reg);
          load_older_reg[load]   <= load_valid_reg & ~({{(DEPTH - 1) {1'b0}},
                                                        commit_valid && commit_load} << lq_head_reg);
          forward_link_reg[load] <= {SQ_DEPTH{1'b0}};
        end else if (update_valid && update_idx == load[IDX_W-1:0]) begin
          forward_link_reg[load] <= {{(SQ_DEPTH - 1) {1'b0}},
                                     update_link && !(drain_valid && update_store == sq_head_reg)}
              << update_store;
        end
        for (store = 0; store < SQ_DEPTH; store = store + 1) begin
          if (alloc_store && sq_tail == store[SQ_W-1:0]) begin
            store_older_reg[load][store] <= 1'b0;
          end
          // a drained store is older than every store left in the queue
          if (drain_valid && sq_head_reg == store[SQ_W-1:0] &&
              !(update_valid && update_idx == load[IDX_W-1:0])) begin
            forward_link_reg[load][store] <= 1'b0;
          end
        end
        for (other = 0; other < DEPTH; other = other + 1) begin
          if (alloc_load && lq_tail == other[IDX_W-1:0] && other != load) begin
            load_older_reg[load][other] <= 1'b0;
          end
        end
      end
      for (store = 0; store < SQ_DEPTH; store = store + 1) begin
        if (store_killed[store] && kill_valid) begin
          store_valid_reg[store] <= 1'b0;
        end
        if (drain_valid && sq_head_reg == store[SQ_W-1:0]) begin
          store_valid_reg[store] <= 1'b0;
        end
        if (alloc_store && sq_tail == store[SQ_W-1:0]) begin
          store_valid_reg[store] <= 1'b1;
          store_before_reg[store] <= store_valid_reg & ~({{(SQ_DEPTH - 1) {1'b0}}, drain_valid} <<
                                                         sq_head_reg);
        end
        for (other = 0; other < SQ_DEPTH; other = other + 1) begin
          if (alloc_store && sq_tail == other[SQ_W-1:0] && other != store) begin
            store_before_reg[store][other] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // UNIT
  // ---------------------------------------------------------------------------
  wire [     DEPTH*2-1:0] entry_size;
  wire [DEPTH*ADDR_W-1:0] entry_addr;
  wire [DEPTH*ADDR_W-1:0] entry_lap_addr;
  wire [  DEPTH*SQ_W-1:0] entry_sq;
  wire [  DEPTH*SQ_W-1:0] entry_store;
  wire [       DEPTH-1:0] is_killed = killed & {DEPTH{kill_valid}};
  wire [       DEPTH-1:0] stale_mark;
  wire                    order_valid;
  wire [       IDX_W-1:0] order_idx;
  wire [   `OOE_XLEN-1:0] order_store_pc;

  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_fields
      assign entry_size[g*2+:2]               = size_reg[g];
      assign entry_addr[g*ADDR_W+:ADDR_W]     = addr_reg[g];
      assign entry_lap_addr[g*ADDR_W+:ADDR_W] = lap_reg[g];
      assign entry_sq[g*SQ_W+:SQ_W]           = sq_reg[g];
      assign entry_store[g*SQ_W+:SQ_W]        = store_reg[g];
    end
  endgenerate

  ooe_lq_order_check #(
      .DEPTH(DEPTH),
      .IDX_W(IDX_W)
  ) u_order_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .head           (lq_head_reg),
      .sq_head        (sq_head_reg),
      .in_queue       (in_queue),
      .is_killed      (is_killed),
      .entry_size     (entry_size),
      .entry_addr     (entry_addr),
      .entry_lap_addr (entry_lap_addr),
      .entry_predicted(predicted_reg),
      .entry_delivered(delivered_reg),
      .entry_done     (done_reg),
      .entry_sq       (entry_sq),
      .entry_sq_full  (sq_full_reg),
      .entry_forward  (forward_reg),
      .entry_store    (entry_store),
      .update_valid   (update_valid),
      .update_idx     (update_idx),
      .update_done    (update_done),
      .update_store   (update_store),
      .update_forward (update_forward),
      .check_valid    (check_valid),
      .check_sq       (check_sq),
      .check_word     (store_addr[ADDR_W-1:3]),
      .check_mask     (check_mask),
      .check_pc       ({`OOE_XLEN{1'b0}}),
      .stale_mark     (stale_mark),
      .order_valid    (order_valid),
      .order_idx      (order_idx),
      .order_store_pc (order_store_pc)
  );

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  reg [   DEPTH-1:0] found;
  reg [   DEPTH-1:0] stale_expected;
  reg [   DEPTH-1:0] found_reg;
  reg [   DEPTH-1:0] found_live;
  reg [         3:0] load_first;
  reg [         3:0] load_last;
  reg [         3:0] store_first;
  reg [         3:0] store_last;
  reg                overlap;
  reg                lap_overlap;
  reg                read;
  reg                current;
  reg [SQ_DEPTH-1:0] link;

  // Byte ranges are compared, not byte masks, so the reference does not share
  // the mask shift of the RTL.
  always @* begin
    store_first = {1'b0, store_addr[2:0]};
    store_last  = store_first + (4'd1 << check_size) - 4'd1;
    for (load = 0; load < DEPTH; load = load + 1) begin
      load_first = {1'b0, addr_reg[load][2:0]};
      load_last = load_first + (4'd1 << size_reg[load]) - 4'd1;
      overlap = addr_reg[load][ADDR_W-1:3] == store_addr[ADDR_W-1:3] &&
          load_first <= store_last && store_first <= load_last;
      load_first = {1'b0, lap_reg[load][2:0]};
      load_last = load_first + (4'd1 << size_reg[load]) - 4'd1;
      lap_overlap = lap_reg[load][ADDR_W-1:3] == store_addr[ADDR_W-1:3] &&
          load_first <= store_last && store_first <= load_last;

      // data read, and whether a store younger than this one supplied it
      if (update_valid && update_idx == load[IDX_W-1:0]) begin
        read = update_done;
        link = {{(SQ_DEPTH - 1) {1'b0}}, update_link} << update_store;
      end else begin
        read = done_reg[load];
        link = forward_link_reg[load];
      end
      current = (link & store_before_reg_of(check_sq)) == {SQ_DEPTH{1'b0}} ? 1'b0 : 1'b1;

      found[load] = check_valid && load_valid_reg[load] && !(kill_valid && killed[load]) &&
          store_older_reg[load][check_sq] && read && overlap && !current;
      stale_expected[load] = check_valid && load_valid_reg[load] &&
          !(kill_valid && killed[load]) && store_older_reg[load][check_sq] &&
          predicted_reg[load] && delivered_reg[load] && lap_overlap;
    end
  end

  // stores younger than the given one
  function automatic [SQ_DEPTH-1:0] store_before_reg_of;
    input [SQ_W-1:0] older;
    integer younger;
    begin
      for (younger = 0; younger < SQ_DEPTH; younger = younger + 1) begin
        store_before_reg_of[younger] = store_valid_reg[younger] && store_before_reg[younger][older];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      found_reg <= {DEPTH{1'b0}};
    end else begin
      found_reg <= found;
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  reg ok_found;
  reg ok_stale;
  reg ok_oldest;
  reg ok_queue;
  reg ok_ages;
  reg oldest_live;
  reg [SQ_W:0] older_count;

  always @* begin
    ok_found = u_order_check.order_cand == found;
    ok_stale = stale_mark == stale_expected;
    found_live = found_reg & load_valid_reg & ~(killed &{DEPTH{kill_valid}});

    // the pick is a found load with no older found load
    oldest_live = found_live[order_idx];
    for (other = 0; other < DEPTH; other = other + 1) begin
      if (found_live[other] && load_older_reg[order_idx][other]) begin
        oldest_live = 1'b0;
      end
    end
    ok_oldest = order_valid == (found_live != {DEPTH{1'b0}}) && (!order_valid || oldest_live);

    // the queue positions agree with the reference
    ok_queue = load_valid_reg == in_queue && lq_head_reg < DEPTH && lq_count_reg <= DEPTH &&
        sq_count_reg <= SQ_DEPTH && sq_committed_reg <= sq_count_reg &&
        u_order_check.order_cand_reg == found_reg && (done_reg & in_pipe_reg) == {DEPTH{1'b0}};
    for (store = 0; store < SQ_DEPTH; store = store + 1) begin
      if (store_valid_reg[store] != ({1'b0, sq_rel[store]} < sq_count_reg)) begin
        ok_queue = 1'b0;
      end
    end

    // Lemmas for the proof. The age matrices follow the queue positions, a
    // load's older stores are the live stores below its store-queue position,
    // committed stores are older than every live load, and a forward link
    // names a live store older than its load.
    ok_ages = 1'b1;
    for (load = 0; load < DEPTH; load = load + 1) begin
      if (sq_full_reg[load] && sq_reg[load] == sq_head_reg) older_count = SQ_DEPTH;
      else older_count = {1'b0, sq_reg[load] - sq_head_reg};
      if (load_valid_reg[load]) begin
        if (older_count > sq_count_reg ||
            (sq_full_reg[load] && (sq_count_reg != SQ_DEPTH || sq_reg[load] != sq_head_reg))) begin
          ok_ages = 1'b0;
        end
        for (store = 0; store < SQ_DEPTH; store = store + 1) begin
          if (store_valid_reg[store] &&
              store_older_reg[load][store] != ({1'b0, sq_rel[store]} < older_count)) begin
            ok_ages = 1'b0;
          end
          if (store_valid_reg[store] && {1'b0, sq_rel[store]} < sq_committed_reg &&
              !store_older_reg[load][store]) begin
            ok_ages = 1'b0;
          end
          if (forward_link_reg[load][store] &&
              (!store_valid_reg[store] || !store_older_reg[load][store])) begin
            ok_ages = 1'b0;
          end
        end
        if (done_reg[load] && forward_link_reg[load] !=
            ({{(SQ_DEPTH - 1) {1'b0}}, forward_reg[load] && store_valid_reg[store_reg[load]] &&
              store_older_reg[load][store_reg[load]]} << store_reg[load])) begin
          ok_ages = 1'b0;
        end
        for (other = 0; other < DEPTH; other = other + 1) begin
          if (load_valid_reg[other] &&
              load_older_reg[load][other] != (lq_rel[other] < lq_rel[load])) begin
            ok_ages = 1'b0;
          end
          if (load_valid_reg[other] && lq_rel[other] < lq_rel[load] &&
              (store_older_reg[other] & ~store_older_reg[load] & store_valid_reg) !=
              {SQ_DEPTH{1'b0}}) begin
            ok_ages = 1'b0;
          end
        end
      end
    end
    for (store = 0; store < SQ_DEPTH; store = store + 1) begin
      for (other = 0; other < SQ_DEPTH; other = other + 1) begin
        if (store_valid_reg[store] && store_valid_reg[other] &&
            store_before_reg[store][other] != (sq_rel[other] < sq_rel[store])) begin
          ok_ages = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  always @(posedge clk) begin
    if (checking) begin
      assert (ok_found);
      assert (ok_stale);
      assert (ok_oldest);
      assert (ok_queue);
      assert (ok_ages);
    end
  end
`else
  a_found :
  assert property (@(posedge clk) disable iff (!checking) ok_found);
  a_stale :
  assert property (@(posedge clk) disable iff (!checking) ok_stale);
  a_oldest :
  assert property (@(posedge clk) disable iff (!checking) ok_oldest);
  a_queue :
  assert property (@(posedge clk) disable iff (!checking) ok_queue);
  a_ages :
  assert property (@(posedge clk) disable iff (!checking) ok_ages);
`endif

endmodule
