// Register alias table, retirement table and branch checkpoint allocation.
`include "ooe_defs.vh"

module ooe_rename #(
    parameter HEAD_W = 8
) (
    input wire clk,
    input wire rst_n,

    // GROUP, rename stage
    input wire [`OOE_WIDTH*`OOE_AREG_W-1:0] src1_areg,
    input wire [`OOE_WIDTH*`OOE_AREG_W-1:0] src2_areg,
    input wire [`OOE_WIDTH*`OOE_AREG_W-1:0] dst_areg,
    input wire [            `OOE_WIDTH-1:0] dst_alloc,
    input wire [            `OOE_WIDTH-1:0] take,
    input wire                              ckpt_take,

    // MAPPINGS, rename stage
    output reg [`OOE_WIDTH*`OOE_PREG_W-1:0] src1_preg,
    output reg [`OOE_WIDTH*`OOE_PREG_W-1:0] src2_preg,
    output reg [`OOE_WIDTH*`OOE_PREG_W-1:0] dst_preg,
    output reg [`OOE_WIDTH*`OOE_PREG_W-1:0] stale_preg,

    // CHECKPOINT ALLOCATION
    output wire                     ckpt_available,
    output reg  [  `OOE_CKPT_W-1:0] ckpt_id,
    output wire [`OOE_BRMASK_W-1:0] branch_mask,

    // FREE LIST
    input  wire [`OOE_WIDTH*`OOE_PREG_W-1:0] pop_preg,
    input  wire [                HEAD_W-1:0] head_after_pop,
    output wire                              restore_valid,
    output wire [                HEAD_W-1:0] restore_head,

    // RECOVERY
    input wire                     flush_valid,
    input wire                     kill_valid,
    input wire [`OOE_BRMASK_W-1:0] kill_mask,
    input wire [  `OOE_CKPT_W-1:0] kill_ckpt,
    input wire [`OOE_BRMASK_W-1:0] resolve_mask,

    // COMMIT
    input wire [            `OOE_WIDTH-1:0] commit_valid,
    input wire [`OOE_WIDTH*`OOE_AREG_W-1:0] commit_rd,
    input wire [            `OOE_WIDTH-1:0] commit_dst_valid,
    input wire [`OOE_WIDTH*`OOE_PREG_W-1:0] commit_dst_preg
);

  localparam NUM_AREGS = 1 << `OOE_AREG_W;
  localparam MAP_W = (NUM_AREGS - 1) * `OOE_PREG_W;

  // STATE
  reg  [  `OOE_PREG_W-1:0] rat_reg          [    1:NUM_AREGS-1];
  reg  [  `OOE_PREG_W-1:0] rrat_reg         [    1:NUM_AREGS-1];
  reg  [  `OOE_PREG_W-1:0] rat_next         [    1:NUM_AREGS-1];
  reg  [  `OOE_PREG_W-1:0] rat_renamed      [    1:NUM_AREGS-1];
  reg  [  `OOE_PREG_W-1:0] rrat_next        [    1:NUM_AREGS-1];
  reg  [`OOE_NUM_CKPT-1:0] ckpt_valid_reg;
  reg  [`OOE_NUM_CKPT-1:0] ckpt_valid_next;
  reg  [`OOE_BRMASK_W-1:0] ckpt_older_reg   [0:`OOE_NUM_CKPT-1];
  reg  [`OOE_BRMASK_W-1:0] ckpt_older_next  [0:`OOE_NUM_CKPT-1];
  reg  [    NUM_AREGS-1:1] rat_write;
  reg  [    NUM_AREGS-1:1] rrat_write;
  reg  [`OOE_NUM_CKPT-1:0] ckpt_older_write;

  reg  [        MAP_W-1:0] renamed_map;
  wire [        MAP_W-1:0] restore_map;
  reg  [`OOE_NUM_CKPT-1:0] kill_free;
  reg  [              2:0] alloc_before;
  reg  [  `OOE_PREG_W-1:0] lookup;
  reg  [  `OOE_AREG_W-1:0] areg;

  // DESTINATIONS FROM THE POP WINDOW
  always @* begin : dst_logic
    integer slot;
    integer older;
    alloc_before = 3'd0;
    dst_preg     = {`OOE_WIDTH * `OOE_PREG_W{1'b0}};
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      for (older = 0; older < `OOE_WIDTH; older = older + 1) begin
        if (alloc_before == older[2:0]) begin
          dst_preg[slot*`OOE_PREG_W+:`OOE_PREG_W] = pop_preg[older*`OOE_PREG_W+:`OOE_PREG_W];
        end
      end
      alloc_before = alloc_before + {2'b00, dst_alloc[slot]};
    end
  end

  // SOURCE AND STALE LOOKUP WITH IN-GROUP FORWARDING
  always @* begin : lookup_logic
    integer slot;
    integer older;
    integer arch;
    integer operand;
    src1_preg  = {`OOE_WIDTH * `OOE_PREG_W{1'b0}};
    src2_preg  = {`OOE_WIDTH * `OOE_PREG_W{1'b0}};
    stale_preg = {`OOE_WIDTH * `OOE_PREG_W{1'b0}};
    lookup     = {`OOE_PREG_W{1'b0}};
    areg       = {`OOE_AREG_W{1'b0}};
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      for (operand = 0; operand < 3; operand = operand + 1) begin
        case (operand)
          0: areg = src1_areg[slot*`OOE_AREG_W+:`OOE_AREG_W];
          1: areg = src2_areg[slot*`OOE_AREG_W+:`OOE_AREG_W];
          default: areg = dst_areg[slot*`OOE_AREG_W+:`OOE_AREG_W];
        endcase
        lookup = {`OOE_PREG_W{1'b0}};
        for (arch = 1; arch < NUM_AREGS; arch = arch + 1) begin
          if (areg == arch[`OOE_AREG_W-1:0]) begin
            lookup = rat_reg[arch];
          end
        end
        for (older = 0; older < slot; older = older + 1) begin
          if (dst_alloc[older] && (dst_areg[older*`OOE_AREG_W+:`OOE_AREG_W] == areg)) begin
            lookup = dst_preg[older*`OOE_PREG_W+:`OOE_PREG_W];
          end
        end
        case (operand)
          0: src1_preg[slot*`OOE_PREG_W+:`OOE_PREG_W] = lookup;
          1: src2_preg[slot*`OOE_PREG_W+:`OOE_PREG_W] = lookup;
          default: stale_preg[slot*`OOE_PREG_W+:`OOE_PREG_W] = lookup;
        endcase
      end
    end
  end

  // RAT AFTER THIS GROUP
  always @* begin : rat_renamed_logic
    integer slot;
    integer arch;
    for (arch = 1; arch < NUM_AREGS; arch = arch + 1) begin
      rat_renamed[arch] = rat_reg[arch];
      rat_write[arch]   = flush_valid || kill_valid;
      for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
        if (take[slot] && dst_alloc[slot] &&
            (dst_areg[slot*`OOE_AREG_W+:`OOE_AREG_W] == arch[`OOE_AREG_W-1:0])) begin
          rat_renamed[arch] = dst_preg[slot*`OOE_PREG_W+:`OOE_PREG_W];
          rat_write[arch]   = 1'b1;
        end
      end
      renamed_map[(arch-1)*`OOE_PREG_W+:`OOE_PREG_W] = rat_renamed[arch];
    end
  end

  // RETIREMENT RAT
  always @* begin : rrat_logic
    integer slot;
    integer arch;
    for (arch = 1; arch < NUM_AREGS; arch = arch + 1) begin
      rrat_next[arch]  = rrat_reg[arch];
      rrat_write[arch] = 1'b0;
      for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
        if (commit_valid[slot] && commit_dst_valid[slot] &&
            (commit_rd[slot*`OOE_AREG_W+:`OOE_AREG_W] == arch[`OOE_AREG_W-1:0])) begin
          rrat_next[arch]  = commit_dst_preg[slot*`OOE_PREG_W+:`OOE_PREG_W];
          rrat_write[arch] = 1'b1;
        end
      end
    end
  end

  // RAT NEXT STATE, flush over kill over rename
  always @* begin : rat_next_logic
    integer arch;
    for (arch = 1; arch < NUM_AREGS; arch = arch + 1) begin
      if (flush_valid) begin
        rat_next[arch] = rrat_next[arch];
      end else if (kill_valid) begin
        rat_next[arch] = restore_map[(arch-1)*`OOE_PREG_W+:`OOE_PREG_W];
      end else begin
        rat_next[arch] = rat_renamed[arch];
      end
    end
  end

  // The RAT enable carries take, which comes late from the resource check.
  // Mapped as a flop and a mux, the enable mux follows the next-value muxes.
  always @(posedge clk) begin : rat_update
    integer arch;
    for (arch = 1; arch < NUM_AREGS; arch = arch + 1) begin
      if (!rst_n) begin
        rat_reg[arch]  <= arch[`OOE_PREG_W-1:0];
        rrat_reg[arch] <= arch[`OOE_PREG_W-1:0];
      end else begin
        if (rat_write[arch]) begin
          rat_reg[arch] <= rat_next[arch];
        end
        if (rrat_write[arch]) begin
          rrat_reg[arch] <= rrat_next[arch];
        end
      end
    end
  end

  // CHECKPOINT ALLOCATION
  assign ckpt_available = ~&ckpt_valid_reg;
  assign branch_mask    = ckpt_valid_reg & ~resolve_mask;

  always @* begin : ckpt_id_logic
    integer ckpt;
    ckpt_id = {`OOE_CKPT_W{1'b0}};
    for (ckpt = `OOE_NUM_CKPT - 1; ckpt >= 0; ckpt = ckpt - 1) begin
      if (!ckpt_valid_reg[ckpt]) begin
        ckpt_id = ckpt[`OOE_CKPT_W-1:0];
      end
    end
  end

  // A kill frees the branch's own checkpoint and every checkpoint taken after it.
  always @* begin : kill_free_logic
    integer ckpt;
    for (ckpt = 0; ckpt < `OOE_NUM_CKPT; ckpt = ckpt + 1) begin
      kill_free[ckpt] = kill_valid && (kill_mask[ckpt] || (|(ckpt_older_reg[ckpt] & kill_mask)));
    end
  end

  always @* begin : ckpt_valid_logic
    integer ckpt;
    if (flush_valid) begin
      ckpt_valid_next = {`OOE_NUM_CKPT{1'b0}};
    end else begin
      ckpt_valid_next = ckpt_valid_reg & ~resolve_mask & ~kill_free;
      if (ckpt_take) begin
        ckpt_valid_next[ckpt_id] = 1'b1;
      end
    end
    for (ckpt = 0; ckpt < `OOE_NUM_CKPT; ckpt = ckpt + 1) begin
      if (ckpt_take && (ckpt_id == ckpt[`OOE_CKPT_W-1:0])) begin
        ckpt_older_next[ckpt]  = branch_mask;
        ckpt_older_write[ckpt] = 1'b1;
      end else begin
        ckpt_older_next[ckpt]  = ckpt_older_reg[ckpt] & ~resolve_mask;
        ckpt_older_write[ckpt] = |resolve_mask;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ckpt_valid_reg <= {`OOE_NUM_CKPT{1'b0}};
    end else begin
      ckpt_valid_reg <= ckpt_valid_next;
    end
  end

  always @(posedge clk) begin : ckpt_older_update
    integer ckpt;
    for (ckpt = 0; ckpt < `OOE_NUM_CKPT; ckpt = ckpt + 1) begin
      if (!rst_n) begin
        ckpt_older_reg[ckpt] <= {`OOE_BRMASK_W{1'b0}};
      end else if (ckpt_older_write[ckpt]) begin
        ckpt_older_reg[ckpt] <= ckpt_older_next[ckpt];
      end
    end
  end

  // CHECKPOINT ARRAY
  ooe_rename_checkpoint #(
      .MAP_W (MAP_W),
      .HEAD_W(HEAD_W)
  ) u_checkpoint (
      .clk        (clk),
      .write_valid(ckpt_take),
      .write_id   (ckpt_id),
      .write_map  (renamed_map),
      .write_head (head_after_pop),
      .read_id    (kill_ckpt),
      .read_map   (restore_map),
      .read_head  (restore_head)
  );

  assign restore_valid = kill_valid && !flush_valid;

endmodule
