// Store queue: circular entries, load search, in-order drain with word merging.
`include "ooe_defs.vh"

module ooe_store_queue #(
    parameter NUM_TAGS = 16
) (
    input wire clk,
    input wire rst_n,

    // ALLOCATION AND CHECKPOINTS
    input  wire [              2:0] alloc_count,
    input  wire                     ckpt_take_valid,
    input  wire [  `OOE_CKPT_W-1:0] ckpt_take_id,
    output wire [`OOE_SQ_IDX_W-1:0] tail,
    output wire [  `OOE_SQ_IDX_W:0] free_count,

    // RECOVERY AND COMMIT
    input  wire                   flush_valid,
    input  wire                   kill_valid,
    input  wire [`OOE_CKPT_W-1:0] kill_ckpt,
    input  wire [            2:0] commit_count,
    output wire                   sq_drained,

    // WRITE PORTS, store pipe then atomic unit
    input wire [                1:0] write_valid,
    input wire [2*`OOE_SQ_IDX_W-1:0] write_idx,
    input wire [ 2*`OOE_PADDR_W-1:0] write_addr,
    input wire [    2*`OOE_XLEN-1:0] write_data,
    input wire [               15:0] write_mask,
    input wire [                3:0] write_size,
    input wire [                1:0] write_write,
    input wire [     2*NUM_TAGS-1:0] write_vector,

    // TAG BROADCAST
    input wire [NUM_TAGS-1:0] tag_clear,
    input wire [NUM_TAGS-1:0] tag_misspeculate,
    input wire [         1:0] write_data_wait,

    // LOAD SEARCH, DC1
    input  wire [ `OOE_PADDR_W-4:0] search_word,
    input  wire [              7:0] search_mask,
    input  wire [`OOE_SQ_IDX_W-1:0] search_sq,
    input  wire                     search_sq_full,
    input  wire                     search_none,
    output wire                     search_hit,
    output wire                     search_full,
    output wire [`OOE_SQ_IDX_W-1:0] search_idx,
    output wire [    `OOE_XLEN-1:0] search_data,

    // STATE FOR LOAD-QUEUE WAKEUP
    output wire [`OOE_SQ_IDX_W-1:0] head,
    output wire [`OOE_SQ_DEPTH-1:0] addr_pending,
    output wire                     release_event,
    output wire                     full_next,

    // FORWARDING GATE, entry vector empty at the start of the cycle
    output wire [`OOE_SQ_DEPTH-1:0] vector_empty,
    // ENTRIES EMPTIED BY A KILL OR FLUSH, a cycle later
    output wire [`OOE_SQ_DEPTH-1:0] kill_sq_mask,

    // DATA CACHE STORE PORT
    output wire                    dc_store_valid,
    input  wire                    dc_store_ready,
    output wire [`OOE_PADDR_W-1:0] dc_store_addr,
    output wire [   `OOE_XLEN-1:0] dc_store_data,
    output wire [             7:0] dc_store_mask,

    // TRACE WINDOW
    output wire [`OOE_WIDTH*`OOE_PADDR_W-1:0] sq_window_addr,
    output wire [           `OOE_WIDTH*2-1:0] sq_window_size,
    output wire [   `OOE_WIDTH*`OOE_XLEN-1:0] sq_window_data,
    output wire [             `OOE_WIDTH-1:0] sq_window_write
);

  localparam DEPTH = `OOE_SQ_DEPTH;
  localparam IDX_W = `OOE_SQ_IDX_W;
  localparam PTR_W = `OOE_SQ_IDX_W + 1;
  localparam WORD_W = `OOE_PADDR_W - 3;

  // POINTERS, each with a wrap bit: release <= sent <= picked <= commit <= tail
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] sent_reg;
  reg [PTR_W-1:0] pick_reg;
  reg [PTR_W-1:0] commit_reg;
  reg [PTR_W-1:0] tail_reg;
  reg [PTR_W-1:0] snap_reg[0:`OOE_NUM_CKPT-1];

  // ENTRIES
  reg [DEPTH-1:0] addr_valid_reg;
  reg [DEPTH-1:0] data_wait_reg;  // address known, data still to come from the atomic unit
  reg [DEPTH-1:0] write_reg;
  reg [WORD_W-1:0] word_reg[0:DEPTH-1];
  reg [2:0] offset_reg[0:DEPTH-1];
  reg [`OOE_XLEN-1:0] data_reg[0:DEPTH-1];  // byte lanes of the 64-bit word
  reg [7:0] mask_reg[0:DEPTH-1];
  reg [1:0] size_reg[0:DEPTH-1];
  reg [NUM_TAGS-1:0] vector_reg[0:DEPTH-1];  // tags the store depends on

  // ENTRY FIELDS AS BUSES
  wire [DEPTH*WORD_W-1:0] entry_word;
  wire [DEPTH*3-1:0] entry_offset;
  wire [DEPTH*`OOE_XLEN-1:0] entry_data;
  wire [DEPTH*8-1:0] entry_mask;
  wire [DEPTH*2-1:0] entry_size;

  genvar f;
  generate
    for (f = 0; f < DEPTH; f = f + 1) begin : g_entry_bus
      assign entry_word[f*WORD_W+:WORD_W] = word_reg[f];
      assign entry_offset[f*3+:3] = offset_reg[f];
      assign entry_data[f*`OOE_XLEN+:`OOE_XLEN] = data_reg[f];
      assign entry_mask[f*8+:8] = mask_reg[f];
      assign entry_size[f*2+:2] = size_reg[f];
    end
  endgenerate

  // DRAIN REGISTER
  reg drain_valid_reg;
  reg [WORD_W-1:0] drain_word_reg;
  reg [`OOE_XLEN-1:0] drain_data_reg;
  reg [7:0] drain_mask_reg;

  wire alloc_live = !flush_valid && !kill_valid;
  wire [PTR_W-1:0] tail_alloc = tail_reg + {{(PTR_W - 3) {1'b0}}, alloc_count};
  wire [PTR_W-1:0] commit_next = commit_reg + {{(PTR_W - 3) {1'b0}}, commit_count};
  wire [IDX_W:0] count_now = tail_reg - head_reg;

  // DRAIN GROUP, consecutive committed stores to the word at the pick pointer
  wire [IDX_W:0] committed_left = commit_reg - pick_reg;
  wire [2:0] group_size;
  wire [WORD_W-1:0] group_word;
  wire [`OOE_XLEN-1:0] group_data;
  wire [7:0] group_mask;

  // The three read-only modules are placed as units of their own, so they are
  // sized from the defines alone and declare no parameters. The synthesis
  // front end writes every parameter and local parameter of a black box onto
  // its instance, and the timing step cannot read such an instance.
  ooe_sq_drain_merge u_drain_merge (
      .entry_word    (entry_word),
      .entry_mask    (entry_mask),
      .entry_data    (entry_data),
      .pick          (pick_reg[IDX_W-1:0]),
      .committed_left(committed_left),
      .group_size    (group_size),
      .group_word    (group_word),
      .group_data    (group_data),
      .group_mask    (group_mask)
  );

  wire load_slot = !drain_valid_reg || dc_store_ready;
  wire group_take = load_slot && (group_size != 3'd0);
  wire group_send = group_take && (group_mask != 8'd0);
  wire [PTR_W-1:0] pick_next = group_take ? pick_reg + {{(PTR_W - 3) {1'b0}}, group_size} : pick_reg;

  // failed SCs carry no bytes and are retired without a cache write
  reg [PTR_W-1:0] sent_next;
  always @(*) begin
    sent_next = sent_reg;
    if (load_slot) sent_next = pick_reg;
    if (group_take && !group_send) sent_next = pick_next;
  end

  reg [PTR_W-1:0] tail_next;
  always @(*) begin
    if (flush_valid) tail_next = commit_next;
    else if (kill_valid) tail_next = snap_reg[kill_ckpt];
    else tail_next = tail_alloc;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg   <= {PTR_W{1'b0}};
      sent_reg   <= {PTR_W{1'b0}};
      pick_reg   <= {PTR_W{1'b0}};
      commit_reg <= {PTR_W{1'b0}};
      tail_reg   <= {PTR_W{1'b0}};
    end else begin
      head_reg   <= sent_reg;
      sent_reg   <= sent_next;
      pick_reg   <= pick_next;
      commit_reg <= commit_next;
      tail_reg   <= tail_next;
    end
  end

  integer c;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < `OOE_NUM_CKPT; c = c + 1) snap_reg[c] <= {PTR_W{1'b0}};
    end else if (ckpt_take_valid && alloc_live) begin
      snap_reg[ckpt_take_id] <= tail_alloc;
    end
  end

  // drain register holds its word until the cache takes it
  always @(posedge clk) begin
    if (!rst_n) begin
      drain_valid_reg <= 1'b0;
    end else if (load_slot) begin
      drain_valid_reg <= group_send;
    end
  end

  always @(posedge clk) begin
    if (group_send) begin
      drain_word_reg <= group_word;
      drain_data_reg <= group_data;
      drain_mask_reg <= group_mask;
    end
  end

  assign dc_store_valid = drain_valid_reg;
  assign dc_store_addr  = {drain_word_reg, 3'b000};
  assign dc_store_data  = drain_data_reg;
  assign dc_store_mask  = drain_mask_reg;

  // ENTRY WRITES
  integer e, p, v, x, m;
  reg [DEPTH-1:0] is_alloc;
  always @(*) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      is_alloc[e] = alloc_live &&
          ({1'b0, e[IDX_W-1:0] - tail_reg[IDX_W-1:0]} < {{(IDX_W - 2) {1'b0}}, alloc_count});
    end
  end

  // A valid entry whose store holds a misspeculating tag loses its address, and the
  // store's reissue writes it again.
  reg [DEPTH-1:0] valid_vec;
  reg [DEPTH-1:0] invalidate;
  always @(*) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      invalidate[e] = valid_vec[e] && |(vector_reg[e] & tag_misspeculate);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      addr_valid_reg <= {DEPTH{1'b0}};
    end else begin
      for (v = 0; v < DEPTH; v = v + 1) begin
        if (is_alloc[v]) addr_valid_reg[v] <= 1'b0;
        else if (write_valid[0] && write_idx[0+:IDX_W] == v[IDX_W-1:0]) addr_valid_reg[v] <= 1'b1;
        else if (write_valid[1] && write_idx[IDX_W+:IDX_W] == v[IDX_W-1:0])
          addr_valid_reg[v] <= 1'b1;
        else if (invalidate[v]) addr_valid_reg[v] <= 1'b0;
      end
    end
  end

  // ENTRY VECTORS, loaded on allocation and write, and when a held column clears
  reg [NUM_TAGS-1:0] vector_next[0:DEPTH-1];
  reg [DEPTH-1:0] vector_enable;
  always @(*) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      vector_next[e]   = vector_reg[e] & ~tag_clear;
      vector_enable[e] = is_alloc[e] || |(vector_reg[e] & tag_clear);
      if (is_alloc[e]) vector_next[e] = {NUM_TAGS{1'b0}};
      for (p = 0; p < 2; p = p + 1) begin
        if (write_valid[p] && write_idx[p*IDX_W+:IDX_W] == e[IDX_W-1:0]) begin
          vector_next[e]   = write_vector[p*NUM_TAGS+:NUM_TAGS] & ~tag_clear;
          vector_enable[e] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (x = 0; x < DEPTH; x = x + 1) begin
      if (vector_enable[x]) vector_reg[x] <= vector_next[x];
    end
  end

  always @(posedge clk) begin
    for (x = 0; x < DEPTH; x = x + 1) begin
      for (p = 0; p < 2; p = p + 1) begin
        if (write_valid[p] && write_idx[p*IDX_W+:IDX_W] == x[IDX_W-1:0]) begin
          word_reg[x]   <= write_addr[p*`OOE_PADDR_W+3+:WORD_W];
          offset_reg[x] <= write_addr[p*`OOE_PADDR_W+:3];
          data_reg[x]   <= write_data[p*`OOE_XLEN+:`OOE_XLEN];
          mask_reg[x]   <= write_mask[p*8+:8];
          size_reg[x]   <= write_size[p*2+:2];
          write_reg[x]  <= write_write[p];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (x = 0; x < DEPTH; x = x + 1) begin
      for (p = 0; p < 2; p = p + 1) begin
        if (write_valid[p] && write_idx[p*IDX_W+:IDX_W] == x[IDX_W-1:0])
          data_wait_reg[x] <= write_data_wait[p];
      end
    end
  end

  // POSITIONS RELATIVE TO THE RELEASE HEAD
  reg [DEPTH-1:0] noaddr_vec;
  always @(*) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      valid_vec[e]  = {1'b0, e[IDX_W-1:0] - head_reg[IDX_W-1:0]} < count_now;
      noaddr_vec[e] = valid_vec[e] && !addr_valid_reg[e];
    end
  end

  // SEARCH, youngest older overlapping store
  ooe_sq_forward u_forward (
      .head            (head_reg[IDX_W-1:0]),
      .entry_valid     (valid_vec),
      .entry_addr_valid(addr_valid_reg),
      .entry_data_wait (data_wait_reg),
      .entry_word      (entry_word),
      .entry_mask      (entry_mask),
      .entry_data      (entry_data),
      .search_word     (search_word),
      .search_mask     (search_mask),
      .search_sq       (search_sq),
      .search_sq_full  (search_sq_full),
      .search_none     (search_none),
      .search_hit      (search_hit),
      .search_full     (search_full),
      .search_idx      (search_idx),
      .search_data     (search_data)
  );

  // STATE OUTPUTS
  wire [IDX_W:0] count_next = tail_next - sent_reg;

  assign tail          = tail_reg[IDX_W-1:0];
  assign free_count    = DEPTH[IDX_W:0] - count_now;
  assign head          = head_reg[IDX_W-1:0];
  assign addr_pending  = noaddr_vec;
  assign release_event = sent_reg != head_reg;
  assign full_next     = count_next == DEPTH[IDX_W:0];
  assign sq_drained    = head_reg == commit_reg;

  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_vector_empty
      assign vector_empty[g] = ~|vector_reg[g];
    end
  endgenerate
  // KILL MASK, entries between the restored tail and the old tail
  wire [  IDX_W:0] emptied_count = tail_reg - tail_next;
  reg  [DEPTH-1:0] emptied_vec;
  reg  [DEPTH-1:0] kill_sq_mask_reg;
  always @(*) begin
    for (m = 0; m < DEPTH; m = m + 1) begin
      emptied_vec[m] = (flush_valid || kill_valid) &&
          ({1'b0, m[IDX_W-1:0] - tail_next[IDX_W-1:0]} < emptied_count);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) kill_sq_mask_reg <= {DEPTH{1'b0}};
    else if (flush_valid || kill_valid || (|kill_sq_mask_reg)) kill_sq_mask_reg <= emptied_vec;
  end

  assign kill_sq_mask = kill_sq_mask_reg;

  // TRACE WINDOW, oldest uncommitted entries
  ooe_sq_window u_window (
      .entry_word     (entry_word),
      .entry_offset   (entry_offset),
      .entry_size     (entry_size),
      .entry_data     (entry_data),
      .entry_write    (write_reg),
      .commit         (commit_reg[IDX_W-1:0]),
      .sq_window_addr (sq_window_addr),
      .sq_window_size (sq_window_size),
      .sq_window_data (sq_window_data),
      .sq_window_write(sq_window_write)
  );

endmodule
