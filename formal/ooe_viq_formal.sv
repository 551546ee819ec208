// Formal wrapper of one VIQ slice with its tag pool.
`include "ooe_defs.vh"

module ooe_viq_formal #(
    parameter DEPTH    = 4,
    parameter NUM_TAGS = 4
) (
    input wire                           clk,
    input wire [         `OOE_WIDTH-1:0] insert_in,
    input wire [         `OOE_WIDTH-1:0] want_tag_in,
    input wire [`OOE_WIDTH*NUM_TAGS-1:0] vector_in,
    input wire [       `OOE_WIDTH*2-1:0] mask_in,
    input wire [              DEPTH-1:0] select_in,
    input wire                           report_in,
    input wire                           pass_in,
    input wire [   $clog2(NUM_TAGS)-1:0] report_tag_in,
    input wire                           kill_in,
    input wire [                    1:0] kill_mask_in,
    input wire [                    1:0] resolve_in,
    input wire                           flush_in,
    input wire [       `OOE_WIDTH*6-1:0] side_in
);

  localparam SLOTS = `OOE_WIDTH;
  localparam TAG_W = $clog2(NUM_TAGS);
  localparam MASK_W = `OOE_BRMASK_W;
  localparam LIVE_W = 2;  // checkpoints used by the environment
  localparam WAIT_W = 2;
  localparam [WAIT_W-1:0] WAIT_LIMIT = 2;  // cycles from check and empty vector to resolve
  localparam SIDE_W = 6;  // destination valid, register, branch, checkpoint
  localparam SMALL_W = 2;  // register and checkpoint bits used by the environment
  localparam SIDE_DST_VALID = 0;
  localparam SIDE_DST_LSB = 1;
  localparam SIDE_BRANCH = 3;
  localparam SIDE_CKPT_LSB = 4;

  integer                      row;
  integer                      slot;
  integer                      tag;

  // ---------------------------------------------------------------------------
  // RESET AND FREE INPUTS
  // ---------------------------------------------------------------------------
  wire                         rst_n;
  wire                         checking;
  wire    [         SLOTS-1:0] insert_raw;
  wire    [         SLOTS-1:0] want_tag_raw;
  wire    [SLOTS*NUM_TAGS-1:0] vector_raw;
  wire    [  SLOTS*LIVE_W-1:0] mask_raw;
  wire    [         DEPTH-1:0] select_raw;
  wire                         report_raw;
  wire                         pass_raw;
  wire    [         TAG_W-1:0] report_tag_raw;
  wire                         kill_raw;
  wire    [        LIVE_W-1:0] kill_mask_raw;
  wire    [        LIVE_W-1:0] resolve_raw;
  wire                         flush_raw;
  wire    [  SLOTS*SIDE_W-1:0] side_raw;

