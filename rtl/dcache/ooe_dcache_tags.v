// Tag RAMs with valid and dirty flops of the data cache, one read port per client.
`include "ooe_defs.vh"

module ooe_dcache_tags (
    input wire clk,
    input wire rst_n,

    // LOAD LOOKUP, tags read in AG and valid bits in DC1
    input  wire                                  load_read,
    input  wire [           `OOE_DC_INDEX_W-1:0] load_read_set,
    input  wire [           `OOE_DC_INDEX_W-1:0] load_set,
    output wire [`OOE_DC_WAYS*`OOE_DC_TAG_W-1:0] load_tags,
    output wire [              `OOE_DC_WAYS-1:0] load_valid,

    // JOB LOOKUP, tags of job_set usable while job_tags_ready
    input  wire [           `OOE_DC_INDEX_W-1:0] job_read_set,
    input  wire [           `OOE_DC_INDEX_W-1:0] job_set,
    output wire [`OOE_DC_WAYS*`OOE_DC_TAG_W-1:0] job_tags,
    output wire                                  job_tags_ready,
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

  reg  [          LINES-1:0] valid_reg;
  reg  [          LINES-1:0] dirty_reg;

  wire [  $clog2(LINES)-1:0] write_line = {write_set, write_way};
  wire                       tag_write = write_enable && write_tag_enable;

  // JOB READ TRACKING
  reg  [`OOE_DC_INDEX_W-1:0] job_read_set_reg;
  reg                        job_read_ok_reg;
  wire                       job_read;

  wire [`OOE_DC_INDEX_W-1:0] load_address = tag_write ? write_set : load_read_set;
  wire [`OOE_DC_INDEX_W-1:0] job_address = tag_write ? write_set : job_read_set;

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

  // VALID AND DIRTY READ PORTS
  genvar way;
  generate
    for (way = 0; way < `OOE_DC_WAYS; way = way + 1) begin : g_way_state
      assign load_valid[way] = valid_reg[{load_set, way[2:0]}];
      assign job_valid[way]  = valid_reg[{job_set, way[2:0]}];
      assign job_dirty[way]  = dirty_reg[{job_set, way[2:0]}];
    end
  endgenerate

  // JOB READ
  // The job copy is read only when its held set is not the one asked for. A
  // tag write takes the port, so the copy is read again after it.
  assign job_read = !tag_write && (!job_read_ok_reg || job_read_set != job_read_set_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      job_read_set_reg <= {`OOE_DC_INDEX_W{1'b0}};
      job_read_ok_reg  <= 1'b0;
    end else if (tag_write) begin
      job_read_ok_reg <= 1'b0;
    end else if (job_read) begin
      job_read_set_reg <= job_read_set;
      job_read_ok_reg  <= 1'b1;
    end
  end

  assign job_tags_ready = job_read_ok_reg && job_read_set_reg == job_set;

  // TAG RAMS
  // Each way has one RAM for the load pipe and one for the job sequencer,
  // written together. A tag is written only in a cycle without a load read,
  // so the load copy never loses a read to a write.
  generate
    for (way = 0; way < `OOE_DC_WAYS; way = way + 1) begin : g_way
      wire way_write = tag_write && (write_way == way);

      ooe_ram_1p #(
          .DEPTH (`OOE_DC_SETS),
          .WIDTH (`OOE_DC_TAG_W),
          .ADDR_W(`OOE_DC_INDEX_W)
      ) u_load_ram (
          .clk         (clk),
          .enable      (load_read || way_write),
          .write_enable(way_write),
          .address     (load_address),
          .write_data  (write_tag),
          .read_data   (load_tags[way*`OOE_DC_TAG_W+:`OOE_DC_TAG_W])
      );

      ooe_ram_1p #(
          .DEPTH (`OOE_DC_SETS),
          .WIDTH (`OOE_DC_TAG_W),
          .ADDR_W(`OOE_DC_INDEX_W)
      ) u_job_ram (
          .clk         (clk),
          .enable      (job_read || way_write),
          .write_enable(way_write),
          .address     (job_address),
          .write_data  (write_tag),
          .read_data   (job_tags[way*`OOE_DC_TAG_W+:`OOE_DC_TAG_W])
      );
    end
  endgenerate

endmodule
