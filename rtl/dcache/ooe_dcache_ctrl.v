// Array job sequencer of the data cache: store writes, fills, evictions and cleaning.
`include "ooe_defs.vh"

module ooe_dcache_ctrl #(
    parameter NUM_MSHRS    = 8,
    parameter LINE_W       = `OOE_PADDR_W - `OOE_DC_OFFSET_W,
    parameter ROW_W        = 8,
    parameter STARVE_LIMIT = 8
) (
    input wire clk,
    input wire rst_n,

    // LOAD PIPE OCCUPANCY
    input wire array_busy,
    input wire dc1_busy,

    // STORE PORT
    input  wire                    store_valid,
    output wire                    store_ready,
    input  wire [`OOE_PADDR_W-1:3] store_addr,
    input  wire [   `OOE_XLEN-1:0] store_data,
    input  wire [             7:0] store_mask,
    output wire                    pending_store_valid,
    output wire [`OOE_PADDR_W-4:0] pending_store_word,

    // TAGS
    output wire [           `OOE_DC_INDEX_W-1:0] job_set,
    output wire [           `OOE_DC_INDEX_W-1:0] job_read_set,
    input  wire [`OOE_DC_WAYS*`OOE_DC_TAG_W-1:0] job_tags,
    input  wire                                  job_tags_ready,
    input  wire [              `OOE_DC_WAYS-1:0] job_valid,
    input  wire [              `OOE_DC_WAYS-1:0] job_dirty,
    output reg                                   tag_write_enable,
    output reg  [           `OOE_DC_INDEX_W-1:0] tag_write_set,
    output reg  [                           2:0] tag_write_way,
    output reg                                   tag_write_tag_enable,
    output reg  [             `OOE_DC_TAG_W-1:0] tag_write_tag,
    output reg                                   tag_write_valid,
    output reg                                   tag_write_dirty,

    // PLRU
    input  wire [                2:0] victim_way,
    output reg                        touch_valid,
    output reg  [`OOE_DC_INDEX_W-1:0] touch_set,
    output reg  [                2:0] touch_way,

    // DATA ARRAY
    output reg                                 array_access,
    output reg                                 array_write,
    output reg  [                         2:0] array_way,
    output reg  [                         1:0] array_bank_enable,
    output reg  [                   ROW_W-1:0] array_row,
    output reg  [             2*`OOE_XLEN-1:0] array_write_data,
    input  wire [`OOE_DC_WAYS*2*`OOE_XLEN-1:0] array_read_data,

    // MSHRS
    input  wire [           NUM_MSHRS-1:0] mshr_filled,
    input  wire                            mshr_free_any,
    input  wire                            mshr_store_bytes_any,
    output wire [              LINE_W-1:0] mshr_store_line,
    input  wire                            mshr_store_match,
    input  wire                            mshr_store_match_open,
    output reg                             mshr_merge_valid,
    output reg                             mshr_alloc_valid,
    output wire [                     2:0] mshr_store_word,
    output wire [           `OOE_XLEN-1:0] mshr_store_data,
    output wire [                     7:0] mshr_store_mask,
    output reg                             mshr_install_start,
    output wire [                     3:0] mshr_install_id,
    input  wire [              LINE_W-1:0] mshr_install_line,
    input  wire [`OOE_DC_LINE_BYTES*8-1:0] mshr_install_data,
    input  wire                            mshr_install_dirty,
    input  wire                            mshr_install_error,
    output reg                             mshr_release_valid,

    // WRITEBACK BUFFER
    input  wire                                wbb_free_any,
    input  wire [                         1:0] wbb_free_id,
    input  wire [       `OOE_DC_WBB_DEPTH-1:0] wbb_busy,
    input  wire [`OOE_DC_WBB_DEPTH*LINE_W-1:0] wbb_lines,
    output reg                                 wbb_alloc_valid,
    output reg  [                  LINE_W-1:0] wbb_alloc_line,
    output wire                                wbb_capture_valid,
    output wire [                         1:0] wbb_capture_id,
    output wire [                         1:0] wbb_capture_chunk,
    output wire [         `OOE_AXI_DATA_W-1:0] wbb_capture_data,
    output wire                                wbb_capture_last,

    // EVENTS AND MAINTENANCE
    output wire       fill_valid,
    output wire [3:0] fill_mshr,
    output wire       fill_error,
    output wire       fill_error_event,
    output wire       starve,
    input  wire       clean_req,
    output wire       clean_done,
    output wire       clean_active,
    output wire       job_idle
);

  localparam [2:0] J_IDLE = 3'd0;  // store attempts and clean scans happen here
  localparam [2:0] J_STORE_MERGE = 3'd1;
  localparam [2:0] J_STORE_WRITE = 3'd2;
  localparam [2:0] J_VICTIM = 3'd3;
  localparam [2:0] J_EVICT = 3'd4;
  localparam [2:0] J_FILL = 3'd5;
  localparam [2:0] J_DROP = 3'd6;  // failed fill, released a cycle after it closes

  localparam [2:0] C_IDLE = 3'd0;
  localparam [2:0] C_WAIT = 3'd1;  // committed stores still on their way in
  localparam [2:0] C_SCAN = 3'd2;
  localparam [2:0] C_DRAIN = 3'd3;  // waiting for every write response
  localparam [2:0] C_DONE = 3'd4;

  localparam STARVE_W = $clog2(STARVE_LIMIT);

  // STATE
  reg  [                2:0] job_state_reg;
  reg  [                2:0] job_state_next;
  reg  [                3:0] job_mshr_reg;
  reg  [`OOE_DC_INDEX_W-1:0] job_set_reg;
  reg  [                2:0] job_way_reg;
  reg  [                2:0] chunk_reg;  // next chunk to read or write, 4 when done
  reg                        evict_for_clean_reg;
  reg  [                1:0] wbb_id_reg;
  reg                        capture_pending_reg;
  reg  [                1:0] capture_chunk_reg;
  reg  [      `OOE_XLEN-1:0] merged_word_reg;

  reg                        sb_valid_reg;
  reg  [   `OOE_PADDR_W-1:3] sb_addr_reg;
  reg  [      `OOE_XLEN-1:0] sb_data_reg;
  reg  [                7:0] sb_mask_reg;
  reg                        store_ready_reg;

  reg  [                2:0] clean_state_reg;
  reg  [`OOE_DC_INDEX_W-1:0] clean_set_reg;

  reg  [       STARVE_W-1:0] starve_count_reg;
  reg                        starve_reg;

  reg                        fill_valid_reg;
  reg  [                3:0] fill_mshr_reg;
  reg                        fill_error_reg;
  reg                        fill_error_event_reg;

  // STORE BUFFER FIELDS
  wire [`OOE_DC_INDEX_W-1:0] sb_set = sb_addr_reg[`OOE_DC_OFFSET_W+:`OOE_DC_INDEX_W];
  wire [  `OOE_DC_TAG_W-1:0] sb_tag = sb_addr_reg[`OOE_PADDR_W-1-:`OOE_DC_TAG_W];
  wire [                2:0] sb_word = sb_addr_reg[5:3];
  wire                       sb_bank = sb_addr_reg[3];
  wire [          ROW_W-1:0] sb_row = sb_addr_reg[11:4];
  wire                       sb_full_word = &sb_mask_reg;

  assign pending_store_valid = sb_valid_reg;
  assign pending_store_word  = sb_addr_reg[`OOE_PADDR_W-1:3];
  assign mshr_store_line     = sb_addr_reg[`OOE_PADDR_W-1:`OOE_DC_OFFSET_W];
  assign mshr_store_word     = sb_word;
  assign mshr_store_data     = sb_data_reg;
  assign mshr_store_mask     = sb_mask_reg;
  assign mshr_install_id     = job_mshr_reg;

  // JOB CHOICE
  // Filled MSHRs are served round robin from the last one installed, so a
  // busy low-numbered MSHR cannot hold a higher one back.
  reg       filled_any;
  reg [3:0] filled_id;
  reg       filled_after;
  reg [3:0] filled_after_id;

  always @(*) begin : p_filled_pick
    integer i;
    filled_any      = 1'b0;
    filled_id       = 4'd0;
    filled_after    = 1'b0;
    filled_after_id = 4'd0;
    for (i = NUM_MSHRS - 1; i >= 0; i = i - 1) begin
      if (mshr_filled[i]) begin
        filled_any = 1'b1;
        filled_id  = i[3:0];
        if (i[3:0] > job_mshr_reg) begin
          filled_after    = 1'b1;
          filled_after_id = i[3:0];
        end
      end
    end
    if (filled_after) begin
      filled_id = filled_after_id;
    end
  end

  wire [`OOE_DC_INDEX_W-1:0] install_set = mshr_install_line[`OOE_DC_INDEX_W-1:0];

  assign job_set = (job_state_reg == J_VICTIM) ? install_set :
                   (job_state_reg != J_IDLE) ? job_set_reg :
                   sb_valid_reg ? sb_set : clean_set_reg;

  // The tags of an accepted store are read in its accept cycle, so a store
  // hit is known in the next cycle as it was with tags in flops.
  wire store_accept;
  wire [`OOE_DC_INDEX_W-1:0] store_set = store_addr[`OOE_DC_OFFSET_W+:`OOE_DC_INDEX_W];

  assign job_read_set = store_accept ? store_set : job_set;

  // WAY LOOKUPS
  reg       store_hit;
  reg [2:0] store_hit_way;
  reg       invalid_any;
  reg [2:0] invalid_way;
  reg       dirty_any;
  reg [2:0] dirty_way;

  always @(*) begin : p_way_lookup
    integer i;
    store_hit     = 1'b0;
    store_hit_way = 3'd0;
    invalid_any   = 1'b0;
    invalid_way   = 3'd0;
    dirty_any     = 1'b0;
    dirty_way     = 3'd0;
    for (i = `OOE_DC_WAYS - 1; i >= 0; i = i - 1) begin
      if (job_valid[i] && job_tags[i*`OOE_DC_TAG_W+:`OOE_DC_TAG_W] == sb_tag) begin
        store_hit     = 1'b1;
        store_hit_way = i[2:0];
      end
      if (!job_valid[i]) begin
        invalid_any = 1'b1;
        invalid_way = i[2:0];
      end
      if (job_valid[i] && job_dirty[i]) begin
        dirty_any = 1'b1;
        dirty_way = i[2:0];
      end
    end
  end

  wire [2:0] fill_way = invalid_any ? invalid_way : victim_way;
  wire [`OOE_DC_TAG_W-1:0] fill_way_tag = job_tags[fill_way*`OOE_DC_TAG_W+:`OOE_DC_TAG_W];
  wire [`OOE_DC_TAG_W-1:0] dirty_way_tag = job_tags[dirty_way*`OOE_DC_TAG_W+:`OOE_DC_TAG_W];
  wire [LINE_W-1:0] victim_line = {fill_way_tag, install_set};
  wire [LINE_W-1:0] clean_line = {dirty_way_tag, clean_set_reg};

  // A line is never written back twice at once, because two write IDs carry
  // no order between them.
  reg wbb_store_match;
  reg wbb_victim_match;
  reg wbb_clean_match;

  always @(*) begin : p_wbb_match
    integer i;
    wbb_store_match  = 1'b0;
    wbb_victim_match = 1'b0;
    wbb_clean_match  = 1'b0;
    for (i = 0; i < `OOE_DC_WBB_DEPTH; i = i + 1) begin
      if (wbb_busy[i] && wbb_lines[i*LINE_W+:LINE_W] == mshr_store_line) begin
        wbb_store_match = 1'b1;
      end
      if (wbb_busy[i] && wbb_lines[i*LINE_W+:LINE_W] == victim_line) begin
        wbb_victim_match = 1'b1;
      end
      if (wbb_busy[i] && wbb_lines[i*LINE_W+:LINE_W] == clean_line) begin
        wbb_clean_match = 1'b1;
      end
    end
  end

  // JOB PRIORITY
  // Fills and stores take turns, so a stream of misses cannot hold a store
  // back forever. A store that waits for an MSHR never blocks the fills that
  // free one. The clean walker goes ahead of fills because its work is
  // bounded and needs no MSHR.
  reg store_turn_reg;
  wire store_can_start = store_hit || (mshr_store_match && mshr_store_match_open) ||
      (!mshr_store_match && !wbb_store_match && mshr_free_any);
  wire idle_store = sb_valid_reg && job_tags_ready && store_can_start && (store_turn_reg || !filled_any);
  wire idle_scan = !sb_valid_reg && clean_state_reg == C_SCAN;

  // A store whose turn it is holds the fills back while its tags are read.
  wire idle_store_wait = sb_valid_reg && !job_tags_ready && store_turn_reg;
  wire idle_fill = filled_any && !idle_store_wait;

  // STORE MERGE
  wire [`OOE_XLEN-1:0] read_word = array_read_data[(job_way_reg*2+sb_bank)*`OOE_XLEN+:`OOE_XLEN];
  reg [`OOE_XLEN-1:0] merged_word;

  always @(*) begin : p_merge
    integer i;
    for (i = 0; i < 8; i = i + 1) begin
      merged_word[i*8+:8] = sb_mask_reg[i] ? sb_data_reg[i*8+:8] : read_word[i*8+:8];
    end
  end

  // EVICTION CAPTURE
  // The arrays hold their read data for exactly one cycle in the worst case,
  // so the capture always happens in the cycle after the read.
  assign wbb_capture_valid = capture_pending_reg;
  assign wbb_capture_id    = wbb_id_reg;
  assign wbb_capture_chunk = capture_chunk_reg;
  assign wbb_capture_data  = array_read_data[job_way_reg*2*`OOE_XLEN+:2*`OOE_XLEN];
  assign wbb_capture_last  = capture_chunk_reg == 2'd3;

  wire capture_final = capture_pending_reg && capture_chunk_reg == 2'd3;
  wire [ROW_W-1:0] job_row = {job_set_reg, chunk_reg[1:0]};

  // SEQUENCER
  reg store_done;
  reg load_blocked;
  reg fill_pulse;
  reg fill_pulse_error;
  reg clean_advance;
  reg evict_read;

  always @(*) begin
    job_state_next       = job_state_reg;
    tag_write_enable     = 1'b0;
    tag_write_set        = job_set_reg;
    tag_write_way        = job_way_reg;
    tag_write_tag_enable = 1'b0;
    tag_write_tag        = mshr_install_line[LINE_W-1-:`OOE_DC_TAG_W];
    tag_write_valid      = 1'b0;
    tag_write_dirty      = 1'b0;
    touch_valid          = 1'b0;
    touch_set            = job_set_reg;
    touch_way            = job_way_reg;
    array_access         = 1'b0;
    array_write          = 1'b0;
    array_way            = job_way_reg;
    array_bank_enable    = 2'b11;
    array_row            = job_row;
    array_write_data     = mshr_install_data[chunk_reg[1:0]*2*`OOE_XLEN+:2*`OOE_XLEN];
    mshr_merge_valid     = 1'b0;
    mshr_alloc_valid     = 1'b0;
    mshr_install_start   = 1'b0;
    mshr_release_valid   = 1'b0;
    wbb_alloc_valid      = 1'b0;
    wbb_alloc_line       = victim_line;
    store_done           = 1'b0;
    load_blocked         = 1'b0;
    fill_pulse           = 1'b0;
    fill_pulse_error     = 1'b0;
    clean_advance        = 1'b0;
    evict_read           = 1'b0;

    case (job_state_reg)
      J_IDLE: begin
        if (idle_store) begin
          if (store_hit) begin
            if (array_busy) begin
              load_blocked = 1'b1;
            end else begin
              array_access      = 1'b1;
              array_way         = store_hit_way;
              array_bank_enable = sb_bank ? 2'b10 : 2'b01;
              array_row         = sb_row;
              array_write_data  = {sb_data_reg, sb_data_reg};
              if (sb_full_word) begin
                array_write      = 1'b1;
                tag_write_enable = 1'b1;
                tag_write_set    = sb_set;
                tag_write_way    = store_hit_way;
                tag_write_valid  = 1'b1;
                tag_write_dirty  = 1'b1;
                touch_valid      = 1'b1;
                touch_set        = sb_set;
                touch_way        = store_hit_way;
                store_done       = 1'b1;
              end else begin
                job_state_next = J_STORE_MERGE;
              end
            end
          end else if (dc1_busy) begin
            load_blocked = 1'b1;
          end else if (mshr_store_match) begin
            mshr_merge_valid = 1'b1;
            store_done       = 1'b1;
          end else begin
            mshr_alloc_valid = 1'b1;
            store_done       = 1'b1;
          end
        end else if (idle_scan) begin
          if (!dirty_any) begin
            clean_advance = 1'b1;
          end else if (job_tags_ready && wbb_free_any && !wbb_clean_match) begin
            wbb_alloc_valid = 1'b1;
            wbb_alloc_line  = clean_line;
            job_state_next  = J_EVICT;
          end
        end else if (idle_fill) begin
          job_state_next = J_VICTIM;
        end
      end

      J_STORE_MERGE: begin
        job_state_next = J_STORE_WRITE;
      end

      J_STORE_WRITE: begin
        if (array_busy) begin
          load_blocked = 1'b1;
        end else begin
          array_access      = 1'b1;
          array_write       = 1'b1;
          array_bank_enable = sb_bank ? 2'b10 : 2'b01;
          array_row         = sb_row;
          array_write_data  = {merged_word_reg, merged_word_reg};
          tag_write_enable  = 1'b1;
          tag_write_set     = sb_set;
          tag_write_valid   = 1'b1;
          tag_write_dirty   = 1'b1;
          touch_valid       = 1'b1;
          touch_set         = sb_set;
          store_done        = 1'b1;
          job_state_next    = J_IDLE;
        end
      end

      J_VICTIM: begin
        // A load can merge onto the MSHR in this cycle, so its release waits
        // a cycle to keep every MISS answer ahead of the fill event.
        if (mshr_install_error) begin
          mshr_install_start = 1'b1;
          job_state_next     = J_DROP;
        end else if (job_valid[fill_way] && job_dirty[fill_way]) begin
          if (job_tags_ready && wbb_free_any && !wbb_victim_match) begin
            mshr_install_start = 1'b1;
            wbb_alloc_valid    = 1'b1;
            job_state_next     = J_EVICT;
          end
        end else begin
          mshr_install_start = 1'b1;
          tag_write_enable   = job_valid[fill_way];
          tag_write_set      = install_set;
          tag_write_way      = fill_way;
          job_state_next     = J_FILL;
        end
      end

      J_EVICT: begin
        if (!chunk_reg[2]) begin
          if (array_busy) begin
            load_blocked = 1'b1;
          end else begin
            array_access = 1'b1;
            evict_read   = 1'b1;
          end
        end
        if (capture_final) begin
          tag_write_enable = 1'b1;
          tag_write_valid  = evict_for_clean_reg;
          job_state_next   = evict_for_clean_reg ? J_IDLE : J_FILL;
        end
      end

      J_FILL: begin
        if (array_busy) begin
          load_blocked = 1'b1;
        end else begin
          array_access = 1'b1;
          array_write  = 1'b1;
          if (chunk_reg[1:0] == 2'd3) begin
            tag_write_enable     = 1'b1;
            tag_write_tag_enable = 1'b1;
            tag_write_valid      = 1'b1;
            tag_write_dirty      = mshr_install_dirty;
            touch_valid          = 1'b1;
            mshr_release_valid   = 1'b1;
            fill_pulse           = 1'b1;
            job_state_next       = J_IDLE;
          end
        end
      end

      J_DROP: begin
        mshr_release_valid = 1'b1;
        fill_pulse         = 1'b1;
        fill_pulse_error   = 1'b1;
        job_state_next     = J_IDLE;
      end

      default: begin
        job_state_next = J_IDLE;
      end
    endcase
  end

  // SEQUENCER REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      job_state_reg       <= J_IDLE;
      job_mshr_reg        <= 4'd0;
      job_set_reg         <= {`OOE_DC_INDEX_W{1'b0}};
      job_way_reg         <= 3'd0;
      chunk_reg           <= 3'd0;
      evict_for_clean_reg <= 1'b0;
      wbb_id_reg          <= 2'd0;
      capture_pending_reg <= 1'b0;
      capture_chunk_reg   <= 2'd0;
      merged_word_reg     <= {`OOE_XLEN{1'b0}};
    end else begin
      job_state_reg       <= job_state_next;
      capture_pending_reg <= evict_read;
      if (evict_read) begin
        capture_chunk_reg <= chunk_reg[1:0];
        chunk_reg         <= chunk_reg + 3'd1;
      end
      case (job_state_reg)
        J_IDLE: begin
          if (idle_store && store_hit && !array_busy) begin
            job_set_reg <= sb_set;
            job_way_reg <= store_hit_way;
          end else if (idle_scan && wbb_alloc_valid) begin
            job_set_reg         <= clean_set_reg;
            job_way_reg         <= dirty_way;
            wbb_id_reg          <= wbb_free_id;
            chunk_reg           <= 3'd0;
            evict_for_clean_reg <= 1'b1;
          end else if (!idle_store && !idle_scan && idle_fill) begin
            job_mshr_reg <= filled_id;
          end
        end
        J_STORE_MERGE: begin
          merged_word_reg <= merged_word;
        end
        J_VICTIM: begin
          job_set_reg         <= install_set;
          job_way_reg         <= fill_way;
          wbb_id_reg          <= wbb_free_id;
          chunk_reg           <= 3'd0;
          evict_for_clean_reg <= 1'b0;
        end
        J_EVICT: begin
          if (capture_final) begin
            chunk_reg <= 3'd0;
          end
        end
        J_FILL: begin
          if (!array_busy) begin
            chunk_reg <= chunk_reg + 3'd1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // STORE BUFFER
  always @(posedge clk) begin
    if (!rst_n) begin
      store_turn_reg <= 1'b0;
    end else if (store_done) begin
      store_turn_reg <= 1'b0;
    end else if (fill_pulse) begin
      store_turn_reg <= 1'b1;
    end
  end

  assign store_accept = store_valid && store_ready_reg;
  wire sb_valid_next = (sb_valid_reg && !store_done) || store_accept;

  always @(posedge clk) begin
    if (!rst_n) begin
      sb_valid_reg    <= 1'b0;
      store_ready_reg <= 1'b0;
    end else begin
      sb_valid_reg    <= sb_valid_next;
      store_ready_reg <= !sb_valid_next;
    end
  end

  always @(posedge clk) begin
    if (store_accept) begin
      sb_addr_reg <= store_addr;
      sb_data_reg <= store_data;
      sb_mask_reg <= store_mask;
    end
  end

  assign store_ready = store_ready_reg;

  // CLEAN WALKER
  always @(posedge clk) begin
    if (!rst_n) begin
      clean_state_reg <= C_IDLE;
      clean_set_reg   <= {`OOE_DC_INDEX_W{1'b0}};
    end else begin
      case (clean_state_reg)
        C_IDLE: begin
          if (clean_req) begin
            clean_state_reg <= C_WAIT;
          end
        end
        C_WAIT: begin
          if (!sb_valid_reg && !mshr_store_bytes_any) begin
            clean_state_reg <= C_SCAN;
            clean_set_reg   <= {`OOE_DC_INDEX_W{1'b0}};
          end
        end
        C_SCAN: begin
          if (clean_advance) begin
            clean_set_reg <= clean_set_reg + 1'b1;
            if (&clean_set_reg) begin
              clean_state_reg <= C_DRAIN;
            end
          end
        end
        C_DRAIN: begin
          if (job_state_reg == J_IDLE && !(|wbb_busy)) begin
            clean_state_reg <= C_DONE;
          end
        end
        default: begin
          if (!clean_req) begin
            clean_state_reg <= C_IDLE;
          end
        end
      endcase
    end
  end

  assign clean_done   = clean_state_reg == C_DONE;
  assign clean_active = clean_state_reg != C_IDLE;

  // STARVATION REQUEST
  always @(posedge clk) begin
    if (!rst_n) begin
      starve_count_reg <= {STARVE_W{1'b0}};
      starve_reg       <= 1'b0;
    end else begin
      starve_reg <= 1'b0;
      if (!load_blocked) begin
        starve_count_reg <= {STARVE_W{1'b0}};
      end else if (starve_count_reg == STARVE_LIMIT[STARVE_W-1:0] - 1'b1) begin
        starve_count_reg <= {STARVE_W{1'b0}};
        starve_reg       <= 1'b1;
      end else begin
        starve_count_reg <= starve_count_reg + 1'b1;
      end
    end
  end

  assign starve = starve_reg;

  // FILL EVENTS
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_valid_reg       <= 1'b0;
      fill_mshr_reg        <= 4'd0;
      fill_error_reg       <= 1'b0;
      fill_error_event_reg <= 1'b0;
    end else begin
      fill_valid_reg       <= fill_pulse;
      fill_error_reg       <= fill_pulse_error;
      fill_error_event_reg <= fill_pulse_error && mshr_install_dirty;
      if (fill_pulse) begin
        fill_mshr_reg <= job_mshr_reg;
      end
    end
  end

  assign fill_valid       = fill_valid_reg;
  assign fill_mshr        = fill_mshr_reg;
  assign fill_error       = fill_error_reg;
  assign fill_error_event = fill_error_event_reg;
  assign job_idle         = job_state_reg == J_IDLE && !capture_pending_reg;

endmodule
