// Oldest requesting load-queue entry from the head, registered.
`include "ooe_defs.vh"

module ooe_lq_oldest_pick #(
    parameter DEPTH = `OOE_LQ_DEPTH,
    parameter IDX_W = `OOE_LQ_IDX_W
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [IDX_W-1:0] head,
    input  wire [DEPTH-1:0] request,
    input  wire             cancel,      // flush or kill this cycle
    output wire             pick_valid,
    output wire [IDX_W-1:0] pick_idx
);

  // entry index of head + offset, modulo DEPTH
  function automatic [IDX_W-1:0] idx_wrap;
    input [IDX_W:0] sum;
    begin
      if (sum >= DEPTH[IDX_W:0]) idx_wrap = sum[IDX_W-1:0] - DEPTH[IDX_W-1:0];
      else idx_wrap = sum[IDX_W-1:0];
    end
  endfunction

  reg                 pick_valid_reg;
  reg     [IDX_W-1:0] pick_idx_reg;

  // ROTATE AND PICK
  reg     [DEPTH-1:0] request_rot;
  reg                 found;
  reg     [IDX_W-1:0] offset;
  reg     [IDX_W-1:0] pick_next;
  integer             k;
  always @(*) begin
    for (k = 0; k < DEPTH; k = k + 1) begin
      request_rot[k] = request[idx_wrap({1'b0, head}+k[IDX_W:0])];
    end
    found  = 1'b0;
    offset = {IDX_W{1'b0}};
    for (k = DEPTH - 1; k >= 0; k = k - 1) begin
      if (request_rot[k]) begin
        found  = 1'b1;
        offset = k[IDX_W-1:0];
      end
    end
    pick_next = idx_wrap({1'b0, head} + {1'b0, offset});
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
      pick_idx_reg   <= {IDX_W{1'b0}};
    end else begin
      pick_valid_reg <= found && !cancel;
      pick_idx_reg   <= pick_next;
    end
  end

  assign pick_valid = pick_valid_reg;
  assign pick_idx   = pick_idx_reg;

endmodule
