// Address-stage slot reservation of the load pipeline, two cycles ahead.
`include "ooe_defs.vh"

module ooe_load_slot_reserve (
    input  wire clk,
    input  wire rst_n,
    input  wire dc_starve,
    input  wire pick_valid,
    input  wire request_pending,
    output wire load_select_inhibit,
    output wire slot_starve,          // this cycle's slot is left free for the cache
    output wire slot_atomic           // this cycle's slot goes to the atomic sequencer first
);

  // slot reservation reasons
  localparam [1:0] RESV_NONE = 2'd0;
  localparam [1:0] RESV_STARVE = 2'd1;
  localparam [1:0] RESV_REPLAY = 2'd2;
  localparam [1:0] RESV_ATOMIC = 2'd3;

  // An inhibited select leaves the address stage of the cycle after next free
  // for the reason recorded here.
  reg [1:0] resv0_reg;
  reg [1:0] resv1_reg;
  reg [1:0] resv2_reg;
  reg [1:0] resv_next;

  always @(*) begin
    resv_next = RESV_NONE;
    if (dc_starve) resv_next = RESV_STARVE;
    else if (pick_valid && resv0_reg != RESV_REPLAY && resv1_reg != RESV_REPLAY)
      resv_next = RESV_REPLAY;
    else if (request_pending && resv0_reg != RESV_ATOMIC && resv1_reg != RESV_ATOMIC &&
             resv2_reg != RESV_ATOMIC)
      resv_next = RESV_ATOMIC;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      resv0_reg <= RESV_NONE;
      resv1_reg <= RESV_NONE;
      resv2_reg <= RESV_NONE;
    end else begin
      resv0_reg <= resv_next;
      resv1_reg <= resv0_reg;
      resv2_reg <= resv1_reg;
    end
  end

  assign load_select_inhibit = resv0_reg != RESV_NONE;
  assign slot_starve = resv2_reg == RESV_STARVE;
  assign slot_atomic = resv2_reg == RESV_ATOMIC;

endmodule
