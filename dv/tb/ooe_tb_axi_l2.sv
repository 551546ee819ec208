`include "ooe_defs.vh"

module ooe_tb_axi_l2 #(
    parameter int NUM_MSHRS = 8
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        s_axi_arvalid,
    output logic                        s_axi_arready,
    input  logic [`OOE_AXI_ID_W-1:0]    s_axi_arid,
    input  logic [`OOE_AXI_ADDR_W-1:0]  s_axi_araddr,
    input  logic [7:0]                  s_axi_arlen,
    input  logic [2:0]                  s_axi_arsize,
    input  logic [1:0]                  s_axi_arburst,
    output logic                        s_axi_rvalid,
    input  logic                        s_axi_rready,
    output logic [`OOE_AXI_ID_W-1:0]    s_axi_rid,
    output logic [`OOE_AXI_DATA_W-1:0]  s_axi_rdata,
    output logic [1:0]                  s_axi_rresp,
    output logic                        s_axi_rlast,
    input  logic                        s_axi_awvalid,
    output logic                        s_axi_awready,
    input  logic [`OOE_AXI_ID_W-1:0]    s_axi_awid,
    input  logic [`OOE_AXI_ADDR_W-1:0]  s_axi_awaddr,
    input  logic [7:0]                  s_axi_awlen,
    input  logic [2:0]                  s_axi_awsize,
    input  logic [1:0]                  s_axi_awburst,
    input  logic                        s_axi_wvalid,
    output logic                        s_axi_wready,
    input  logic [`OOE_AXI_DATA_W-1:0]  s_axi_wdata,
    input  logic [`OOE_AXI_STRB_W-1:0]  s_axi_wstrb,
    input  logic                        s_axi_wlast,
    output logic                        s_axi_bvalid,
    input  logic                        s_axi_bready,
    output logic [`OOE_AXI_ID_W-1:0]    s_axi_bid,
    output logic [1:0]                  s_axi_bresp
);
  import ooe_tb_pkg::*;

  localparam int BEATS = 4;
  localparam int WRITE_IDS = `OOE_DC_WBB_DEPTH;

  typedef struct {
    logic [4:0]  id;
    logic [63:0] addr;  // next beat address
    int          beat;
    longint      ready_cycle;
    bit          error;
  } read_t;

  typedef struct {
    logic [4:0]  id;
    logic [63:0] addr;
    longint      ready_cycle;
    bit          error;
  } write_t;

  // MODES
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned write_latency_min;  // write responses, the read range unless given
  int unsigned write_latency_max;
  int unsigned ready_percent;  // chance of each ready being high
  int unsigned error_permille;  // random error responses per transaction
  bit          log_transfers;
  logic [63:0] error_line;  // scripted error line, all ones for none
  logic [63:0] write_error_line;  // scripted for writebacks only

  initial begin
    if (!$value$plusargs("l2_lat_min=%d", latency_min)) latency_min = 2;
    if (!$value$plusargs("l2_lat_max=%d", latency_max)) latency_max = 40;
    if (!$value$plusargs("l2_write_lat_min=%d", write_latency_min)) write_latency_min = latency_min;
    if (!$value$plusargs("l2_write_lat_max=%d", write_latency_max)) write_latency_max = latency_max;
    if (!$value$plusargs("l2_ready=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("l2_error_rate=%d", error_permille)) error_permille = 0;
    if (!$value$plusargs("l2_error_line=%h", error_line)) error_line = '1;
    if (!$value$plusargs("l2_write_error_line=%h", write_error_line)) write_error_line = '1;
    log_transfers = $test$plusargs("axi_log");
  end

  // OUTSTANDING TRANSACTIONS
  read_t  reads [$];
  write_t writes_waiting_data [$];  // address accepted, data not complete
  write_t writes_done [$];  // data written, response not sent
  logic [`OOE_AXI_DATA_W-1:0] write_beats [$];
  int     current_read;  // index in reads of the beat on the bus, or -1
  int     current_write;
  longint read_count;
  longint write_count;

  function automatic int latency();
    return int'(latency_min + ($urandom % (latency_max - latency_min + 1)));
  endfunction

  function automatic int write_latency();
    return int'(write_latency_min + ($urandom % (write_latency_max - write_latency_min + 1)));
  endfunction

  function automatic bit random_ready();
    return ($urandom % 100) < ready_percent;
  endfunction

  function automatic bit pick_error(logic [63:0] line);
    if (!in_ram(line, 64)) return 1;
    if (line == {error_line[63:6], 6'b0}) return 1;
    return error_permille != 0 && ($urandom % 1000) < error_permille;
  endfunction

  function automatic bit line_read_outstanding(logic [63:0] line);
    foreach (reads[i]) if ({reads[i].addr[63:6], 6'b0} == line) return 1;
    return 0;
  endfunction

  function automatic bit line_write_outstanding(logic [63:0] line);
    foreach (writes_waiting_data[i]) if (writes_waiting_data[i].addr == line) return 1;
    foreach (writes_done[i]) if (writes_done[i].addr == line) return 1;
    return 0;
  endfunction

  function automatic logic [127:0] read_beat(logic [63:0] addr);
    logic [127:0] data;
    for (int i = 0; i < 16; i++) data[8*i+:8] = in_ram(addr + 64'(i), 1) ?
        l2_read_byte(addr + 64'(i)) : 8'hEE;
    return data;
  endfunction

  // Applies a finished write burst to the shared image.
  function automatic void commit_write(write_t write);
    for (int beat = 0; beat < BEATS; beat++)
      for (int i = 0; i < 16; i++)
        if (!write.error)
          l2_mem[24'(write.addr - RAM_BASE + 64'(16 * beat + i))] = write_beats[beat][8*i+:8];
    for (int beat = 0; beat < BEATS; beat++) void'(write_beats.pop_front());
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
      writes_waiting_data.delete();
      writes_done.delete();
      write_beats.delete();
      current_read = -1;
      current_write = -1;
      s_axi_arready <= 0;
      s_axi_awready <= 0;
      s_axi_wready <= 0;
      s_axi_rvalid <= 0;
      s_axi_bvalid <= 0;
      s_axi_rid <= '0;
      s_axi_rdata <= '0;
      s_axi_rresp <= '0;
      s_axi_rlast <= 0;
      s_axi_bid <= '0;
      s_axi_bresp <= '0;
    end else begin
      // A burst that completes frees its ID for an address in the same cycle.
      if (s_axi_rvalid && s_axi_rready) begin
        if (log_transfers)
          $display("axi %0d: R id %0d addr %h beat %0d data %h", tb_cycle, s_axi_rid,
                   reads[current_read].addr, reads[current_read].beat, s_axi_rdata);
        reads[current_read].beat++;
        reads[current_read].addr = {reads[current_read].addr[63:6],
                                    reads[current_read].addr[5:0] + 6'd16};
        if (reads[current_read].beat == BEATS) reads.delete(current_read);
        current_read = -1;
      end
      // READ ADDRESS
      if (s_axi_arvalid && s_axi_arready) begin
        read_t read;
        logic [63:0] line;
        line = {24'b0, s_axi_araddr[39:6], 6'b0};
        if (s_axi_arlen != 8'd3 || s_axi_arsize != 3'd4 || s_axi_arburst != `OOE_AXI_BURST_WRAP ||
            s_axi_araddr[3:0] != 0)
          tb_error($sformatf("AXI read %h: len %0d size %0d burst %0d", s_axi_araddr,
                             s_axi_arlen, s_axi_arsize, s_axi_arburst));
        if (s_axi_arid >= NUM_MSHRS) tb_error($sformatf("AXI arid %0d out of range", s_axi_arid));
        foreach (reads[i])
          if (reads[i].id == s_axi_arid)
            tb_error($sformatf("AXI arid %0d reused while outstanding", s_axi_arid));
        if (line_read_outstanding(line))
          tb_error($sformatf("AXI second read of line %h outstanding", line));
        if (line_write_outstanding(line))
          tb_error($sformatf("AXI read of line %h before its write response", line));
        read.id = s_axi_arid;
        read.addr = {24'b0, s_axi_araddr};
        read.beat = 0;
        read.ready_cycle = tb_cycle + latency();
        read.error = pick_error(line);
        if (read.error) begin
          l2_error_lines[line] = 1;
          l2_read_errors++;
        end
        reads.push_back(read);
        read_count++;
        if (log_transfers) $display("axi %0d: AR id %0d addr %h", tb_cycle, read.id, read.addr);
      end

      // READ DATA, any ready burst, beats of different IDs interleaved
      if (current_read < 0) begin
        int candidates [$];
        candidates.delete();
        foreach (reads[i]) if (reads[i].ready_cycle <= tb_cycle) candidates.push_back(i);
        if (candidates.size() != 0 && random_ready()) begin
          current_read = candidates[$urandom % candidates.size()];
          s_axi_rvalid <= 1;
          s_axi_rid <= reads[current_read].id;
          s_axi_rdata <= read_beat(reads[current_read].addr);
          s_axi_rresp <= reads[current_read].error ? (in_ram(reads[current_read].addr, 1) ?
                         `OOE_AXI_RESP_SLVERR : `OOE_AXI_RESP_DECERR) : `OOE_AXI_RESP_OKAY;
          s_axi_rlast <= reads[current_read].beat == BEATS - 1;
        end else begin
          s_axi_rvalid <= 0;
        end
      end

      // WRITE ADDRESS AND DATA
      if (s_axi_awvalid && s_axi_awready) begin
        write_t write;
        logic [63:0] line;
        line = {24'b0, s_axi_awaddr};
        if (s_axi_awlen != 8'd3 || s_axi_awsize != 3'd4 || s_axi_awburst != `OOE_AXI_BURST_INCR ||
            s_axi_awaddr[5:0] != 0)
          tb_error($sformatf("AXI write %h: len %0d size %0d burst %0d", s_axi_awaddr,
                             s_axi_awlen, s_axi_awsize, s_axi_awburst));
        if (s_axi_awid >= WRITE_IDS) tb_error($sformatf("AXI awid %0d out of range", s_axi_awid));
        // a response at this edge frees its ID, as a last read beat does
        foreach (writes_waiting_data[i])
          if (writes_waiting_data[i].id == s_axi_awid)
            tb_error($sformatf("AXI awid %0d reused while outstanding", s_axi_awid));
        foreach (writes_done[i])
          if (writes_done[i].id == s_axi_awid && !(s_axi_bvalid && s_axi_bready && i == current_write))
            tb_error($sformatf("AXI awid %0d reused while outstanding", s_axi_awid));
        if (line_read_outstanding(line))
          tb_error($sformatf("AXI write of line %h with a read outstanding", line));
        write.id = s_axi_awid;
        write.addr = line;
        write.error = pick_error(line) || line == {write_error_line[63:6], 6'b0};
        writes_waiting_data.push_back(write);
        if (log_transfers) $display("axi %0d: AW id %0d addr %h", tb_cycle, write.id, write.addr);
        write_count++;
      end
      if (s_axi_wvalid && s_axi_wready) begin
        if (s_axi_wstrb != '1) tb_error("AXI write strobes not all ones");
        write_beats.push_back(s_axi_wdata);
        if (s_axi_wlast != (write_beats.size() % BEATS == 0))
          tb_error("AXI wlast not on the fourth beat");
      end
      while (writes_waiting_data.size() != 0 && write_beats.size() >= BEATS) begin
        write_t write;
        write = writes_waiting_data.pop_front();
        commit_write(write);
        if (write.error) l2_write_errors++;
        write.ready_cycle = tb_cycle + write_latency();
        writes_done.push_back(write);
      end

      // WRITE RESPONSE
      if (s_axi_bvalid && s_axi_bready) begin
        if (log_transfers) $display("axi %0d: B id %0d", tb_cycle, s_axi_bid);
        writes_done.delete(current_write);
        current_write = -1;
      end
      if (current_write < 0) begin
        int candidates [$];
        candidates.delete();
        foreach (writes_done[i]) if (writes_done[i].ready_cycle <= tb_cycle) candidates.push_back(i);
        if (candidates.size() != 0 && random_ready()) begin
          current_write = candidates[$urandom % candidates.size()];
          s_axi_bvalid <= 1;
          s_axi_bid <= writes_done[current_write].id;
          s_axi_bresp <= writes_done[current_write].error ? `OOE_AXI_RESP_SLVERR :
                         `OOE_AXI_RESP_OKAY;
        end else begin
          s_axi_bvalid <= 0;
        end
      end

      s_axi_arready <= random_ready();
      s_axi_awready <= random_ready();
      s_axi_wready <= random_ready();
    end
  end

  function automatic void dump();
    $display("l2: rvalid %0d rready %0d bvalid %0d bready %0d arvalid %0d awvalid %0d wvalid %0d, %0d write beats buffered",
             s_axi_rvalid, s_axi_rready, s_axi_bvalid, s_axi_bready, s_axi_arvalid, s_axi_awvalid,
             s_axi_wvalid, write_beats.size());
    foreach (reads[i])
      $display("l2: read id %0d addr %h beat %0d ready at %0d", reads[i].id, reads[i].addr,
               reads[i].beat, reads[i].ready_cycle);
    foreach (writes_waiting_data[i])
      $display("l2: write id %0d addr %h waiting for data", writes_waiting_data[i].id,
               writes_waiting_data[i].addr);
    foreach (writes_done[i])
      $display("l2: write id %0d addr %h waiting for bready", writes_done[i].id,
               writes_done[i].addr);
  endfunction

  function automatic int outstanding();
    return reads.size() + writes_waiting_data.size() + writes_done.size();
  endfunction

endmodule
