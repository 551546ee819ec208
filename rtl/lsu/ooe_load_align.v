// Load result: forwarded bytes over the cache word, aligned and extended.
`include "ooe_defs.vh"

module ooe_load_align (
    input  wire [`OOE_XLEN-1:0] cache_data,
    input  wire [          7:0] forward_mask,
    input  wire [`OOE_XLEN-1:0] forward_data,
    input  wire [          2:0] offset,
    input  wire [          2:0] func,
    input  wire                 sc,
    input  wire                 sc_success,
    output wire [`OOE_XLEN-1:0] result
);

  // MERGE
  reg [`OOE_XLEN-1:0] merged;
  integer b;
  always @(*) begin
    for (b = 0; b < 8; b = b + 1) begin
      merged[b*8+:8] = forward_mask[b] ? forward_data[b*8+:8] : cache_data[b*8+:8];
    end
  end

  // ALIGN AND EXTEND
  wire [`OOE_XLEN-1:0] aligned = merged >> {offset, 3'b000};
  reg  [`OOE_XLEN-1:0] extended;
  always @(*) begin
    case ({
      3'b000, func
    })
      `OOE_MEM_B:  extended = {{56{aligned[7]}}, aligned[7:0]};
      `OOE_MEM_H:  extended = {{48{aligned[15]}}, aligned[15:0]};
      `OOE_MEM_W:  extended = {{32{aligned[31]}}, aligned[31:0]};
      `OOE_MEM_BU: extended = {56'd0, aligned[7:0]};
      `OOE_MEM_HU: extended = {48'd0, aligned[15:0]};
      `OOE_MEM_WU: extended = {32'd0, aligned[31:0]};
      default:     extended = aligned;
    endcase
  end

  // a store-conditional writes 0 on success and 1 on failure
  assign result = sc ? {{(`OOE_XLEN - 1) {1'b0}}, !sc_success} : extended;

endmodule
