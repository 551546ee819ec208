// Formal wrapper of the issue queue and its release pipeline.
`include "ooe_defs.vh"

module ooe_issue_queue_formal #(
    parameter DEPTH   = 4,
    parameter REISSUE = 1  // 0 ties reissue_rows low, as this build does
) (
    input wire clk,
    input wire [`OOE_WIDTH-1:0] insert_in,
    input wire [`OOE_WIDTH*`OOE_MOP_W-1:0] mop_in,
    input wire [`OOE_WIDTH*`OOE_BRMASK_W-1:0] insert_mask_in,
    input wire [`OOE_WIDTH-1:0] port_in,
    input wire [`OOE_NUM_PREGS-1:0] ready_in,
    input wire [`OOE_ROB_IDX_W-1:0] rob_head_in,
    input wire head_enable_in,
    input wire [1:0] inhibit_in,
    input wire [5:0] cap_in,
    input wire [DEPTH-1:0] tags_in,
    input wire [DEPTH-1:0] reissue_in,
    input wire flush_in,
    input wire kill_in,
    input wire [`OOE_BRMASK_W-1:0] kill_mask_in,
    input wire [`OOE_BRMASK_W-1:0] resolve_in
);

  localparam NUM_PORTS = 2;
  localparam SLOTS = `OOE_WIDTH;
  localparam MOP_W = `OOE_MOP_W;
  localparam MASK_W = `OOE_BRMASK_W;
  localparam PREGS = `OOE_NUM_PREGS;
  localparam WAIT_W = 4;

  integer row;
  integer col;
  integer mid;
  integer slot;

  // ---------------------------------------------------------------------------
  // RESET AND FREE INPUTS
  // ---------------------------------------------------------------------------
  wire                          rst_n;
  wire                          checking;

  wire [             SLOTS-1:0] insert_raw;
  wire [       SLOTS*MOP_W-1:0] mop_raw;
  wire [      SLOTS*MASK_W-1:0] insert_mask_raw;
  wire [             SLOTS-1:0] port_raw;
  wire [             PREGS-1:0] preg_ready;
  wire [`OOE_ROB_IDX_W-1:0]     rob_head;
  wire                          head_exec_enable;
  wire [         NUM_PORTS-1:0] select_inhibit;
  wire [                   5:0] cap_raw;
  wire [             DEPTH-1:0] tags_raw;
  wire [             DEPTH-1:0] reissue_raw;
  wire                          flush_valid;
  wire                          kill_raw;
  wire [            MASK_W-1:0] kill_mask_raw;
  wire [            MASK_W-1:0] resolve_raw;

