// Miter of the data-cache tag block against its mutant with the dirty bits reset to one.
`include "ooe_defs.vh"

module ooe_dcache_tags_miter (
    input wire                       clk,
    input wire                       rst_in,
    input wire                       load_read,
    input wire [`OOE_DC_INDEX_W-1:0] load_read_set,
    input wire [`OOE_DC_INDEX_W-1:0] load_set,
    input wire [`OOE_DC_INDEX_W-1:0] job_read_set,
    input wire [`OOE_DC_INDEX_W-1:0] job_set,
    input wire                       write_enable,
    input wire [`OOE_DC_INDEX_W-1:0] write_set,
    input wire [                2:0] write_way,
    input wire                       write_tag_enable,
    input wire [  `OOE_DC_TAG_W-1:0] write_tag,
    input wire                       write_valid,
    input wire                       write_dirty
);

  localparam WAYS = `OOE_DC_WAYS;
  localparam SETS = `OOE_DC_SETS;
  localparam TAGS_W = WAYS * `OOE_DC_TAG_W;

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  // The first cycle is a reset, and later resets come at any time.
  reg  started_reg = 1'b0;
  wire rst_n = started_reg && rst_in;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // ORIGINAL AND MUTANT
  // ---------------------------------------------------------------------------
  wire [TAGS_W-1:0] gold_load_tags;
  wire [  WAYS-1:0] gold_load_valid;
  wire [TAGS_W-1:0] gold_job_tags;
  wire              gold_job_tags_ready;
  wire [  WAYS-1:0] gold_job_valid;
  wire [  WAYS-1:0] gold_job_dirty;

  wire [TAGS_W-1:0] mutant_load_tags;
  wire [  WAYS-1:0] mutant_load_valid;
  wire [TAGS_W-1:0] mutant_job_tags;
  wire              mutant_job_tags_ready;
  wire [  WAYS-1:0] mutant_job_valid;
  wire [  WAYS-1:0] mutant_job_dirty;

  ooe_dcache_tags gold (
      .clk             (clk),
      .rst_n           (rst_n),
      .load_read       (load_read),
      .load_read_set   (load_read_set),
      .load_set        (load_set),
      .load_tags       (gold_load_tags),
      .load_valid      (gold_load_valid),
      .job_read_set    (job_read_set),
      .job_set         (job_set),
      .job_tags        (gold_job_tags),
      .job_tags_ready  (gold_job_tags_ready),
      .job_valid       (gold_job_valid),
      .job_dirty       (gold_job_dirty),
      .write_enable    (write_enable),
      .write_set       (write_set),
      .write_way       (write_way),
      .write_tag_enable(write_tag_enable),
      .write_tag       (write_tag),
      .write_valid     (write_valid),
      .write_dirty     (write_dirty)
  );

  ooe_dcache_tags_mutant mutant (
      .clk             (clk),
      .rst_n           (rst_n),
      .load_read       (load_read),
      .load_read_set   (load_read_set),
      .load_set        (load_set),
      .load_tags       (mutant_load_tags),
      .load_valid      (mutant_load_valid),
      .job_read_set    (job_read_set),
      .job_set         (job_set),
      .job_tags        (mutant_job_tags),
      .job_tags_ready  (mutant_job_tags_ready),
      .job_valid       (mutant_job_valid),
      .job_dirty       (mutant_job_dirty),
      .write_enable    (write_enable),
      .write_set       (write_set),
      .write_way       (write_way),
      .write_tag_enable(write_tag_enable),
      .write_tag       (write_tag),
      .write_valid     (write_valid),
      .write_dirty     (write_dirty)
  );

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  // The sequencer reads a dirty bit only together with the valid bit of its
  // way, so the dirty outputs are compared on valid ways only.
  wire ok_outputs = gold_load_tags == mutant_load_tags &&
      gold_load_valid == mutant_load_valid &&
      gold_job_tags == mutant_job_tags &&
      gold_job_tags_ready == mutant_job_tags_ready &&
      gold_job_valid == mutant_job_valid &&
      (gold_job_valid & gold_job_dirty) == (mutant_job_valid & mutant_job_dirty);

  // ---------------------------------------------------------------------------
  // INVARIANT
  // ---------------------------------------------------------------------------
  wire ok_valid = gold.valid_reg == mutant.valid_reg;
  wire ok_dirty = ((gold.dirty_reg ^ mutant.dirty_reg) & gold.valid_reg) == 0;
  wire ok_job_read = gold.job_read_set_reg == mutant.job_read_set_reg &&
      gold.job_read_ok_reg == mutant.job_read_ok_reg;

  // tag RAMs
  wire [WAYS-1:0] ram_equal;

  genvar way;
  genvar set;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      wire [SETS-1:0] word_equal;

      for (set = 0; set < SETS; set = set + 1) begin : g_set
        assign word_equal[set] =
            gold.g_way[way].u_load_ram.memory[set] == mutant.g_way[way].u_load_ram.memory[set] &&
            gold.g_way[way].u_job_ram.memory[set] == mutant.g_way[way].u_job_ram.memory[set];
      end

      assign ram_equal[way] = &word_equal &&
          gold.g_way[way].u_load_ram.read_reg == mutant.g_way[way].u_load_ram.read_reg &&
          gold.g_way[way].u_job_ram.read_reg == mutant.g_way[way].u_job_ram.read_reg;
    end
  endgenerate

  wire ok_rams = &ram_equal;

  // Both copies power up alike, so every flop starts equal in both.
  wire same_start = ok_valid && ok_job_read && ok_rams && gold.dirty_reg == mutant.dirty_reg;

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!started_reg) begin
      assume (same_start);
    end else begin
      assert (ok_outputs);
      assert (ok_valid);
      assert (ok_dirty);
      assert (ok_job_read);
      assert (ok_rams);
    end
  end

endmodule
