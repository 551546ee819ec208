// Port rules of the multi-port RAM wrapper, bound into every instance.
module ooe_ram_multiport_checker #(
    parameter DEPTH     = 24,
    parameter NUM_WRITE = 4,
    parameter NUM_READ  = 2,
    parameter ADDR_W    = 5
) (
    input wire                        clk,
    input wire [       NUM_WRITE-1:0] write_en,
    input wire [NUM_WRITE*ADDR_W-1:0] write_addr,
    input wire [        NUM_READ-1:0] read_en,
    input wire [ NUM_READ*ADDR_W-1:0] read_addr
);

  function automatic bit writes_distinct(input bit [NUM_WRITE-1:0] enable,
                                         input bit [NUM_WRITE*ADDR_W-1:0] addr);
    for (int first = 0; first < NUM_WRITE; first++) begin
      for (int second = first + 1; second < NUM_WRITE; second++) begin
        if (enable[first] && enable[second] &&
            (addr[first*ADDR_W+:ADDR_W] == addr[second*ADDR_W+:ADDR_W])) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic bit addresses_in_range(
      input bit [NUM_WRITE-1:0] write_enable, input bit [NUM_WRITE*ADDR_W-1:0] write_address,
      input bit [NUM_READ-1:0] read_enable, input bit [NUM_READ*ADDR_W-1:0] read_address);
    for (int port = 0; port < NUM_WRITE; port++) begin
      if (write_enable[port] && (int'(write_address[port*ADDR_W+:ADDR_W]) >= DEPTH)) return 1'b0;
    end
    for (int port = 0; port < NUM_READ; port++) begin
      if (read_enable[port] && (int'(read_address[port*ADDR_W+:ADDR_W]) >= DEPTH)) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_writes_distinct :
  assert property (@(posedge clk) writes_distinct(write_en, write_addr))
  else $error("two writes to one word in a cycle");

  a_addresses_in_range :
  assert property (@(posedge clk) addresses_in_range(write_en, write_addr, read_en, read_addr))
  else $error("RAM access past the last word");

endmodule

bind ooe_ram_multiport ooe_ram_multiport_checker #(
    .DEPTH    (DEPTH),
    .NUM_WRITE(NUM_WRITE),
    .NUM_READ (NUM_READ),
    .ADDR_W   (ADDR_W)
) u_ram_multiport_checker (
    .clk       (clk),
    .write_en  (write_en),
    .write_addr(write_addr),
    .read_en   (read_en),
    .read_addr (read_addr)
);
