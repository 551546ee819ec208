// Circular free list of physical registers with speculative and commit heads.
`include "ooe_defs.vh"

module ooe_free_list #(
    parameter INDEX_W = 7  // log2 of the list depth
) (
    input wire clk,
    input wire rst_n,

    // POP, rename stage
    input  wire [                       2:0] pop_count,
    output wire [`OOE_WIDTH*`OOE_PREG_W-1:0] pop_preg,
    output wire [                 INDEX_W:0] free_count,
    output wire [                 INDEX_W:0] head_after_pop,

    // PUSH AND COMMIT HEAD, commit
    input wire [            `OOE_WIDTH-1:0] push_valid,
    input wire [`OOE_WIDTH*`OOE_PREG_W-1:0] push_preg,

    // RECOVERY
    input wire             flush_valid,
    input wire             restore_valid,
    input wire [INDEX_W:0] restore_head
);

  localparam DEPTH = 1 << INDEX_W;
  localparam PTR_W = INDEX_W + 1;  // index and wrap bit
  localparam FIRST_FREE = `OOE_NUM_PREGS - `OOE_NUM_FREE_PREGS;

  // STATE
  reg  [      PTR_W-1:0] head_reg;
  reg  [      PTR_W-1:0] commit_head_reg;
  reg  [      PTR_W-1:0] tail_reg;
  reg  [`OOE_PREG_W-1:0] list_reg         [     0:DEPTH-1];

  reg  [      PTR_W-1:0] head_next;
  wire [      PTR_W-1:0] commit_head_next;
  wire [      PTR_W-1:0] tail_next;
  reg  [            2:0] push_count;
  reg  [    INDEX_W-1:0] push_index       [0:`OOE_WIDTH-1];

  // POP WINDOW
  genvar g;
  generate
    for (g = 0; g < `OOE_WIDTH; g = g + 1) begin : g_pop
      wire [INDEX_W-1:0] pop_index = head_reg[INDEX_W-1:0] + g[INDEX_W-1:0];
      assign pop_preg[g*`OOE_PREG_W+:`OOE_PREG_W] = list_reg[pop_index];
    end
  endgenerate

  assign free_count     = tail_reg - head_reg;
  assign head_after_pop = head_reg + {{(PTR_W - 3) {1'b0}}, pop_count};

  // PUSH COMPACTION
  always @* begin : push_count_logic
    integer slot;
    push_count = 3'd0;
    for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
      push_index[slot] = tail_reg[INDEX_W-1:0] + {{(INDEX_W - 3) {1'b0}}, push_count};
      push_count = push_count + {2'b00, push_valid[slot]};
    end
  end

  // Every committed destination leaves the list at the commit head, and its stale register
  // enters at the tail, so both pointers advance by the same count.
  assign commit_head_next = commit_head_reg + {{(PTR_W - 3) {1'b0}}, push_count};
  assign tail_next        = tail_reg + {{(PTR_W - 3) {1'b0}}, push_count};

  // HEAD
  always @* begin
    if (flush_valid) begin
      head_next = commit_head_next;
    end else if (restore_valid) begin
      head_next = restore_head;
    end else begin
      head_next = head_after_pop;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg        <= 0;
      commit_head_reg <= 0;
      tail_reg        <= DEPTH[PTR_W-1:0];
    end else begin
      head_reg        <= head_next;
      commit_head_reg <= commit_head_next;
      tail_reg        <= tail_next;
    end
  end

  // LIST ENTRIES
  always @(posedge clk) begin : list_update
    integer slot;
    integer entry;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (!rst_n) begin
        list_reg[entry] <= FIRST_FREE[`OOE_PREG_W-1:0] + entry[`OOE_PREG_W-1:0];
      end else begin
        for (slot = 0; slot < `OOE_WIDTH; slot = slot + 1) begin
          if (push_valid[slot] && (push_index[slot] == entry[INDEX_W-1:0])) begin
            list_reg[entry] <= push_preg[slot*`OOE_PREG_W+:`OOE_PREG_W];
          end
        end
      end
    end
  end

endmodule