`ifdef FORMAL
  reg [1:0] cycle_reg = 2'd0;

  always @(posedge clk) begin
    if (cycle_reg != 2'd3) begin
      cycle_reg <= cycle_reg + 2'd1;
    end
  end

  assign rst_n          = cycle_reg != 2'd0;
  assign checking       = cycle_reg != 2'd0;
  assign insert_raw     = insert_in;
  assign want_tag_raw   = want_tag_in;
  assign vector_raw     = vector_in;
  assign mask_raw       = mask_in;
  assign select_raw     = select_in;
  assign report_raw     = report_in;
  assign pass_raw       = pass_in;
  assign report_tag_raw = report_tag_in;
  assign kill_raw       = kill_in;
  assign kill_mask_raw  = kill_mask_in;
  assign resolve_raw    = resolve_in;
  assign flush_raw      = flush_in;
  assign side_raw       = side_in;
`else
  // random stimulus for the simulation run
  reg [               3:0] cycle_reg = 4'd0;
  reg [         SLOTS-1:0] insert_sim;
  reg [         SLOTS-1:0] want_tag_sim;
  reg [SLOTS*NUM_TAGS-1:0] vector_sim;
  reg [  SLOTS*LIVE_W-1:0] mask_sim;
  reg [         DEPTH-1:0] select_sim;
  reg                      report_sim;
  reg                      pass_sim;
  reg [         TAG_W-1:0] report_tag_sim;
  reg                      kill_sim;
  reg [        LIVE_W-1:0] kill_mask_sim;
  reg [        LIVE_W-1:0] resolve_sim;
  reg                      flush_sim;
  reg [  SLOTS*SIDE_W-1:0] side_sim;

  always @(posedge clk) begin
    if (cycle_reg != 4'd15) begin
      cycle_reg <= cycle_reg + 4'd1;
    end
  end

  assign rst_n    = cycle_reg > 4'd2;
  assign checking = cycle_reg > 4'd3;

  always @(negedge clk) begin
    insert_sim     = SLOTS'($urandom) & SLOTS'($urandom);
    want_tag_sim   = SLOTS'($urandom);
    vector_sim     = (SLOTS * NUM_TAGS)'({$urandom, $urandom});
    mask_sim       = (SLOTS * LIVE_W)'($urandom) & (SLOTS * LIVE_W)'($urandom);
    select_sim     = DEPTH'($urandom) & DEPTH'($urandom);
    report_sim     = $urandom % 2 == 0;
    pass_sim       = $urandom % 4 != 0;
    report_tag_sim = TAG_W'($urandom);
    kill_sim       = $urandom % 24 == 0;
    kill_mask_sim  = LIVE_W'($urandom);
    resolve_sim    = LIVE_W'($urandom % 8 == 0 ? $urandom : 0);
    flush_sim      = $urandom % 128 == 0;
    side_sim       = (SLOTS * SIDE_W)'($urandom);
  end

  assign insert_raw     = insert_sim;
  assign want_tag_raw   = want_tag_sim;
  assign vector_raw     = vector_sim;
  assign mask_raw       = mask_sim;
  assign select_raw     = select_sim;
  assign report_raw     = report_sim;
  assign pass_raw       = pass_sim;
  assign report_tag_raw = report_tag_sim;
  assign kill_raw       = kill_sim;
  assign kill_mask_raw  = kill_mask_sim;
  assign resolve_raw    = resolve_sim;
  assign flush_raw      = flush_sim;
  assign side_raw       = side_sim;
`endif

  // ---------------------------------------------------------------------------
  // SHADOW ROWS
  // ---------------------------------------------------------------------------
  // The environment keeps its own copy of each row, as the issue queue and
  // the load-store unit would see it, and checks the slice against it.
  reg  [         DEPTH-1:0] shadow_valid_reg;
  reg  [         DEPTH-1:0] shadow_issued_reg;
  reg  [  DEPTH*LIVE_W-1:0] shadow_mask_reg;
  reg  [DEPTH*NUM_TAGS-1:0] shadow_vector_reg;
  reg  [         DEPTH-1:0] shadow_own_reg;
  reg  [   DEPTH*TAG_W-1:0] shadow_tag_reg;
  reg  [         DEPTH-1:0] reported_reg;  // a report since the last select
  reg  [         DEPTH-1:0] checked_reg;  // a report taken and not dropped
  reg  [         DEPTH-1:0] passed_reg;  // a passing report among them
  reg  [         DEPTH-1:0] poisoned_reg;  // a held tag misspeculated since select
  reg  [  DEPTH*SIDE_W-1:0] shadow_side_reg;
  reg  [        WAIT_W-1:0] wait_reg                                               [0:DEPTH-1];

  // ---------------------------------------------------------------------------
  // LEGAL INPUTS
  // ---------------------------------------------------------------------------
  wire [         SLOTS-1:0] alloc_grant;
  wire [   SLOTS*TAG_W-1:0] alloc_tag;
  wire [           TAG_W:0] free_count;
  wire [      NUM_TAGS-1:0] verify_request;
  wire [      NUM_TAGS-1:0] misspeculate_request;
  wire [      NUM_TAGS-1:0] tag_clear;
  wire [      NUM_TAGS-1:0] tag_misspeculate;
  wire [      NUM_TAGS-1:0] owned;
  wire [         DEPTH-1:0] remove_rows;
  wire [         DEPTH-1:0] reissue_rows;
  wire [         DEPTH-1:0] select_inhibit_rows;
  wire [         DEPTH-1:0] pending_rows;

  wire                      flush_valid;
  wire                      kill_valid;
  wire [        LIVE_W-1:0] kill_mask;
  wire [        LIVE_W-1:0] resolve_mask;
  reg  [         SLOTS-1:0] insert_valid;
  reg  [   SLOTS*DEPTH-1:0] insert_rows;
  reg  [         SLOTS-1:0] alloc_request;
  reg  [SLOTS*NUM_TAGS-1:0] insert_vector;
  reg  [  SLOTS*LIVE_W-1:0] insert_mask;
  reg  [         DEPTH-1:0] free_left;
  reg  [         DEPTH-1:0] found;
  reg  [      NUM_TAGS-1:0] holdable;
  reg  [         DEPTH-1:0] row_kill;
  reg  [         DEPTH-1:0] select_rows;
  reg  [         DEPTH-1:0] report_rows;
  reg                       report_legal;
  wire                      report_valid;

  assign flush_valid  = flush_raw;
  assign kill_mask    = kill_mask_raw & (~kill_mask_raw + {{(LIVE_W - 1) {1'b0}}, 1'b1});
  assign kill_valid   = kill_raw && (kill_mask != {LIVE_W{1'b0}});
  assign resolve_mask = resolve_raw & ~(kill_mask & {LIVE_W{kill_valid}});

  // Inserts take free rows in slot order and none come in a kill or flush
  // cycle. A slot may hold an owned tag only when the owner is older, so its
  // branch mask covers the owner's.
  always @* begin
    free_left     = ~shadow_valid_reg;
    insert_rows   = {SLOTS * DEPTH{1'b0}};
    insert_valid  = {SLOTS{1'b0}};
    alloc_request = {SLOTS{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      found = free_left & (~free_left + {{(DEPTH - 1) {1'b0}}, 1'b1});
      insert_valid[slot] = insert_raw[slot] && (found != {DEPTH{1'b0}}) && !kill_valid &&
          !flush_valid;
      if (insert_valid[slot]) begin
        insert_rows[slot*DEPTH+:DEPTH] = found;
        free_left = free_left & ~found;
      end
      alloc_request[slot] = insert_valid[slot] && want_tag_raw[slot];
      insert_mask[slot*LIVE_W+:LIVE_W] = mask_raw[slot*LIVE_W+:LIVE_W];
      for (tag = 0; tag < NUM_TAGS; tag = tag + 1) begin
        holdable[tag] = owned[tag] && ((u_pool.owner_mask_reg[tag*MASK_W+:LIVE_W] &
            ~mask_raw[slot*LIVE_W+:LIVE_W]) == {LIVE_W{1'b0}});
      end
      insert_vector[slot*NUM_TAGS+:NUM_TAGS] = vector_raw[slot*NUM_TAGS+:NUM_TAGS] & holdable;
    end
  end

  // kills by branch mask, selects of waiting rows that are not inhibited
  always @* begin
    for (row = 0; row < DEPTH; row = row + 1) begin
      row_kill[row] = shadow_valid_reg[row] && (flush_valid ||
          (kill_valid && |(shadow_mask_reg[row*LIVE_W+:LIVE_W] & kill_mask)));
      select_rows[row] = select_raw[row] && shadow_valid_reg[row] && !shadow_issued_reg[row] &&
          !select_inhibit_rows[row] && !row_kill[row];
    end
  end

  // One report per execution, from a surviving issued row, or for a tag that
  // no row owns.
  always @* begin
    report_legal = 1'b1;
    for (row = 0; row < DEPTH; row = row + 1) begin
      report_rows[row] = shadow_valid_reg[row] && shadow_own_reg[row] &&
          (shadow_tag_reg[row*TAG_W+:TAG_W] == report_tag_raw);
      if (report_rows[row] && (!shadow_issued_reg[row] || reported_reg[row] || row_kill[row])) begin
        report_legal = 1'b0;
      end
    end
  end

  assign report_valid = report_raw && report_legal;

  // ---------------------------------------------------------------------------
  // UNITS
  // ---------------------------------------------------------------------------
  wire [MASK_W-1:0] kill_mask_full = {{(MASK_W - LIVE_W) {1'b0}}, kill_mask};
  wire [MASK_W-1:0] resolve_mask_full = {{(MASK_W - LIVE_W) {1'b0}}, resolve_mask};
  reg [SLOTS*MASK_W-1:0] alloc_br_mask;

  always @* begin
    alloc_br_mask = {SLOTS * MASK_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      alloc_br_mask[slot*MASK_W+:LIVE_W] = insert_mask[slot*LIVE_W+:LIVE_W];
    end
  end

  // destinations and checkpoints use two bits each
  wire [`OOE_NUM_PREGS-1:0] unavailable_pregs;
  wire [`OOE_NUM_CKPT-1:0] branch_verified;
  wire [`OOE_NUM_CKPT-1:0] branch_reissued;
  reg [SLOTS-1:0] insert_dst_valid;
  reg [SLOTS*`OOE_PREG_W-1:0] insert_dst_preg;
  reg [SLOTS-1:0] insert_branch;
  reg [SLOTS*`OOE_CKPT_W-1:0] insert_checkpoint;

  always @* begin
    insert_dst_preg   = {SLOTS * `OOE_PREG_W{1'b0}};
    insert_checkpoint = {SLOTS * `OOE_CKPT_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      insert_dst_valid[slot] = side_raw[slot*SIDE_W+SIDE_DST_VALID];
      insert_branch[slot] = side_raw[slot*SIDE_W+SIDE_BRANCH];
      insert_dst_preg[slot*`OOE_PREG_W+:SMALL_W] = side_raw[slot*SIDE_W+SIDE_DST_LSB+:SMALL_W];
      insert_checkpoint[slot*`OOE_CKPT_W+:SMALL_W] = side_raw[slot*SIDE_W+SIDE_CKPT_LSB+:SMALL_W];
    end
  end

  ooe_tag_pool #(
      .NUM_TAGS(NUM_TAGS)
  ) u_pool (
      .clk                 (clk),
      .rst_n               (rst_n),
      .alloc_request       (alloc_request),
      .alloc_br_mask       (alloc_br_mask),
      .alloc_grant         (alloc_grant),
      .alloc_tag           (alloc_tag),
      .free_count          (free_count),
      .verify_request      (verify_request),
      .misspeculate_request(misspeculate_request),
      .tag_clear           (tag_clear),
      .tag_misspeculate    (tag_misspeculate),
      .owned               (owned),
      .kill_valid          (kill_valid),
      .kill_mask           (kill_mask_full),
      .resolve_mask        (resolve_mask_full),
      .flush_valid         (flush_valid)
  );

  ooe_viq #(
      .DEPTH   (DEPTH),
      .NUM_TAGS(NUM_TAGS)
  ) u_viq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .insert_valid        (insert_valid),
      .insert_rows         (insert_rows),
      .insert_vector       (insert_vector),
      .insert_own_valid    (alloc_grant),
      .insert_own_tag      (alloc_tag),
      .insert_dst_valid    (insert_dst_valid),
      .insert_dst_preg     (insert_dst_preg),
      .insert_branch       (insert_branch),
      .insert_checkpoint   (insert_checkpoint),
      .select_rows         (select_rows),
      .row_kill            (row_kill),
      .tag_clear           (tag_clear),
      .tag_misspeculate    (tag_misspeculate),
      .report_valid        (report_valid),
      .report_pass         (pass_raw),
      .report_tag          (report_tag_raw),
      .remove_rows         (remove_rows),
      .reissue_rows        (reissue_rows),
      .select_inhibit_rows (select_inhibit_rows),
      .pending_rows        (pending_rows),
      .unavailable_pregs   (unavailable_pregs),
      .verify_request      (verify_request),
      .misspeculate_request(misspeculate_request),
      .branch_verified     (branch_verified),
      .branch_reissued     (branch_reissued)
  );

  // ---------------------------------------------------------------------------
  // SHADOW UPDATE
  // ---------------------------------------------------------------------------
  reg [DEPTH-1:0] held_missed;  // row holds a misspeculating tag
  reg [DEPTH-1:0] settled;  // issued, empty vector, no own tag
  reg [DEPTH-1:0] awaiting;  // checked, empty vector, own tag unresolved
  reg [DEPTH-1:0] report_taken;

  always @* begin
    for (row = 0; row < DEPTH; row = row + 1) begin
      held_missed[row] = |(shadow_vector_reg[row*NUM_TAGS+:NUM_TAGS] & tag_misspeculate);
      settled[row] = shadow_valid_reg[row] && shadow_issued_reg[row] && !shadow_own_reg[row] &&
          (shadow_vector_reg[row*NUM_TAGS+:NUM_TAGS] == {NUM_TAGS{1'b0}});
      awaiting[row] = shadow_valid_reg[row] && checked_reg[row] && shadow_own_reg[row] &&
          (shadow_vector_reg[row*NUM_TAGS+:NUM_TAGS] == {NUM_TAGS{1'b0}});
      report_taken[row] = report_valid && report_rows[row] && !held_missed[row];
    end
  end

  always @(posedge clk) begin
    for (row = 0; row < DEPTH; row = row + 1) begin
      if (!rst_n || row_kill[row] || remove_rows[row]) begin
        shadow_valid_reg[row] <= 1'b0;
        shadow_issued_reg[row] <= 1'b0;
        shadow_own_reg[row] <= 1'b0;
        reported_reg[row] <= 1'b0;
        checked_reg[row] <= 1'b0;
        passed_reg[row] <= 1'b0;
        poisoned_reg[row] <= 1'b0;
      end else if (insert_rows_any(row)) begin
        shadow_valid_reg[row] <= 1'b1;
        shadow_issued_reg[row] <= 1'b0;
        reported_reg[row] <= 1'b0;
        checked_reg[row] <= 1'b0;
        passed_reg[row] <= 1'b0;
        poisoned_reg[row] <= 1'b0;
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          if (insert_rows[slot*DEPTH+row]) begin
            shadow_own_reg[row] <= alloc_grant[slot];
            shadow_tag_reg[row*TAG_W+:TAG_W] <= alloc_tag[slot*TAG_W+:TAG_W];
            shadow_side_reg[row*SIDE_W+:SIDE_W] <= side_raw[slot*SIDE_W+:SIDE_W];
            shadow_mask_reg[row*LIVE_W+:LIVE_W] <= insert_mask[slot*LIVE_W+:LIVE_W] & ~resolve_mask;
            shadow_vector_reg[row*NUM_TAGS+:NUM_TAGS] <=
                insert_vector[slot*NUM_TAGS+:NUM_TAGS] & ~tag_clear;
          end
        end
      end else if (shadow_valid_reg[row]) begin
        if (select_rows[row]) begin
          shadow_issued_reg[row] <= 1'b1;
          reported_reg[row] <= 1'b0;
          poisoned_reg[row] <= 1'b0;
        end else if (reissue_rows[row]) begin
          shadow_issued_reg[row] <= 1'b0;
          checked_reg[row] <= 1'b0;
          passed_reg[row] <= 1'b0;
        end
        if (shadow_issued_reg[row] && held_missed[row]) begin
          poisoned_reg[row] <= 1'b1;
          checked_reg[row]  <= 1'b0;
          passed_reg[row]   <= 1'b0;
        end
        if (report_valid && report_rows[row]) begin
          reported_reg[row] <= 1'b1;
        end
        if (report_taken[row]) begin
          checked_reg[row] <= 1'b1;
          passed_reg[row]  <= pass_raw;
        end
        if (shadow_own_reg[row] && tag_clear[shadow_tag_reg[row*TAG_W+:TAG_W]]) begin
          shadow_own_reg[row] <= 1'b0;
        end
        shadow_mask_reg[row*LIVE_W+:LIVE_W] <= shadow_mask_reg[row*LIVE_W+:LIVE_W] & ~resolve_mask;
        shadow_vector_reg[row*NUM_TAGS+:NUM_TAGS] <=
            shadow_vector_reg[row*NUM_TAGS+:NUM_TAGS] & ~tag_clear;
      end
    end
  end

  function automatic insert_rows_any;
    input integer index;
    integer position;
    begin
      insert_rows_any = 1'b0;
      for (position = 0; position < SLOTS; position = position + 1) begin
        if (insert_rows[position*DEPTH+index]) begin
          insert_rows_any = 1'b1;
        end
      end
    end
  endfunction

  // cycles a checked row has waited for its own tag with an empty vector
  always @(posedge clk) begin
    for (row = 0; row < DEPTH; row = row + 1) begin
      if (!rst_n || !awaiting[row] || row_kill[row]) begin
        wait_reg[row] <= {WAIT_W{1'b0}};
      end else if (wait_reg[row] != {WAIT_W{1'b1}}) begin
        wait_reg[row] <= wait_reg[row] + {{(WAIT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  reg ok_shadow;
  reg ok_remove_once;
  reg ok_reissue_exact;
  reg ok_no_poison;
  reg ok_owners;
  reg ok_no_double_grant;
  reg ok_free_not_held;
  reg ok_requests;
  reg ok_remove_progress;
  reg ok_resolve_progress;
  reg ok_pool_state;
  reg ok_owner_masks;
  reg ok_verify_sound;
  reg ok_misspeculate_exact;
  reg ok_side_outputs;
  reg [`OOE_NUM_PREGS-1:0] expect_unavailable;
  reg [`OOE_NUM_CKPT-1:0] expect_verified;
  reg [`OOE_NUM_CKPT-1:0] expect_reissued;
  reg [NUM_TAGS-1:0] sound_verifies;
  reg [NUM_TAGS-1:0] failed_checks;
  reg [NUM_TAGS-1:0] live_owners;
  reg [NUM_TAGS-1:0] free_scan;
  reg [NUM_TAGS-1:0] lowest_free;
  reg [TAG_W:0] free_total;
  reg [NUM_TAGS-1:0] granted;

  always @* begin
    ok_shadow           = (u_viq.valid_reg == shadow_valid_reg) &&
        (u_viq.issued_reg == shadow_issued_reg) && (u_viq.own_valid_reg == shadow_own_reg);
    ok_remove_once      = (remove_rows & ~(shadow_valid_reg & shadow_issued_reg & ~row_kill)) ==
        {DEPTH{1'b0}} && (remove_rows & reissue_rows) == {DEPTH{1'b0}};
    ok_reissue_exact = 1'b1;
    ok_no_poison        = (remove_rows & poisoned_reg) == {DEPTH{1'b0}} &&
        (poisoned_reg & shadow_issued_reg) == {DEPTH{1'b0}};
    ok_owners = 1'b1;
    ok_free_not_held = (tag_clear & ~owned) == {NUM_TAGS{1'b0}};
    ok_remove_progress = (settled & ~row_kill & ~remove_rows) == {DEPTH{1'b0}};
    ok_resolve_progress = 1'b1;
    live_owners = {NUM_TAGS{1'b0}};
    for (row = 0; row < DEPTH; row = row + 1) begin
      if (shadow_valid_reg[row] &&
          (u_viq.vector_reg[row*NUM_TAGS+:NUM_TAGS] != shadow_vector_reg[row*NUM_TAGS+:NUM_TAGS] ||
           (shadow_own_reg[row] &&
            u_viq.own_tag_reg[row*TAG_W+:TAG_W] != shadow_tag_reg[row*TAG_W+:TAG_W]))) begin
        ok_shadow = 1'b0;
      end
      if (reissue_rows[row] != (shadow_valid_reg[row] && shadow_issued_reg[row] &&
                                 !row_kill[row] && held_missed[row])) begin
        ok_reissue_exact = 1'b0;
      end
      if (shadow_valid_reg[row] && shadow_own_reg[row]) begin
        if (live_owners[shadow_tag_reg[row*TAG_W+:TAG_W]]) begin
          ok_owners = 1'b0;
        end
        live_owners[shadow_tag_reg[row*TAG_W+:TAG_W]] = 1'b1;
      end
      if (shadow_valid_reg[row] &&
          (shadow_vector_reg[row*NUM_TAGS+:NUM_TAGS] & ~owned) != {NUM_TAGS{1'b0}}) begin
        ok_free_not_held = 1'b0;
      end
      if (wait_reg[row] >= WAIT_LIMIT) begin
        ok_resolve_progress = 1'b0;
      end
    end
    if (live_owners != owned) begin
      ok_owners = 1'b0;
    end

    // The registered picks and count follow the owned bits, and every owner
    // mask equals its row's mask. These are the lemmas that make the
    // ownership match inductive.
    ok_pool_state = (u_pool.clear_reg & ~owned) == {NUM_TAGS{1'b0}} &&
        (u_pool.misspeculate_reg & ~u_pool.clear_reg) == {NUM_TAGS{1'b0}};
    free_total = {(TAG_W + 1) {1'b0}};
    for (tag = 0; tag < NUM_TAGS; tag = tag + 1) begin
      free_total = free_total + {{TAG_W{1'b0}}, !owned[tag]};
    end
    if (free_total != free_count) begin
      ok_pool_state = 1'b0;
    end
    free_scan = ~owned;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      lowest_free = free_scan & (~free_scan + {{(NUM_TAGS - 1) {1'b0}}, 1'b1});
      free_scan   = free_scan & ~lowest_free;
      if (lowest_free != {NUM_TAGS{1'b0}} && !lowest_free[u_pool.pick_reg[slot*TAG_W+:TAG_W]]) begin
        ok_pool_state = 1'b0;
      end
    end
    ok_owner_masks = 1'b1;
    for (row = 0; row < DEPTH; row = row + 1) begin
      if (shadow_valid_reg[row] && shadow_own_reg[row] &&
          (u_pool.owner_mask_reg[shadow_tag_reg[row*TAG_W+:TAG_W]*MASK_W+:LIVE_W] !=
           shadow_mask_reg[row*LIVE_W+:LIVE_W])) begin
        ok_owner_masks = 1'b0;
      end
      if (u_viq.memo_reg[row] && shadow_valid_reg[row] &&
          !(shadow_issued_reg[row] && shadow_own_reg[row])) begin
        ok_owner_masks = 1'b0;
      end
    end

    granted            = {NUM_TAGS{1'b0}};
    ok_no_double_grant = 1'b1;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (alloc_grant[slot]) begin
        if (granted[alloc_tag[slot*TAG_W+:TAG_W]] || owned[alloc_tag[slot*TAG_W+:TAG_W]]) begin
          ok_no_double_grant = 1'b0;
        end
        granted[alloc_tag[slot*TAG_W+:TAG_W]] = 1'b1;
      end
    end

    // A tag verifies only from its owner's passing check in the current
    // issue, with the owner's vector empty after this cycle's clear and
    // nothing it holds misspeculating. A tag misspeculates exactly when its
    // owner's check fails.
    sound_verifies = {NUM_TAGS{1'b0}};
    failed_checks  = {NUM_TAGS{1'b0}};
    for (row = 0; row < DEPTH; row = row + 1) begin
      if (shadow_valid_reg[row] && shadow_issued_reg[row] && shadow_own_reg[row] &&
          !row_kill[row] && !held_missed[row] &&
          (passed_reg[row] || (report_taken[row] && pass_raw)) &&
          (shadow_vector_reg[row*NUM_TAGS+:NUM_TAGS] & ~tag_clear) == {NUM_TAGS{1'b0}}) begin
        sound_verifies[shadow_tag_reg[row*TAG_W+:TAG_W]] = 1'b1;
      end
      if (report_taken[row] && !pass_raw && !row_kill[row]) begin
        failed_checks[shadow_tag_reg[row*TAG_W+:TAG_W]] = 1'b1;
      end
    end
    ok_verify_sound = (verify_request & ~sound_verifies) == {NUM_TAGS{1'b0}};
    ok_misspeculate_exact = misspeculate_request == failed_checks;

    // Reissued rows and a failing check make their destinations
    // unavailable, and removed or reissued branches name their checkpoints.
    expect_unavailable = {`OOE_NUM_PREGS{1'b0}};
    expect_verified    = {`OOE_NUM_CKPT{1'b0}};
    expect_reissued    = {`OOE_NUM_CKPT{1'b0}};
    for (row = 0; row < DEPTH; row = row + 1) begin
      if (shadow_side_reg[row*SIDE_W+SIDE_DST_VALID] &&
          ((shadow_valid_reg[row] && shadow_issued_reg[row] && !row_kill[row] && held_missed[row]) ||
           (report_taken[row] && !pass_raw && !row_kill[row]))) begin
        expect_unavailable[shadow_side_reg[row*SIDE_W+SIDE_DST_LSB+:SMALL_W]] = 1'b1;
      end
      if (shadow_side_reg[row*SIDE_W+SIDE_BRANCH] && remove_rows[row]) begin
        expect_verified[shadow_side_reg[row*SIDE_W+SIDE_CKPT_LSB+:SMALL_W]] = 1'b1;
      end
      if (shadow_side_reg[row*SIDE_W+SIDE_BRANCH] && reissue_rows[row]) begin
        expect_reissued[shadow_side_reg[row*SIDE_W+SIDE_CKPT_LSB+:SMALL_W]] = 1'b1;
      end
    end
    ok_side_outputs = unavailable_pregs == expect_unavailable &&
        branch_verified == expect_verified && branch_reissued == expect_reissued;

    ok_requests = (verify_request & misspeculate_request) == {NUM_TAGS{1'b0}} &&
        ((verify_request | misspeculate_request) & ~(owned & ~tag_clear & ~u_pool.dropped)) ==
        {NUM_TAGS{1'b0}};
  end

`ifdef FORMAL
  always @(posedge clk) begin
    if (checking) begin
      assert (ok_shadow);
      assert (ok_remove_once);
      assert (ok_reissue_exact);
      assert (ok_no_poison);
      assert (ok_owners);
      assert (ok_no_double_grant);
      assert (ok_free_not_held);
      assert (ok_requests);
      assert (ok_remove_progress);
      assert (ok_resolve_progress);
      assert (ok_pool_state);
      assert (ok_owner_masks);
      assert (ok_verify_sound);
      assert (ok_misspeculate_exact);
      assert (ok_side_outputs);
    end
  end
`else
  a_shadow :
  assert property (@(posedge clk) disable iff (!checking) ok_shadow);
  a_remove_once :
  assert property (@(posedge clk) disable iff (!checking) ok_remove_once);
  a_reissue_exact :
  assert property (@(posedge clk) disable iff (!checking) ok_reissue_exact);
  a_no_poison :
  assert property (@(posedge clk) disable iff (!checking) ok_no_poison);
  a_owners :
  assert property (@(posedge clk) disable iff (!checking) ok_owners);
  a_no_double_grant :
  assert property (@(posedge clk) disable iff (!checking) ok_no_double_grant);
  a_free_not_held :
  assert property (@(posedge clk) disable iff (!checking) ok_free_not_held);
  a_requests :
  assert property (@(posedge clk) disable iff (!checking) ok_requests);
  a_remove_progress :
  assert property (@(posedge clk) disable iff (!checking) ok_remove_progress);
  a_resolve_progress :
  assert property (@(posedge clk) disable iff (!checking) ok_resolve_progress);
  a_pool_state :
  assert property (@(posedge clk) disable iff (!checking) ok_pool_state);
  a_owner_masks :
  assert property (@(posedge clk) disable iff (!checking) ok_owner_masks);
  a_verify_sound :
  assert property (@(posedge clk) disable iff (!checking) ok_verify_sound);
  a_misspeculate_exact :
  assert property (@(posedge clk) disable iff (!checking) ok_misspeculate_exact);
  a_side_outputs :
  assert property (@(posedge clk) disable iff (!checking) ok_side_outputs);

  // event counts, so that a passing run shows what it exercised
  integer removes = 0;
  integer reissues = 0;
  integer verifies = 0;
  integer misspeculates = 0;
  integer memorized = 0;
  integer grants = 0;
  integer kills = 0;

  always @(posedge clk) begin
    if (checking) begin
      removes       <= removes + $countones(remove_rows);
      reissues      <= reissues + $countones(reissue_rows);
      verifies      <= verifies + $countones(verify_request);
      misspeculates <= misspeculates + $countones(misspeculate_request);
      memorized     <= memorized + $countones(u_viq.memo_set);
      grants        <= grants + $countones(alloc_grant);
      kills         <= kills + $countones(row_kill);
    end
  end

  final begin
    $display(
        "events: %0d removes, %0d reissues, %0d verifies, %0d misspeculates, %0d memorized, %0d grants, %0d killed rows",
        removes, reissues, verifies, misspeculates, memorized, grants, kills);
  end
`endif

endmodule
