// Branch checkpoint array holding copies of the RAT and the free-list head.
`include "ooe_defs.vh"

module ooe_rename_checkpoint #(
    parameter MAP_W  = 248,  // RAT entries 1 to 31
    parameter HEAD_W = 8
) (
    input wire clk,

    // CAPTURE, rename stage
    input wire                   write_valid,
    input wire [`OOE_CKPT_W-1:0] write_id,
    input wire [      MAP_W-1:0] write_map,
    input wire [     HEAD_W-1:0] write_head,

    // RESTORE
    input  wire [`OOE_CKPT_W-1:0] read_id,
    output reg  [      MAP_W-1:0] read_map,
    output reg  [     HEAD_W-1:0] read_head
);

  // Each copy is a register of its own generate block, not a memory word,
  // because a memory written from twelve gated clocks is left unmapped.
  wire [ `OOE_NUM_CKPT*MAP_W-1:0] map_copy;
  wire [`OOE_NUM_CKPT*HEAD_W-1:0] head_copy;

  // CAPTURE
  genvar g;
  generate
    for (g = 0; g < `OOE_NUM_CKPT; g = g + 1) begin : g_ckpt
      wire capture = write_valid && (write_id == g);
      wire ckpt_clk;
      // no reset, the checkpoint valid bits in rename guard the contents
      reg [MAP_W-1:0] map_reg;
      reg [HEAD_W-1:0] head_reg;

      ooe_clock_gate u_ckpt_gate (
          .clk        (clk),
          .enable     (capture),
          .test_enable(1'b0),
          .gated_clk  (ckpt_clk)
      );

`ifdef FORMAL
      // The single-clock proof takes no derived clock, so it sees the gate as
      // an enable on the main clock. Synthesis sees the gate alone.
      always @(posedge clk) begin
        if (capture) begin
          map_reg  <= write_map;
          head_reg <= write_head;
        end
      end
`else
      always @(posedge ckpt_clk) begin
        map_reg  <= write_map;
        head_reg <= write_head;
      end
`endif

      assign map_copy[g*MAP_W+:MAP_W]    = map_reg;
      assign head_copy[g*HEAD_W+:HEAD_W] = head_reg;
    end
  endgenerate

  // RESTORE MUX
  always @* begin : restore_logic
    integer ckpt;
    read_map  = {MAP_W{1'b0}};
    read_head = {HEAD_W{1'b0}};
    for (ckpt = 0; ckpt < `OOE_NUM_CKPT; ckpt = ckpt + 1) begin
      if (read_id == ckpt[`OOE_CKPT_W-1:0]) begin
        read_map  = map_copy[ckpt*MAP_W+:MAP_W];
        read_head = head_copy[ckpt*HEAD_W+:HEAD_W];
      end
    end
  end

endmodule