`ifdef FORMAL
  reg [1:0] cycle_reg = 2'd0;

  always @(posedge clk) begin
    if (cycle_reg != 2'd3) begin
      cycle_reg <= cycle_reg + 2'd1;
    end
  end

  assign rst_n    = cycle_reg != 2'd0;
  assign checking = cycle_reg != 2'd0;

  assign insert_raw       = insert_in;
  assign mop_raw          = mop_in;
  assign insert_mask_raw  = insert_mask_in;
  assign port_raw         = port_in;
  assign preg_ready       = ready_in;
  assign rob_head         = rob_head_in;
  assign head_exec_enable = head_enable_in;
  assign select_inhibit   = inhibit_in;
  assign cap_raw          = cap_in;
  assign tags_raw         = tags_in;
  assign reissue_raw      = reissue_in;
  assign flush_valid      = flush_in;
  assign kill_raw         = kill_in;
  assign kill_mask_raw    = kill_mask_in;
  assign resolve_raw      = resolve_in;
`else
  // random stimulus for the simulation run
  reg [                 3:0] cycle_reg = 4'd0;
  reg [           SLOTS-1:0] insert_sim;
  reg [     SLOTS*MOP_W-1:0] mop_sim;
  reg [    SLOTS*MASK_W-1:0] insert_mask_sim;
  reg [           SLOTS-1:0] port_sim;
  reg [           PREGS-1:0] ready_sim;
  reg [`OOE_ROB_IDX_W-1:0]   rob_head_sim;
  reg                        head_enable_sim;
  reg [       NUM_PORTS-1:0] inhibit_sim;
  reg [                 5:0] cap_sim;
  reg [           DEPTH-1:0] tags_sim;
  reg [           DEPTH-1:0] reissue_sim;
  reg                        flush_sim;
  reg                        kill_sim;
  reg [          MASK_W-1:0] kill_mask_sim;
  reg [          MASK_W-1:0] resolve_sim;

  always @(posedge clk) begin
    if (cycle_reg != 4'd15) begin
      cycle_reg <= cycle_reg + 4'd1;
    end
  end

  assign rst_n    = cycle_reg > 4'd2;
  assign checking = cycle_reg > 4'd3;

  always @(negedge clk) begin
    insert_sim = SLOTS'($urandom);
    for (slot = 0; slot < SLOTS * MOP_W; slot = slot + 32) begin
      mop_sim = {mop_sim[SLOTS*MOP_W-33:0], 32'($urandom)};
    end
    // narrow sources so that wakeups matter
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      mop_sim[slot*MOP_W+`OOE_MOP_SRC1_LSB+:`OOE_PREG_W] = `OOE_PREG_W'($urandom % 8);
      mop_sim[slot*MOP_W+`OOE_MOP_SRC2_LSB+:`OOE_PREG_W] = `OOE_PREG_W'($urandom % 8);
      mop_sim[slot*MOP_W+`OOE_MOP_HEAD_ONLY] = ($urandom % 8) == 0;
    end
    insert_mask_sim = MASK_W'($urandom) & MASK_W'($urandom);
    port_sim        = SLOTS'($urandom);
    for (slot = 0; slot < PREGS; slot = slot + 32) begin
      ready_sim = {ready_sim[PREGS-33:0], 32'($urandom) | 32'($urandom)};
    end
    rob_head_sim    = `OOE_ROB_IDX_W'($urandom % 4);
    head_enable_sim = $urandom % 2 == 0;
    inhibit_sim     = NUM_PORTS'($urandom % 8 == 0 ? $urandom : 0);
    cap_sim         = 6'($urandom % (DEPTH + 2));
    tags_sim        = DEPTH'($urandom);
    reissue_sim     = DEPTH'($urandom % 4 == 0 ? $urandom : 0);
    flush_sim       = $urandom % 64 == 0;
    kill_sim        = $urandom % 16 == 0;
    kill_mask_sim   = MASK_W'($urandom);
    resolve_sim     = MASK_W'($urandom % 4 == 0 ? $urandom : 0);
  end

  assign insert_raw       = insert_sim;
  assign mop_raw          = mop_sim;
  assign insert_mask_raw  = insert_mask_sim;
  assign port_raw         = port_sim;
  assign preg_ready       = ready_sim;
  assign rob_head         = rob_head_sim;
  assign head_exec_enable = head_enable_sim;
  assign select_inhibit   = inhibit_sim;
  assign cap_raw          = cap_sim;
  assign tags_raw         = tags_sim;
  assign reissue_raw      = reissue_sim;
  assign flush_valid      = flush_sim;
  assign kill_raw         = kill_sim;
  assign kill_mask_raw    = kill_mask_sim;
  assign resolve_raw      = resolve_sim;
`endif

  // ---------------------------------------------------------------------------
  // LEGAL INPUTS
  // ---------------------------------------------------------------------------
  wire [                5:0] free_count;
  wire [          DEPTH-1:0] select_rows;
  wire [          DEPTH-1:0] remove_rows;
  wire [      NUM_PORTS-1:0] select_valid;
  wire [NUM_PORTS*`OOE_PREG_W-1:0] select_dst_preg;
  wire [      NUM_PORTS-1:0] issue_valid;
  wire [NUM_PORTS*MOP_W-1:0] issue_mop;
  wire [NUM_PORTS*MASK_W-1:0] issue_br_mask;

  reg  [          SLOTS-1:0] insert_valid;
  reg  [SLOTS*`OOE_IQ_PORT_W-1:0] insert_port;
  reg  [                5:0] insert_total;
  reg  [                5:0] cap_reg;
  reg  [          DEPTH-1:0] tags_reg;
  reg  [          DEPTH-1:0] row_pending_tags;
  reg  [          DEPTH-1:0] reissue_rows;
  wire [         MASK_W-1:0] kill_mask;
  wire                       kill_valid;
  wire [         MASK_W-1:0] resolve_mask;

  // inserts fit the free rows, each bound to one of the two ports
  always @* begin
    insert_total = 6'd0;
    insert_port  = {SLOTS * `OOE_IQ_PORT_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      insert_valid[slot] = insert_raw[slot] && (insert_total < free_count);
      insert_total = insert_total + {5'd0, insert_valid[slot]};
      insert_port[slot*`OOE_IQ_PORT_W] = port_raw[slot];
    end
  end

  // one-hot kill, and no checkpoint both killed and resolved
  assign kill_mask    = kill_mask_raw & (~kill_mask_raw + {{(MASK_W - 1) {1'b0}}, 1'b1});
  assign kill_valid   = kill_raw && (kill_mask != {MASK_W{1'b0}});
  assign resolve_mask = resolve_raw & ~(kill_mask & {MASK_W{kill_valid}});

  // The cap is a configuration value, so it is held from reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      cap_reg <= cap_raw;
    end
  end

  // A row's pending tags may clear at any time but are never added once it is
  // issued, because its tag vector is fixed at select.
  always @* begin
    for (row = 0; row < DEPTH; row = row + 1) begin
      row_pending_tags[row] = tags_raw[row] &&
          (!(u_queue.valid_reg[row] && u_queue.issued_reg[row]) || tags_reg[row]);
    end
  end

  always @(posedge clk) begin
    tags_reg <= row_pending_tags;
  end

  // reissue only of issued rows, never in the cycle of their removal
  always @* begin
    for (row = 0; row < DEPTH; row = row + 1) begin
      reissue_rows[row] = (REISSUE != 0) && reissue_raw[row] && u_queue.valid_reg[row] &&
          u_queue.issued_reg[row] && !remove_rows[row];
    end
  end

  // ---------------------------------------------------------------------------
  // UNITS
  // ---------------------------------------------------------------------------
  ooe_issue_queue #(
      .DEPTH    (DEPTH),
      .NUM_PORTS(NUM_PORTS)
  ) u_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .insert_valid    (insert_valid),
      .insert_mop      (mop_raw),
      .insert_br_mask  (insert_mask_raw),
      .insert_port     (insert_port),
      .insert_own_valid('0),
      .insert_own_tag  ('0),
      .free_count      (free_count),
      .insert_accept   (),
      .insert_row_select(),
      .preg_ready      (preg_ready),
      .rob_head        (rob_head),
      .head_exec_enable(head_exec_enable),
      .select_inhibit  (select_inhibit),
      .reserve_cap     (cap_reg),
      .row_pending_tags(row_pending_tags),
      .select_inhibit_rows('0),
      .row_vector      ('0),
      .select_valid    (select_valid),
      .select_dst_preg (select_dst_preg),
      .select_own_valid(),
      .select_rows     (select_rows),
      .issue_valid     (issue_valid),
      .issue_mop       (issue_mop),
      .issue_br_mask   (issue_br_mask),
      .issue_own_valid (),
      .issue_own_tag   (),
      .issue_vector    (),
      .remove_rows     (remove_rows),
      .reissue_rows    (reissue_rows),
      .row_kill        (),
      .tag_clear       ('0),
      .tag_misspeculate('0),
      .retire_rob      ('0),
      .retire_busy     (),
      .flush_valid     (flush_valid),
      .kill_valid      (kill_valid),
      .kill_mask       (kill_mask),
      .resolve_mask    (resolve_mask)
  );

  ooe_issue_release #(
      .DEPTH(DEPTH)
  ) u_release (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_valid(flush_valid),
      .select_rows(select_rows),
      .remove_rows(remove_rows)
  );

  // ---------------------------------------------------------------------------
  // SHADOW STATE
  // ---------------------------------------------------------------------------
  wire [DEPTH-1:0] valid_reg = u_queue.valid_reg;
  wire [DEPTH-1:0] valid_next = u_queue.valid_next;
  wire [DEPTH-1:0] issued_reg = u_queue.issued_reg;
  wire [DEPTH-1:0] row_killed = u_queue.row_killed;
  wire [DEPTH-1:0] row_request = u_queue.u_matrix.row_request;
  wire [DEPTH*DEPTH-1:0] older_reg = u_queue.u_matrix.older_reg;
  wire [DEPTH*NUM_PORTS-1:0] bound_reg = u_queue.u_matrix.bound_reg;
  wire [DEPTH*NUM_PORTS-1:0] grant_rows = u_queue.grant_rows;

  wire [DEPTH-1:0] inserted = valid_next & ~valid_reg;
  wire [DEPTH-1:0] reissued = reissue_rows & issued_reg & valid_reg;
  wire [DEPTH-1:0] retired_rows = valid_reg & ~valid_next & ~row_killed & {DEPTH{!flush_valid}};

  reg  [DEPTH-1:0] selected_reg;  // selected since insert or reissue
  reg  [      1:0] since_select_reg [0:DEPTH-1];
  reg  [ WAIT_W-1:0] wait_reg      [0:DEPTH-1];
  reg  [DEPTH-1:0] eligible;

  always @(posedge clk) begin
    if (!rst_n) begin
      selected_reg <= {DEPTH{1'b0}};
    end else begin
      selected_reg <= (selected_reg | select_rows) & valid_next & ~reissued & ~inserted;
    end
  end

  // cycles since the last select of a row still issued
  always @(posedge clk) begin
    for (row = 0; row < DEPTH; row = row + 1) begin
      if (!rst_n || select_rows[row]) begin
        since_select_reg[row] <= 2'd0;
      end else if (since_select_reg[row] != 2'd3) begin
        since_select_reg[row] <= since_select_reg[row] + 2'd1;
      end
    end
  end

  // cycles a requesting row has waited on a free port
  always @* begin
    for (row = 0; row < DEPTH; row = row + 1) begin
      eligible[row] = row_request[row] &&
          ((bound_reg[row*NUM_PORTS+0] && !select_inhibit[0]) ||
           (bound_reg[row*NUM_PORTS+1] && !select_inhibit[1]));
    end
  end

  always @(posedge clk) begin
    for (row = 0; row < DEPTH; row = row + 1) begin
      if (!rst_n || !eligible[row] || select_rows[row]) begin
        wait_reg[row] <= {WAIT_W{1'b0}};
      end else if (wait_reg[row] != {WAIT_W{1'b1}}) begin
        wait_reg[row] <= wait_reg[row] + {{(WAIT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  reg ok_no_double_select;
  reg ok_release;
  reg ok_removed_selected;
  reg ok_reissue_kept;
  reg ok_age_order;
  reg ok_reserve_cap;
  reg ok_oldest_first;
  reg ok_progress;
  reg [6:0] pending_rows;

  always @* begin
    ok_no_double_select = (select_rows & selected_reg) == {DEPTH{1'b0}};
    ok_removed_selected = (retired_rows & ~selected_reg) == {DEPTH{1'b0}};
    ok_reissue_kept     = (reissued & ~valid_next & ~row_killed & {DEPTH{!flush_valid}}) ==
        {DEPTH{1'b0}};
    ok_release          = 1'b1;
    ok_progress         = 1'b1;
    ok_age_order        = 1'b1;
    ok_oldest_first     = 1'b1;
    pending_rows        = 7'd0;
    for (row = 0; row < DEPTH; row = row + 1) begin
      if (valid_reg[row] && issued_reg[row] && since_select_reg[row] == 2'd3) begin
        ok_release = 1'b0;
      end
      if (wait_reg[row] >= DEPTH[WAIT_W-1:0]) begin
        ok_progress = 1'b0;
      end
      pending_rows = pending_rows + {6'd0, valid_reg[row] & issued_reg[row] & row_pending_tags[row]};

      // irreflexive, antisymmetric and transitive over valid rows
      if (valid_reg[row] && older_reg[row*DEPTH+row]) begin
        ok_age_order = 1'b0;
      end
      for (col = 0; col < DEPTH; col = col + 1) begin
        if (row != col && valid_reg[row] && valid_reg[col] &&
            (older_reg[row*DEPTH+col] == older_reg[col*DEPTH+row])) begin
          ok_age_order = 1'b0;
        end
        for (mid = 0; mid < DEPTH; mid = mid + 1) begin
          if (valid_reg[row] && valid_reg[col] && valid_reg[mid] &&
              older_reg[row*DEPTH+mid] && older_reg[mid*DEPTH+col] &&
              !older_reg[row*DEPTH+col]) begin
            ok_age_order = 1'b0;
          end
        end
      end

      // a requester on a free port with no older requester there is granted
      for (col = 0; col < NUM_PORTS; col = col + 1) begin
        if (row_request[row] && bound_reg[row*NUM_PORTS+col] && !select_inhibit[col] &&
            !(|(row_request & older_reg[row*DEPTH+:DEPTH] &
                bound_bits(bound_reg, col))) && !grant_rows[col*DEPTH+row]) begin
          ok_oldest_first = 1'b0;
        end
      end
    end
    ok_reserve_cap = pending_rows <= {1'b0, cap_reg};
  end

  function automatic [DEPTH-1:0] bound_bits;
    input [DEPTH*NUM_PORTS-1:0] bound;
    input integer port;
    integer index;
    begin
      for (index = 0; index < DEPTH; index = index + 1) begin
        bound_bits[index] = bound[index*NUM_PORTS+port];
      end
    end
  endfunction

`ifdef FORMAL
  always @(posedge clk) begin
    if (checking) begin
      assert (ok_no_double_select);
      assert (ok_release);
      assert (ok_removed_selected);
      assert (ok_reissue_kept);
      assert (ok_age_order);
      assert (ok_reserve_cap);
      assert (ok_oldest_first);
      if (REISSUE == 0) begin
        assert (ok_progress);
      end
    end
  end
`else
  a_no_double_select :
  assert property (@(posedge clk) disable iff (!checking) ok_no_double_select);
  a_release :
  assert property (@(posedge clk) disable iff (!checking) ok_release);
  a_removed_selected :
  assert property (@(posedge clk) disable iff (!checking) ok_removed_selected);
  a_reissue_kept :
  assert property (@(posedge clk) disable iff (!checking) ok_reissue_kept);
  a_age_order :
  assert property (@(posedge clk) disable iff (!checking) ok_age_order);
  a_reserve_cap :
  assert property (@(posedge clk) disable iff (!checking) ok_reserve_cap);
  a_oldest_first :
  assert property (@(posedge clk) disable iff (!checking) ok_oldest_first);
  a_progress :
  assert property (@(posedge clk) disable iff (!checking || REISSUE != 0) ok_progress);
`endif

endmodule
