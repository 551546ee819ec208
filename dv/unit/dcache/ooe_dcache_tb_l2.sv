// AXI4 L2 model for the data-cache testbench, with random timing and errors.
module ooe_dcache_tb_l2
  import ooe_dcache_tb_pkg::*;
#(
    parameter int NUM_READ_IDS = 8,
    parameter longint unsigned SEED = 1
) (
    input logic clk,
    input logic rst_n,

    // KNOBS
    input int ready_pct,
    input int beat_pct,
    input int read_delay_min,
    input int read_delay_max,
    input int write_delay_min,
    input int write_delay_max,
    input int read_error_pct,
    input int write_error_pct,

    // AXI4 SLAVE
    input  logic         s_axi_arvalid,
    output logic         s_axi_arready,
    input  logic [  4:0] s_axi_arid,
    input  logic [ 39:0] s_axi_araddr,
    input  logic [  7:0] s_axi_arlen,
    input  logic [  2:0] s_axi_arsize,
    input  logic [  1:0] s_axi_arburst,
    output logic         s_axi_rvalid,
    input  logic         s_axi_rready,
    output logic [  4:0] s_axi_rid,
    output logic [127:0] s_axi_rdata,
    output logic [  1:0] s_axi_rresp,
    output logic         s_axi_rlast,
    input  logic         s_axi_awvalid,
    output logic         s_axi_awready,
    input  logic [  4:0] s_axi_awid,
    input  logic [ 39:0] s_axi_awaddr,
    input  logic [  7:0] s_axi_awlen,
    input  logic [  2:0] s_axi_awsize,
    input  logic [  1:0] s_axi_awburst,
    input  logic         s_axi_wvalid,
    output logic         s_axi_wready,
    input  logic [127:0] s_axi_wdata,
    input  logic [ 15:0] s_axi_wstrb,
    input  logic         s_axi_wlast,
    output logic         s_axi_bvalid,
    input  logic         s_axi_bready,
    output logic [  4:0] s_axi_bid,
    output logic [  1:0] s_axi_bresp
);

  typedef struct {
    int              id;
    longint unsigned line;
    int              first;
    int              sent;
    int              error_beat;
    longint          ready_cycle;
  } read_t;

  typedef struct {
    int              id;
    longint unsigned line;
  } address_t;

  typedef struct {
    int              id;
    longint unsigned line;
    bit              error;
    longint          ready_cycle;
  } response_t;

  // MEMORY
  byte unsigned            memory             [longint unsigned];

  // TRANSACTIONS
  read_t                   reads              [           $];
  address_t                write_addresses    [           $];
  logic            [127:0] write_beats        [           $];
  logic                    write_lasts        [           $];
  response_t               responses          [           $];
  int                      pending_writes     [longint unsigned];
  longint                  last_response      [longint unsigned];
  int                      presented_read;
  int                      presented_response;

  // RESULTS READ BY THE TESTBENCH
  bit                      last_read_error    [NUM_READ_IDS];
  longint unsigned         last_read_line     [NUM_READ_IDS];
  bit                      read_complete      [NUM_READ_IDS];
  int                      errors;
  int                      ar_count;
  int                      aw_count;
  int                      read_error_count;
  int                      write_error_count;
  int                      raw_count;
  int                      interleave_count;
  int                      reorder_count;
  longint                  cycle;
  longint unsigned         rng_state;

  function automatic int unsigned random_u32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[47:16];
  endfunction

  function automatic int random_range(int low, int high);
    if (high <= low) return low;
    return low + int'(random_u32() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(random_u32() % 100) < percent;
  endfunction

  function automatic byte unsigned read_byte(longint unsigned address);
    if (memory.exists(address)) return memory[address];
    return init_byte(address);
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("L2 ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic bit line_read_pending(longint unsigned line);
    foreach (reads[i]) if (reads[i].line == line) return 1;
    return 0;
  endfunction

  initial begin
    longint unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = SEED;
    rng_state = (seed + 64'd1000) * 64'h2545F4914F6CDD1D + 64'h1234567;
    errors = 0;
    ar_count = 0;
    aw_count = 0;
    read_error_count = 0;
    write_error_count = 0;
    raw_count = 0;
    interleave_count = 0;
    reorder_count = 0;
    cycle = 0;
    for (int i = 0; i < NUM_READ_IDS; i++) begin
      last_read_error[i] = 0;
      last_read_line[i]  = 0;
      read_complete[i]   = 0;
    end
  end

  // MAIN PROCESS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      reads.delete();
      write_addresses.delete();
      write_beats.delete();
      write_lasts.delete();
      responses.delete();
      pending_writes.delete();
      presented_read = -1;
      presented_response = -1;
      for (int i = 0; i < NUM_READ_IDS; i++) read_complete[i] = 0;
      s_axi_arready <= 1'b0;
      s_axi_awready <= 1'b0;
      s_axi_wready  <= 1'b0;
      s_axi_rvalid  <= 1'b0;
      s_axi_bvalid  <= 1'b0;
    end else begin
      // READ ADDRESS
      if (s_axi_arvalid && s_axi_arready) begin
        read_t request;
        longint unsigned line;
        line = longint'(s_axi_araddr) >> 6;
        ar_count++;
        if (s_axi_arlen != 8'd3 || s_axi_arsize != 3'd4 || s_axi_arburst != 2'b10)
          fail("read burst is not a 4-beat WRAP of 16 bytes");
        if (s_axi_araddr[3:0] != 4'd0) fail("read address not 16-byte aligned");
        if (int'(s_axi_arid) >= NUM_READ_IDS)
          fail($sformatf("read id %0d out of range", s_axi_arid));
        foreach (reads[i])
        if (reads[i].id == int'(s_axi_arid)) fail("read id reused while outstanding");
        if (line_read_pending(line)) fail($sformatf("second read of line %h", line));
        if (pending_writes.exists(line) && pending_writes[line] > 0)
          fail($sformatf("read of line %h overtakes its writeback", line));
        if (last_response.exists(line) && cycle - last_response[line] < 64) raw_count++;
        request.id = int'(s_axi_arid);
        request.line = line;
        request.first = int'(s_axi_araddr[5:4]);
        request.sent = 0;
        request.error_beat = chance(read_error_pct) ? random_range(0, 3) : -1;
        request.ready_cycle = cycle + random_range(read_delay_min, read_delay_max);
        if (reads.size() > 0 && request.ready_cycle < reads[reads.size()-1].ready_cycle)
          reorder_count++;
        reads.push_back(request);
      end

      // READ DATA
      if (s_axi_rvalid && s_axi_rready) begin
        int index;
        index = presented_read;
        reads[index].sent++;
        if (reads[index].sent == 4) begin
          last_read_error[reads[index].id] = reads[index].error_beat >= 0;
          last_read_line[reads[index].id]  = reads[index].line;
          read_complete[reads[index].id]   = 1;
          if (reads[index].error_beat >= 0) read_error_count++;
          reads.delete(index);
        end
        presented_read = -1;
      end
      if (presented_read < 0) begin
        int candidates[$];
        candidates.delete();
        foreach (reads[i]) if (reads[i].ready_cycle <= cycle) candidates.push_back(i);
        if (candidates.size() > 0 && chance(beat_pct)) begin
          int index;
          longint unsigned base;
          logic [127:0] data;
          index = candidates[random_range(0, candidates.size()-1)];
          foreach (reads[i]) if (i != index && reads[i].sent > 0) interleave_count++;
          base = (reads[index].line << 6) + longint'(((reads[index].first + reads[index].sent) % 4) * 16);
          for (int b = 0; b < 16; b++) data[b*8+:8] = read_byte(base + longint'(b));
          presented_read = index;
          s_axi_rvalid <= 1'b1;
          s_axi_rid    <= 5'(reads[index].id);
          s_axi_rdata  <= data;
          s_axi_rresp  <= (reads[index].sent == reads[index].error_beat) ? 2'b10 : 2'b00;
          s_axi_rlast  <= reads[index].sent == 3;
        end else begin
          s_axi_rvalid <= 1'b0;
        end
      end

      // WRITE ADDRESS AND DATA
      if (s_axi_awvalid && s_axi_awready) begin
        address_t request;
        request.id   = int'(s_axi_awid);
        request.line = longint'(s_axi_awaddr) >> 6;
        aw_count++;
        if (s_axi_awlen != 8'd3 || s_axi_awsize != 3'd4 || s_axi_awburst != 2'b01)
          fail("write burst is not a 4-beat INCR of 16 bytes");
        if (s_axi_awaddr[5:0] != 6'd0) fail("write address not line aligned");
        if (s_axi_awid >= 5'd4) fail("write id out of range");
        foreach (responses[i])
        if (responses[i].id == request.id) fail("write id reused while outstanding");
        foreach (write_addresses[i])
        if (write_addresses[i].id == request.id) fail("write id reused");
        if (line_read_pending(request.line)) fail("writeback of a line with a read outstanding");
        if (pending_writes.exists(request.line) && pending_writes[request.line] > 0)
          fail("two writebacks of one line outstanding");
        if (!pending_writes.exists(request.line)) pending_writes[request.line] = 0;
        pending_writes[request.line]++;
        write_addresses.push_back(request);
      end
      if (s_axi_wvalid && s_axi_wready) begin
        if (s_axi_wstrb != 16'hFFFF) fail("partial write strobe");
        write_beats.push_back(s_axi_wdata);
        write_lasts.push_back(s_axi_wlast);
      end
      if (write_addresses.size() > 0 && write_beats.size() >= 4) begin
        address_t  request;
        response_t response;
        request = write_addresses.pop_front();
        for (int beat = 0; beat < 4; beat++) begin
          logic [127:0] data;
          logic last;
          data = write_beats.pop_front();
          last = write_lasts.pop_front();
          if (last != (beat == 3)) fail("wlast on the wrong beat");
          for (int b = 0; b < 16; b++) memory[(request.line<<6)+longint'(beat*16+b)] = data[b*8+:8];
        end
        response.id = request.id;
        response.line = request.line;
        response.error = chance(write_error_pct);
        response.ready_cycle = cycle + random_range(write_delay_min, write_delay_max);
        responses.push_back(response);
      end

      // WRITE RESPONSE
      if (s_axi_bvalid && s_axi_bready) begin
        pending_writes[responses[presented_response].line]--;
        last_response[responses[presented_response].line] = cycle;
        if (responses[presented_response].error) write_error_count++;
        responses.delete(presented_response);
        presented_response = -1;
      end
      if (presented_response < 0) begin
        int candidates[$];
        candidates.delete();
        foreach (responses[i]) if (responses[i].ready_cycle <= cycle) candidates.push_back(i);
        if (candidates.size() > 0 && chance(beat_pct)) begin
          int index;
          index = candidates[random_range(0, candidates.size()-1)];
          presented_response = index;
          s_axi_bvalid <= 1'b1;
          s_axi_bid    <= 5'(responses[index].id);
          s_axi_bresp  <= responses[index].error ? 2'b10 : 2'b00;
        end else begin
          s_axi_bvalid <= 1'b0;
        end
      end

      s_axi_arready <= chance(ready_pct);
      s_axi_awready <= chance(ready_pct);
      s_axi_wready  <= chance(ready_pct);
    end
  end

endmodule
