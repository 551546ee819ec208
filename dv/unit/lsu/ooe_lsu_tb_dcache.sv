// Behavioural data cache for the load-store unit testbench.
`include "ooe_defs.vh"

module ooe_lsu_tb_dcache #(
    parameter NUM_MSHRS = 2,
    parameter MEM_BYTES = 4096
) (
    input wire clk,
    input wire rst_n,

    // LOAD PORT
    input  wire                        load_valid,
    input  wire [    `OOE_PADDR_W-1:0] load_addr,
    input  wire                        load_no_fill,
    output reg                         load_dc1_hit,
    output reg                         load_resp_valid,
    output reg  [`OOE_DC_STATUS_W-1:0] load_resp_status,
    output reg  [       `OOE_XLEN-1:0] load_resp_data,
    output reg  [                 3:0] load_resp_mshr,

    // STORE PORT
    input  wire                    store_valid,
    output reg                     store_ready,
    input  wire [`OOE_PADDR_W-1:0] store_addr,
    input  wire [   `OOE_XLEN-1:0] store_data,
    input  wire [             7:0] store_mask,

    // EVENTS
    output reg       fill_valid,
    output reg [3:0] fill_mshr,
    output reg       fill_error,
    output reg       mshr_free,
    output reg       starve
);

  localparam LINES = MEM_BYTES / `OOE_DC_LINE_BYTES;

  // KNOBS, set by the testbench
  int retry_percent = 0;
  int ready_percent = 100;
  int starve_percent = 0;
  int fill_delay_min = 4;
  int fill_delay_max = 12;
  bit store_hold = 1'b0;
  bit all_resident = 1'b0;

  // STATE
  byte unsigned mem[MEM_BYTES];
  bit resident[LINES];
  bit bad_line[LINES];
  bit mshr_busy[NUM_MSHRS];
  int mshr_line[NUM_MSHRS];
  int mshr_timer[NUM_MSHRS];
  int store_count;
  int load_count;
  int no_fill_misses;  // misses that retried instead of taking an MSHR

  // DC1 and DC2 of the model
  bit s1_valid;
  logic [1:0] s1_status;
  logic [63:0] s1_data;
  logic [3:0] s1_mshr;

  function automatic int line_of(input logic [`OOE_PADDR_W-1:0] addr);
    return int'(addr[11:6]);
  endfunction

  function automatic logic [63:0] read_word(input logic [`OOE_PADDR_W-1:0] addr);
    logic [63:0] word;
    int base = int'({addr[11:3], 3'b000});
    for (int b = 0; b < 8; b++) word[b*8+:8] = mem[base+b];
    return word;
  endfunction

  task automatic clear_lines();
    for (int l = 0; l < LINES; l++) begin
      resident[l] = all_resident;
      bad_line[l] = 1'b0;
    end
    for (int m = 0; m < NUM_MSHRS; m++) mshr_busy[m] = 1'b0;
  endtask

  always @(posedge clk) begin
    logic [1:0] status;
    logic [3:0] mshr;
    int line;
    int found;
    bit fired;

    if (!rst_n) begin
      s1_valid        <= 1'b0;
      load_dc1_hit    <= 1'b0;
      load_resp_valid <= 1'b0;
      fill_valid      <= 1'b0;
      mshr_free       <= 1'b0;
      starve          <= 1'b0;
      store_ready     <= 1'b0;
      for (int m = 0; m < NUM_MSHRS; m++) mshr_busy[m] = 1'b0;
    end else begin
      // DC2 response from DC1 state
      load_resp_valid  <= s1_valid;
      load_resp_status <= s1_status;
      load_resp_data   <= s1_data;
      load_resp_mshr   <= s1_mshr;

      // fills, one a cycle
      fired = 1'b0;
      fill_valid <= 1'b0;
      mshr_free  <= 1'b0;
      for (int m = 0; m < NUM_MSHRS; m++) begin
        if (mshr_busy[m]) begin
          if (mshr_timer[m] > 0) mshr_timer[m]--;
          else if (!fired) begin
            fired = 1'b1;
            fill_valid <= 1'b1;
            fill_mshr  <= 4'(m);
            fill_error <= bad_line[mshr_line[m]];
            mshr_free  <= 1'b1;
            if (!bad_line[mshr_line[m]]) resident[mshr_line[m]] = 1'b1;
            mshr_busy[m] = 1'b0;
          end
        end
      end

      // store port: an accepted store is visible to every later request
      if (store_valid && store_ready) begin
        for (int b = 0; b < 8; b++) begin
          if (store_mask[b]) mem[int'({store_addr[11:3], 3'b000})+b] = store_data[b*8+:8];
        end
        store_count++;
      end
      store_ready <= !store_hold && ($urandom_range(99) < ready_percent);
      starve <= $urandom_range(99) < starve_percent;

      // address stage request
      s1_valid <= load_valid;
      load_dc1_hit <= 1'b0;
      if (load_valid) begin
        load_count++;
        line  = line_of(load_addr);
        mshr  = 4'd0;
        found = -1;
        for (int m = 0; m < NUM_MSHRS; m++) if (mshr_busy[m] && mshr_line[m] == line) found = m;
        if ($urandom_range(99) < retry_percent) begin
          status = `OOE_DC_RETRY;
        end else if (resident[line]) begin
          status = `OOE_DC_HIT;
        end else if (found >= 0) begin
          status = `OOE_DC_MISS;
          mshr   = 4'(found);
        end else if (load_no_fill) begin
          status = `OOE_DC_RETRY;
          no_fill_misses++;
        end else begin
          status = `OOE_DC_FULL;
          for (int m = NUM_MSHRS - 1; m >= 0; m--) if (!mshr_busy[m]) found = m;
          if (found >= 0) begin
            status = `OOE_DC_MISS;
            mshr = 4'(found);
            mshr_busy[found] = 1'b1;
            mshr_line[found] = line;
            mshr_timer[found] = $urandom_range(fill_delay_max, fill_delay_min);
          end
        end
        s1_status <= status;
        s1_mshr <= mshr;
        s1_data <= read_word(load_addr);
        load_dc1_hit <= status == `OOE_DC_HIT;
      end
    end
  end

endmodule
