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

  // The contents have no reset because the checkpoint valid bits in rename guard them.
  reg [ MAP_W-1:0] map_reg [0:`OOE_NUM_CKPT-1];
  reg [HEAD_W-1:0] head_reg[0:`OOE_NUM_CKPT-1];

  // CAPTURE
  genvar g;
  generate
    for (g = 0; g < `OOE_NUM_CKPT; g = g + 1) begin : g_ckpt
      wire capture = write_valid && (write_id == g);
      wire ckpt_clk;

      ooe_clock_gate u_ckpt_gate (
          .clk        (clk),
          .enable     (capture),
          .test_enable(1'b0),
          .gated_clk  (ckpt_clk)
      );

`ifdef FORMAL
      // The single-clock proof clocks every flop in every step, so the gate's
      // enable is repeated here for it. Synthesis sees the gate alone.
      always @(posedge ckpt_clk) begin
        if (capture) begin
          map_reg[g]  <= write_map;
          head_reg[g] <= write_head;
        end
      end
`else
      always @(posedge ckpt_clk) begin
        map_reg[g]  <= write_map;
        head_reg[g] <= write_head;
      end
`endif
    end
  endgenerate

  // RESTORE MUX
  always @* begin : restore_logic
    integer ckpt;
    read_map  = {MAP_W{1'b0}};
    read_head = {HEAD_W{1'b0}};
    for (ckpt = 0; ckpt < `OOE_NUM_CKPT; ckpt = ckpt + 1) begin
      if (read_id == ckpt[`OOE_CKPT_W-1:0]) begin
        read_map  = map_reg[ckpt];
        read_head = head_reg[ckpt];
      end
    end
  end

endmodule
