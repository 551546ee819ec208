// Formal wrapper of the rename tables, checkpoints and free list.
`include "ooe_defs.vh"

module ooe_rename_formal #(
    parameter ROB_W = 3  // log2 of the shadow ROB depth
) (
    input wire                                clk,
    input wire [                         2:0] take_in,
    input wire [                `OOE_WIDTH-1:0] write_in,
    input wire [                `OOE_WIDTH-1:0] ctrl_in,
    input wire [`OOE_WIDTH*`OOE_AREG_W-1:0]     dst_in,
    input wire [`OOE_WIDTH*`OOE_AREG_W-1:0]     src1_in,
    input wire [`OOE_WIDTH*`OOE_AREG_W-1:0]     src2_in,
    input wire [                         2:0] commit_in,
    input wire                                flush_in,
    input wire                                kill_in,
    input wire [               `OOE_CKPT_W-1:0] kill_ckpt_in,
    input wire [             `OOE_BRMASK_W-1:0] resolve_in
);

  localparam SLOTS = `OOE_WIDTH;
  localparam AREG_W = `OOE_AREG_W;
  localparam PREG_W = `OOE_PREG_W;
  localparam NUM_AREGS = 1 << AREG_W;
  localparam NUM_PREGS = `OOE_NUM_PREGS;
  localparam NUM_CKPT = `OOE_NUM_CKPT;
  localparam CKPT_W = `OOE_CKPT_W;
  localparam MASK_W = `OOE_BRMASK_W;
  localparam LIST_W = $clog2(`OOE_NUM_FREE_PREGS);
  localparam LIST_DEPTH = 1 << LIST_W;
  localparam HEAD_W = LIST_W + 1;
  localparam ROB_DEPTH = 1 << ROB_W;
  localparam MAP_W = (NUM_AREGS - 1) * PREG_W;

  integer slot;
  integer arch;
  integer entry;
  integer position;
  integer ckpt;

  // ---------------------------------------------------------------------------
  // RESET AND FREE INPUTS
  // ---------------------------------------------------------------------------
  wire                      rst_n;
  wire                      checking;
  wire [               2:0] take_raw;
  wire [         SLOTS-1:0] write_raw;
  wire [         SLOTS-1:0] ctrl_raw;
  wire [  SLOTS*AREG_W-1:0] dst_areg;
  wire [  SLOTS*AREG_W-1:0] src1_areg;
  wire [  SLOTS*AREG_W-1:0] src2_areg;
  wire [               2:0] commit_raw;
  wire                      flush_valid;
  wire                      kill_raw;
  wire [        CKPT_W-1:0] kill_ckpt_raw;
  wire [        MASK_W-1:0] resolve_raw;

`ifdef FORMAL
  reg [1:0] cycle_reg = 2'd0;

  always @(posedge clk) begin
    if (cycle_reg != 2'd3) begin
      cycle_reg <= cycle_reg + 2'd1;
    end
  end

  assign rst_n         = cycle_reg != 2'd0;
  assign checking      = cycle_reg != 2'd0;
  assign take_raw      = take_in;
  assign write_raw     = write_in;
  assign ctrl_raw      = ctrl_in;
  assign dst_areg      = dst_in;
  assign src1_areg     = src1_in;
  assign src2_areg     = src2_in;
  assign commit_raw    = commit_in;
  assign flush_valid   = flush_in;
  assign kill_raw      = kill_in;
  assign kill_ckpt_raw = kill_ckpt_in;
  assign resolve_raw   = resolve_in;
`else
  // random stimulus for the simulation run
  reg [             3:0] cycle_reg = 4'd0;
  reg [             2:0] take_sim;
  reg [       SLOTS-1:0] write_sim;
  reg [       SLOTS-1:0] ctrl_sim;
  reg [SLOTS*AREG_W-1:0] dst_sim;
  reg [SLOTS*AREG_W-1:0] src1_sim;
  reg [SLOTS*AREG_W-1:0] src2_sim;
  reg [             2:0] commit_sim;
  reg                    flush_sim;
  reg                    kill_sim;
  reg [      CKPT_W-1:0] kill_ckpt_sim;
  reg [      MASK_W-1:0] resolve_sim;

  always @(posedge clk) begin
    if (cycle_reg != 4'd15) begin
      cycle_reg <= cycle_reg + 4'd1;
    end
  end

  assign rst_n    = cycle_reg > 4'd2;
  assign checking = cycle_reg > 4'd3;

  always @(negedge clk) begin
    take_sim      = 3'($urandom % 5);
    write_sim     = SLOTS'($urandom | $urandom);
    ctrl_sim      = SLOTS'($urandom & $urandom & $urandom);
    dst_sim       = (SLOTS * AREG_W)'($urandom);
    src1_sim      = (SLOTS * AREG_W)'($urandom);
    src2_sim      = (SLOTS * AREG_W)'($urandom);
    commit_sim    = 3'($urandom % 5);
    flush_sim     = $urandom % 64 == 0;
    kill_sim      = $urandom % 8 == 0;
    kill_ckpt_sim = CKPT_W'($urandom);
    resolve_sim   = MASK_W'($urandom % 4 == 0 ? $urandom : 0);
  end

  assign take_raw      = take_sim;
  assign write_raw     = write_sim;
  assign ctrl_raw      = ctrl_sim;
  assign dst_areg      = dst_sim;
  assign src1_areg     = src1_sim;
  assign src2_areg     = src2_sim;
  assign commit_raw    = commit_sim;
  assign flush_valid   = flush_sim;
  assign kill_raw      = kill_sim;
  assign kill_ckpt_raw = kill_ckpt_sim;
  assign resolve_raw   = resolve_sim;
`endif

  // ---------------------------------------------------------------------------
  // SHADOW ROB
  // ---------------------------------------------------------------------------
  // Every renamed op is kept in order with its destination, stale register and
  // checkpoint until it commits or is killed.
  reg  [     ROB_DEPTH-1:0] rob_dst_reg;
  reg  [ROB_DEPTH*AREG_W-1:0] rob_rd_reg;
  reg  [ROB_DEPTH*PREG_W-1:0] rob_preg_reg;
  reg  [ROB_DEPTH*PREG_W-1:0] rob_stale_reg;
  reg  [ROB_DEPTH*HEAD_W-1:0] rob_pos_reg;  // free-list head after the op
  reg  [ ROB_DEPTH*MAP_W-1:0] rob_map_reg;  // RAT after the op
  reg  [     ROB_DEPTH-1:0] rob_ctrl_reg;
  reg  [ROB_DEPTH*CKPT_W-1:0] rob_ckpt_reg;
  reg  [         ROB_W:0] rob_head_reg;
  reg  [         ROB_W:0] rob_tail_reg;
  reg  [      NUM_CKPT-1:0] ckpt_live_reg;  // held by an op in flight, not resolved
  reg  [         ROB_W:0] ckpt_tail_reg [0:NUM_CKPT-1];

  wire [         ROB_W:0] rob_count = rob_tail_reg - rob_head_reg;

  // ---------------------------------------------------------------------------
  // LEGAL INPUTS
  // ---------------------------------------------------------------------------
  wire [   SLOTS*PREG_W-1:0] src1_preg;
  wire [   SLOTS*PREG_W-1:0] src2_preg;
  wire [   SLOTS*PREG_W-1:0] dst_preg;
  wire [   SLOTS*PREG_W-1:0] stale_preg;
  wire                       ckpt_available;
  wire [         CKPT_W-1:0] ckpt_id;
  wire [         MASK_W-1:0] branch_mask;
  wire [   SLOTS*PREG_W-1:0] pop_preg;
  wire [         HEAD_W-1:0] free_count;
  wire [         HEAD_W-1:0] head_after_pop;
  wire                       restore_valid;
  wire [         HEAD_W-1:0] restore_head;

  reg  [          SLOTS-1:0] dst_alloc;
  reg  [          SLOTS-1:0] take;
  reg                        ckpt_take;
  reg  [               2:0] pop_count;
  reg  [               2:0] take_count;
  reg                        prefix_ok;
  reg  [          SLOTS-1:0] commit_valid;
  reg  [    SLOTS*AREG_W-1:0] commit_rd;
  reg  [          SLOTS-1:0] commit_dst_valid;
  reg  [    SLOTS*PREG_W-1:0] commit_dst_preg;
  reg  [    SLOTS*PREG_W-1:0] commit_stale_preg;
  reg  [               2:0] commit_count;
  reg                        commit_ok;
  reg  [         ROB_W-1:0] rob_index;
  wire                       kill_valid;
  wire [         MASK_W-1:0] kill_mask;
  wire [         MASK_W-1:0] resolve_mask;

  // A rename group is an in-order prefix that fits the free registers, the
  // shadow ROB and the checkpoints, and ends after its first control op. The
  // rename stage is empty in a recovery cycle.
  always @* begin
    take       = {SLOTS{1'b0}};
    pop_count  = 3'd0;
    take_count = 3'd0;
    ckpt_take  = 1'b0;
    prefix_ok  = !flush_valid && !kill_valid;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      dst_alloc[slot] = write_raw[slot] && (dst_areg[slot*AREG_W+:AREG_W] != {AREG_W{1'b0}});
      if (slot[2:0] >= take_raw) begin
        prefix_ok = 1'b0;
      end
      if ({1'b0, pop_count} + {3'd0, dst_alloc[slot]} > free_count) begin
        prefix_ok = 1'b0;
      end
      if ({1'b0, rob_count} + {1'b0, take_count} + 1 > ROB_DEPTH) begin
        prefix_ok = 1'b0;
      end
      if (ctrl_raw[slot] && !ckpt_available) begin
        prefix_ok = 1'b0;
      end
      take[slot] = prefix_ok;
      if (prefix_ok) begin
        pop_count  = pop_count + {2'b00, dst_alloc[slot]};
        take_count = take_count + 3'd1;
        if (ctrl_raw[slot]) begin
          ckpt_take = 1'b1;
          prefix_ok = 1'b0;
        end
      end
    end
  end

  // Commits retire the oldest ops in order, and never a control op whose
  // checkpoint is still held, because a branch completes only once resolved.
  always @* begin
    commit_valid      = {SLOTS{1'b0}};
    commit_rd         = {SLOTS * AREG_W{1'b0}};
    commit_dst_valid  = {SLOTS{1'b0}};
    commit_dst_preg   = {SLOTS * PREG_W{1'b0}};
    commit_stale_preg = {SLOTS * PREG_W{1'b0}};
    commit_count      = 3'd0;
    commit_ok         = 1'b1;
    rob_index         = {ROB_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      rob_index = rob_head_reg[ROB_W-1:0] + slot[ROB_W-1:0];
      if (slot[2:0] >= commit_raw || slot >= rob_count) begin
        commit_ok = 1'b0;
      end
      if (rob_ctrl_reg[rob_index] && ckpt_live_reg[rob_ckpt_reg[rob_index*CKPT_W+:CKPT_W]]) begin
        commit_ok = 1'b0;
      end
      if (commit_ok) begin
        commit_valid[slot]                        = 1'b1;
        commit_rd[slot*AREG_W+:AREG_W]            = rob_rd_reg[rob_index*AREG_W+:AREG_W];
        commit_dst_valid[slot]                    = rob_dst_reg[rob_index];
        commit_dst_preg[slot*PREG_W+:PREG_W]      = rob_preg_reg[rob_index*PREG_W+:PREG_W];
        commit_stale_preg[slot*PREG_W+:PREG_W]    = rob_stale_reg[rob_index*PREG_W+:PREG_W];
        commit_count = commit_count + 3'd1;
      end
    end
  end

  // kill only of a held checkpoint, resolve only of held ones
  assign kill_valid   = kill_raw && (kill_ckpt_raw < NUM_CKPT) && ckpt_live_reg[kill_ckpt_raw] &&
      !flush_valid;
  assign kill_mask    = {{(MASK_W - 1) {1'b0}}, kill_valid} << kill_ckpt_raw;
  assign resolve_mask = resolve_raw & ckpt_live_reg & ~kill_mask & {MASK_W{!flush_valid}};

  wire [SLOTS-1:0] push_valid = commit_valid & commit_dst_valid;

  // ---------------------------------------------------------------------------
  // UNITS
  // ---------------------------------------------------------------------------
  ooe_free_list #(
      .INDEX_W(LIST_W)
  ) u_free_list (
      .clk           (clk),
      .rst_n         (rst_n),
      .pop_count     (pop_count),
      .pop_preg      (pop_preg),
      .free_count    (free_count),
      .head_after_pop(head_after_pop),
      .push_valid    (push_valid),
      .push_preg     (commit_stale_preg),
      .flush_valid   (flush_valid),
      .restore_valid (restore_valid),
      .restore_head  (restore_head)
  );

  ooe_rename #(
      .HEAD_W(HEAD_W)
  ) u_rename (
      .clk             (clk),
      .rst_n           (rst_n),
      .src1_areg       (src1_areg),
      .src2_areg       (src2_areg),
      .dst_areg        (dst_areg),
      .dst_alloc       (dst_alloc),
      .take            (take),
      .ckpt_take       (ckpt_take),
      .src1_preg       (src1_preg),
      .src2_preg       (src2_preg),
      .dst_preg        (dst_preg),
      .stale_preg      (stale_preg),
      .ckpt_available  (ckpt_available),
      .ckpt_id         (ckpt_id),
      .branch_mask     (branch_mask),
      .pop_preg        (pop_preg),
      .head_after_pop  (head_after_pop),
      .restore_valid   (restore_valid),
      .restore_head    (restore_head),
      .flush_valid     (flush_valid),
      .kill_valid      (kill_valid),
      .kill_mask       (kill_mask),
      .kill_ckpt       (kill_ckpt_raw),
      .resolve_mask    (resolve_mask),
      .commit_valid    (commit_valid),
      .commit_rd       (commit_rd),
      .commit_dst_valid(commit_dst_valid),
      .commit_dst_preg (commit_dst_preg)
  );

  // ---------------------------------------------------------------------------
  // SHADOW ROB UPDATE
  // ---------------------------------------------------------------------------
  reg [  ROB_W:0] write_index;
  reg [  ROB_W:0] kill_offset;
  reg [  ROB_W:0] ckpt_offset;
  reg [NUM_CKPT-1:0] ckpt_freed;
  reg [HEAD_W-1:0] group_pos;
  reg [MAP_W-1:0] group_map;
  reg [SLOTS*HEAD_W-1:0] slot_pos;
  reg [SLOTS*MAP_W-1:0] slot_map;

  // list head and RAT after each slot of the group
  always @* begin
    group_pos = u_free_list.head_reg;
    for (arch = 1; arch < NUM_AREGS; arch = arch + 1) begin
      group_map[(arch-1)*PREG_W+:PREG_W] = u_rename.rat_reg[arch];
    end
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (dst_alloc[slot]) begin
        group_pos = group_pos + {{(HEAD_W - 1) {1'b0}}, 1'b1};
        for (arch = 1; arch < NUM_AREGS; arch = arch + 1) begin
          if (dst_areg[slot*AREG_W+:AREG_W] == arch[AREG_W-1:0]) begin
            group_map[(arch-1)*PREG_W+:PREG_W] = dst_preg[slot*PREG_W+:PREG_W];
          end
        end
      end
      slot_pos[slot*HEAD_W+:HEAD_W] = group_pos;
      slot_map[slot*MAP_W+:MAP_W]   = group_map;
    end
  end

  // A kill frees its own checkpoint and every one taken after its branch.
  always @* begin
    kill_offset = ckpt_tail_reg[kill_ckpt_raw] - rob_head_reg;
    ckpt_freed  = resolve_mask | {NUM_CKPT{flush_valid}};
    for (ckpt = 0; ckpt < NUM_CKPT; ckpt = ckpt + 1) begin
      ckpt_offset = ckpt_tail_reg[ckpt] - rob_head_reg;
      if (kill_valid && ckpt_offset >= kill_offset) begin
        ckpt_freed[ckpt] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rob_head_reg  <= {(ROB_W + 1) {1'b0}};
      rob_tail_reg  <= {(ROB_W + 1) {1'b0}};
      ckpt_live_reg <= {NUM_CKPT{1'b0}};
    end else begin
      rob_head_reg  <= rob_head_reg + {{(ROB_W - 2) {1'b0}}, commit_count};
      ckpt_live_reg <= (ckpt_live_reg & ~ckpt_freed) |
          ({{(NUM_CKPT - 1) {1'b0}}, ckpt_take} << ckpt_id);
      if (flush_valid) begin
        rob_tail_reg <= rob_head_reg + {{(ROB_W - 2) {1'b0}}, commit_count};
      end else if (kill_valid) begin
        rob_tail_reg <= ckpt_tail_reg[kill_ckpt_raw];
      end else begin
        rob_tail_reg <= rob_tail_reg + {{(ROB_W - 2) {1'b0}}, take_count};
      end
    end
  end

  always @(posedge clk) begin
    if (ckpt_take) begin
      ckpt_tail_reg[ckpt_id] <= rob_tail_reg + {{(ROB_W - 2) {1'b0}}, take_count};
    end
  end

  // A branch whose checkpoint is freed no longer holds it, and the id can be
  // reused by a younger branch.
  always @(posedge clk) begin
    for (entry = 0; entry < ROB_DEPTH; entry = entry + 1) begin
      if (ckpt_freed[rob_ckpt_reg[entry*CKPT_W+:CKPT_W]]) begin
        rob_ctrl_reg[entry] <= 1'b0;
      end
    end
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      write_index = rob_tail_reg + slot[ROB_W:0];
      if (take[slot]) begin
        rob_dst_reg[write_index[ROB_W-1:0]] <= dst_alloc[slot];
        rob_rd_reg[write_index[ROB_W-1:0]*AREG_W+:AREG_W] <= dst_areg[slot*AREG_W+:AREG_W];
        rob_preg_reg[write_index[ROB_W-1:0]*PREG_W+:PREG_W] <= dst_preg[slot*PREG_W+:PREG_W];
        rob_stale_reg[write_index[ROB_W-1:0]*PREG_W+:PREG_W] <= stale_preg[slot*PREG_W+:PREG_W];
        rob_ctrl_reg[write_index[ROB_W-1:0]] <= ctrl_raw[slot];
        rob_ckpt_reg[write_index[ROB_W-1:0]*CKPT_W+:CKPT_W] <= ckpt_id;
        rob_pos_reg[write_index[ROB_W-1:0]*HEAD_W+:HEAD_W] <= slot_pos[slot*HEAD_W+:HEAD_W];
        rob_map_reg[write_index[ROB_W-1:0]*MAP_W+:MAP_W] <= slot_map[slot*MAP_W+:MAP_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REFERENCE CHECKS
  // ---------------------------------------------------------------------------
  // Each op in flight is checked against the op before it, and the oldest
  // against the commit state, through the list position and RAT kept with
  // every op. The solvers stall a step past the shortest depths on a replay
  // of the ROB from its head.
  reg [HEAD_W-1:0] free_span;
  reg [HEAD_W-1:0] flight_span;
  reg [HEAD_W-1:0] list_span;
  reg [ROB_W-1:0] op_age;
  reg [ROB_W-1:0] op_prev;
  reg [ROB_W-1:0] op_last;
  reg [CKPT_W-1:0] op_ckpt;
  reg [ROB_W:0] op_tail;
  reg [HEAD_W-1:0] pos_before;
  reg [HEAD_W-1:0] pos_expect;
  reg [MAP_W-1:0] map_before;
  reg [MAP_W-1:0] map_expect;
  reg [MAP_W-1:0] rrat_map;
  reg [MAP_W-1:0] rat_map;
  reg [ROB_W:0] held_offset;
  reg [ROB_W-1:0] held_slot;
  reg [ROB_W:0] age_this;
  reg [ROB_W:0] age_other;
  reg [PREG_W-1:0] owned[0:LIST_DEPTH+NUM_AREGS-2];
  reg [NUM_PREGS-1:0] rat_seen;
  reg [PREG_W-1:0] preg;
  integer other;

  reg ok_partition;
  reg ok_flight_order;
  reg ok_rat_injective;
  reg ok_rat_model;
  reg ok_ckpt_valid;
  reg ok_ckpt_held;
  reg ok_ckpt_contents;
  reg ok_free_count;
  reg ok_ckpt_order;
  reg ok_list_heads;

  always @* begin
    free_span   = u_free_list.tail_reg - u_free_list.head_reg;
    flight_span = u_free_list.head_reg - u_free_list.commit_head_reg;
    list_span   = u_free_list.tail_reg - u_free_list.commit_head_reg;
    for (arch = 1; arch < NUM_AREGS; arch = arch + 1) begin
      rrat_map[(arch-1)*PREG_W+:PREG_W] = u_rename.rrat_reg[arch];
      rat_map[(arch-1)*PREG_W+:PREG_W]  = u_rename.rat_reg[arch];
    end

    ok_free_count    = free_span <= LIST_DEPTH && flight_span <= LIST_DEPTH &&
        list_span == LIST_DEPTH;
    ok_ckpt_valid    = u_rename.ckpt_valid_reg == ckpt_live_reg;
    ok_ckpt_held     = rob_count <= ROB_DEPTH;
    ok_flight_order  = 1'b1;
    ok_rat_model     = 1'b1;
    ok_ckpt_contents = 1'b1;
    ok_list_heads    = 1'b1;
    ok_rat_injective = 1'b1;

    rat_seen      = {NUM_PREGS{1'b0}};

    // The list always holds the free registers and the destinations in
    // flight, so with the retirement table it holds every register but 0 once.
    for (entry = 0; entry < LIST_DEPTH; entry = entry + 1) begin
      owned[entry] = u_free_list.list_reg[entry];
    end
    for (arch = 1; arch < NUM_AREGS; arch = arch + 1) begin
      owned[LIST_DEPTH+arch-1] = u_rename.rrat_reg[arch];
    end
    ok_partition = 1'b1;
    for (entry = 0; entry < LIST_DEPTH + NUM_AREGS - 1; entry = entry + 1) begin
      if (owned[entry] == {PREG_W{1'b0}} || owned[entry] >= NUM_PREGS) begin
        ok_partition = 1'b0;
      end
      for (other = entry + 1; other < LIST_DEPTH + NUM_AREGS - 1; other = other + 1) begin
        if (owned[entry] == owned[other]) begin
          ok_partition = 1'b0;
        end
      end
    end

    // ops in flight
    op_last = rob_tail_reg[ROB_W-1:0] - {{(ROB_W - 1) {1'b0}}, 1'b1};
    for (entry = 0; entry < ROB_DEPTH; entry = entry + 1) begin
      op_age  = entry[ROB_W-1:0] - rob_head_reg[ROB_W-1:0];
      op_prev = entry[ROB_W-1:0] - {{(ROB_W - 1) {1'b0}}, 1'b1};
      op_ckpt = rob_ckpt_reg[entry*CKPT_W+:CKPT_W];
      op_tail = rob_head_reg + {1'b0, op_age} + {{ROB_W{1'b0}}, 1'b1};
      preg    = rob_preg_reg[entry*PREG_W+:PREG_W];
      if (op_age == {ROB_W{1'b0}}) begin
        pos_before = u_free_list.commit_head_reg;
        map_before = rrat_map;
      end else begin
        pos_before = rob_pos_reg[op_prev*HEAD_W+:HEAD_W];
        map_before = rob_map_reg[op_prev*MAP_W+:MAP_W];
      end

      pos_expect = pos_before;
      map_expect = map_before;
      if (rob_dst_reg[entry]) begin
        pos_expect = pos_before + {{(HEAD_W - 1) {1'b0}}, 1'b1};
      end
      for (arch = 1; arch < NUM_AREGS; arch = arch + 1) begin
        if (rob_dst_reg[entry] && rob_rd_reg[entry*AREG_W+:AREG_W] == arch[AREG_W-1:0]) begin
          map_expect[(arch-1)*PREG_W+:PREG_W] = preg;
          if ({1'b0, op_age} < rob_count &&
              rob_stale_reg[entry*PREG_W+:PREG_W] != map_before[(arch-1)*PREG_W+:PREG_W]) begin
            ok_flight_order = 1'b0;
          end
        end
      end

      if ({1'b0, op_age} < rob_count) begin
        // destination popped at the list position after the op before it
        if (rob_dst_reg[entry]) begin
          if (rob_rd_reg[entry*AREG_W+:AREG_W] == {AREG_W{1'b0}} ||
              u_free_list.list_reg[pos_before[LIST_W-1:0]] != preg) begin
            ok_flight_order = 1'b0;
          end
        end
        if (rob_pos_reg[entry*HEAD_W+:HEAD_W] != pos_expect) begin
          ok_flight_order = 1'b0;
        end
        if (rob_map_reg[entry*MAP_W+:MAP_W] != map_expect) begin
          ok_rat_model = 1'b0;
        end

        // a branch holds a live checkpoint that ends at its own slot
        if (rob_ctrl_reg[entry] && (op_ckpt >= NUM_CKPT || !ckpt_live_reg[op_ckpt] ||
            ckpt_tail_reg[op_ckpt] != op_tail)) begin
          ok_ckpt_held = 1'b0;
        end

        // the checkpoint is the state after its branch
        for (ckpt = 0; ckpt < NUM_CKPT; ckpt = ckpt + 1) begin
          if (rob_ctrl_reg[entry] && op_ckpt == ckpt[CKPT_W-1:0]) begin
            if (u_rename.u_checkpoint.map_copy[ckpt*MAP_W+:MAP_W] !=
                rob_map_reg[entry*MAP_W+:MAP_W]) begin
              ok_ckpt_contents = 1'b0;
            end
            if (u_rename.u_checkpoint.head_copy[ckpt*HEAD_W+:HEAD_W] !=
                rob_pos_reg[entry*HEAD_W+:HEAD_W]) begin
              ok_list_heads = 1'b0;
            end
          end
        end
      end
    end

    // the youngest op gives the speculative head and RAT
    if (rob_count == {(ROB_W + 1) {1'b0}}) begin
      if (u_free_list.head_reg != u_free_list.commit_head_reg) begin
        ok_list_heads = 1'b0;
      end
      if (rat_map != rrat_map) begin
        ok_rat_model = 1'b0;
      end
    end else begin
      if (u_free_list.head_reg != rob_pos_reg[op_last*HEAD_W+:HEAD_W]) begin
        ok_list_heads = 1'b0;
      end
      if (rat_map != rob_map_reg[op_last*MAP_W+:MAP_W]) begin
        ok_rat_model = 1'b0;
      end
    end

    // a held checkpoint belongs to a branch in flight
    for (ckpt = 0; ckpt < NUM_CKPT; ckpt = ckpt + 1) begin
      held_offset = ckpt_tail_reg[ckpt] - rob_head_reg;
      held_slot   = ckpt_tail_reg[ckpt][ROB_W-1:0] - {{(ROB_W - 1) {1'b0}}, 1'b1};
      if (ckpt_live_reg[ckpt] && (held_offset == {(ROB_W + 1) {1'b0}} ||
          held_offset > rob_count || !rob_ctrl_reg[held_slot] ||
          rob_ckpt_reg[held_slot*CKPT_W+:CKPT_W] != ckpt[CKPT_W-1:0])) begin
        ok_ckpt_held = 1'b0;
      end
    end

    // a held checkpoint knows exactly the held checkpoints taken before it
    ok_ckpt_order = 1'b1;
    for (ckpt = 0; ckpt < NUM_CKPT; ckpt = ckpt + 1) begin
      age_this = ckpt_tail_reg[ckpt] - rob_head_reg;
      for (other = 0; other < NUM_CKPT; other = other + 1) begin
        age_other = ckpt_tail_reg[other] - rob_head_reg;
        if (ckpt_live_reg[ckpt] && u_rename.ckpt_older_reg[ckpt][other] !=
            (ckpt_live_reg[other] && age_other < age_this)) begin
          ok_ckpt_order = 1'b0;
        end
      end
    end

    for (arch = 1; arch < NUM_AREGS; arch = arch + 1) begin
      preg = u_rename.rat_reg[arch];
      if (rat_seen[preg] || preg == {PREG_W{1'b0}}) begin
        ok_rat_injective = 1'b0;
      end
      rat_seen[preg] = 1'b1;
    end
  end

  // REGISTERS SEEN FROM EACH OP
  // Were every op up to this one committed, its RAT, the list from its own
  // position to the tail and the stale registers of those ops would hold
  // every register but 0 once. This is what keeps the RAT of a younger op
  // injective across commits and kills.
  localparam SEEN = NUM_AREGS - 1 + LIST_DEPTH + ROB_DEPTH;

  reg ok_map_owned;
  reg [PREG_W-1:0] seen_preg[0:SEEN-1];
  reg [SEEN-1:0] seen_valid;
  reg [ROB_W-1:0] seen_age;
  reg [ROB_W-1:0] other_age;
  reg [HEAD_W-1:0] seen_span;
  reg [LIST_W-1:0] seen_offset;
  integer value;
  integer later;

  always @* begin
    ok_map_owned = 1'b1;
    for (entry = 0; entry < ROB_DEPTH; entry = entry + 1) begin
      seen_age  = entry[ROB_W-1:0] - rob_head_reg[ROB_W-1:0];
      seen_span = u_free_list.tail_reg - rob_pos_reg[entry*HEAD_W+:HEAD_W];
      for (arch = 1; arch < NUM_AREGS; arch = arch + 1) begin
        seen_preg[arch-1]  = rob_map_reg[entry*MAP_W+(arch-1)*PREG_W+:PREG_W];
        seen_valid[arch-1] = 1'b1;
      end
      for (value = 0; value < LIST_DEPTH; value = value + 1) begin
        seen_offset = value[LIST_W-1:0] - rob_pos_reg[entry*HEAD_W+:LIST_W];
        seen_preg[NUM_AREGS-1+value]  = u_free_list.list_reg[value];
        seen_valid[NUM_AREGS-1+value] = {1'b0, seen_offset} < seen_span;
      end
      for (other = 0; other < ROB_DEPTH; other = other + 1) begin
        other_age = other[ROB_W-1:0] - rob_head_reg[ROB_W-1:0];
        seen_preg[NUM_AREGS-1+LIST_DEPTH+other]  = rob_stale_reg[other*PREG_W+:PREG_W];
        seen_valid[NUM_AREGS-1+LIST_DEPTH+other] = rob_dst_reg[other] && other_age <= seen_age;
      end
      if ({1'b0, seen_age} < rob_count) begin
        for (value = 0; value < SEEN; value = value + 1) begin
          if (seen_valid[value] && seen_preg[value] == {PREG_W{1'b0}}) begin
            ok_map_owned = 1'b0;
          end
          for (later = value + 1; later < SEEN; later = later + 1) begin
            if (seen_valid[value] && seen_valid[later] && seen_preg[value] == seen_preg[later]) begin
              ok_map_owned = 1'b0;
            end
          end
        end
      end
    end
  end

  // NESTED KILLS
  // The covers mark the cycle after a kill while every checkpoint is held, of
  // the oldest checkpoint, which frees them all, and of one between an older
  // and a younger one, which keeps the older.
  reg nested_kill_reg;
  reg middle_kill_reg;
  reg [NUM_CKPT-1:0] kill_younger;

  always @* begin
    for (ckpt = 0; ckpt < NUM_CKPT; ckpt = ckpt + 1) begin
      kill_younger[ckpt] = ckpt_live_reg[ckpt] && u_rename.ckpt_older_reg[ckpt][kill_ckpt_raw];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      nested_kill_reg <= 1'b0;
      middle_kill_reg <= 1'b0;
    end else begin
      nested_kill_reg <= kill_valid && (&ckpt_live_reg) &&
          u_rename.ckpt_older_reg[kill_ckpt_raw] == {MASK_W{1'b0}};
      middle_kill_reg <= kill_valid && (&ckpt_live_reg) &&
          u_rename.ckpt_older_reg[kill_ckpt_raw] != {MASK_W{1'b0}} &&
          kill_younger != {NUM_CKPT{1'b0}};
    end
  end

`ifdef FORMAL
  always @(posedge clk) begin
    if (checking) begin
      cover (nested_kill_reg);
    end
  end

  // a middle checkpoint needs three
  generate
    if (NUM_CKPT > 2) begin : g_middle_kill
      always @(posedge clk) begin
        if (checking) begin
          cover (middle_kill_reg);
        end
      end
    end
  endgenerate

  // checkpoint bookkeeping
  always @(posedge clk) begin
    if (checking) begin
      assert (ok_ckpt_valid);
      assert (ok_ckpt_order);
      assert (ok_ckpt_held);
    end
  end

`ifndef OOE_RENAME_BOOKKEEPING
  // register numbers and list positions
  always @(posedge clk) begin
    if (checking) begin
      assert (ok_free_count);
      assert (ok_list_heads);
      assert (ok_partition);
      assert (ok_flight_order);
      assert (ok_rat_injective);
      assert (ok_rat_model);
      assert (ok_ckpt_contents);
      assert (ok_map_owned);
    end
  end
`endif
`else
  a_partition :
  assert property (@(posedge clk) disable iff (!checking) ok_partition);
  a_flight_order :
  assert property (@(posedge clk) disable iff (!checking) ok_flight_order);
  a_rat_injective :
  assert property (@(posedge clk) disable iff (!checking) ok_rat_injective);
  a_rat_model :
  assert property (@(posedge clk) disable iff (!checking) ok_rat_model);
  a_ckpt_valid :
  assert property (@(posedge clk) disable iff (!checking) ok_ckpt_valid);
  a_ckpt_contents :
  assert property (@(posedge clk) disable iff (!checking) ok_ckpt_contents);
  a_free_count :
  assert property (@(posedge clk) disable iff (!checking) ok_free_count);
  a_ckpt_order :
  assert property (@(posedge clk) disable iff (!checking) ok_ckpt_order);
  a_list_heads :
  assert property (@(posedge clk) disable iff (!checking) ok_list_heads);
  a_ckpt_held :
  assert property (@(posedge clk) disable iff (!checking) ok_ckpt_held);
  a_map_owned :
  assert property (@(posedge clk) disable iff (!checking) ok_map_owned);
  c_nested_kill :
  cover property (@(posedge clk) disable iff (!checking) nested_kill_reg);
  generate
    if (NUM_CKPT > 2) begin : g_middle_kill
      c_middle_kill :
      cover property (@(posedge clk) disable iff (!checking) middle_kill_reg);
    end
  endgenerate
`endif

endmodule
