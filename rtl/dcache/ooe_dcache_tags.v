// Tag, valid and dirty flops of the data cache, one read port per client.
`include "ooe_defs.vh"

module ooe_dcache_tags (
    input wire clk,
    input wire rst_n,

    // LOAD LOOKUP, DC1
    input  wire [           `OOE_DC_INDEX_W-1:0] load_set,
    output wire [`OOE_DC_WAYS*`OOE_DC_TAG_W-1:0] load_tags,
    output wire [              `OOE_DC_WAYS-1:0] load_valid,

    // JOB LOOKUP
    input  wire [           `OOE_DC_INDEX_W-1:0] job_set,
    output wire [`OOE_DC_WAYS*`OOE_DC_TAG_W-1:0] job_tags,
    output wire [              `OOE_DC_WAYS-1:0] job_valid,
    output wire [              `OOE_DC_WAYS-1:0] job_dirty,

    // WRITE
    input wire                       write_enable,
    input wire [`OOE_DC_INDEX_W-1:0] write_set,
    input wire [                2:0] write_way,
    input wire                       write_tag_enable,
    input wire [  `OOE_DC_TAG_W-1:0] write_tag,
    input wire                       write_valid,
    input wire                       write_dirty
);

  localparam LINES = `OOE_DC_SETS * `OOE_DC_WAYS;
  localparam WAY_TAGS_W = `OOE_DC_SETS * `OOE_DC_TAG_W;

  reg  [        LINES-1:0] valid_reg;
  reg  [        LINES-1:0] dirty_reg;

  wire [$clog2(LINES)-1:0] write_line = {write_set, write_way};
  wire                     tag_write = write_enable && write_tag_enable;

  // VALID AND DIRTY READ PORTS
  genvar way;
  genvar set;
  generate
    for (way = 0; way < `OOE_DC_WAYS; way = way + 1) begin : g_way_state
      assign load_valid[way] = valid_reg[{load_set, way[2:0]}];
      assign job_valid[way]  = valid_reg[{job_set, way[2:0]}];
      assign job_dirty[way]  = dirty_reg[{job_set, way[2:0]}];
    end
  endgenerate

  // STATE BITS
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LINES{1'b0}};
      dirty_reg <= {LINES{1'b0}};
    end else if (write_enable) begin
      valid_reg[write_line] <= write_valid;
      dirty_reg[write_line] <= write_dirty;
    end
  end

  // TAG FLOPS, guarded by the valid bits
  // Every line is its own enabled register rather than a row of one array, so
  // the tags never reach synthesis as a memory and each line's enable can
  // become a clock gate.
  generate
    for (way = 0; way < `OOE_DC_WAYS; way = way + 1) begin : g_way
      wire [WAY_TAGS_W-1:0] way_tags;

      for (set = 0; set < `OOE_DC_SETS; set = set + 1) begin : g_set
        wire                     line_write = tag_write && (write_way == way) && (write_set == set);
        reg  [`OOE_DC_TAG_W-1:0] tag_reg;

        always @(posedge clk) begin
          if (line_write) begin
            tag_reg <= write_tag;
          end
        end

        assign way_tags[set*`OOE_DC_TAG_W+:`OOE_DC_TAG_W] = tag_reg;
      end

      // READ PORTS
      assign load_tags[way*`OOE_DC_TAG_W+:`OOE_DC_TAG_W] = way_tags[load_set*`OOE_DC_TAG_W+:`OOE_DC_TAG_W];
      assign job_tags[way*`OOE_DC_TAG_W+:`OOE_DC_TAG_W]  = way_tags[job_set*`OOE_DC_TAG_W+:`OOE_DC_TAG_W];
    end
  endgenerate

endmodule
