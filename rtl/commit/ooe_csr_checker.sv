// Bound assertions for the performance counters of the CSR file.
module ooe_csr_checker #(
    parameter NUM_HPM     = 9,
    parameter INCREMENT_W = 8
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [         NUM_HPM*64-1:0] hpm_value,
    input logic [NUM_HPM*INCREMENT_W-1:0] hpm_increment,
    input logic [            NUM_HPM-1:0] inhibit_hpm_reg,
    input logic                           write_hpm_counter,
    input logic [                    4:0] hpm_index,
    input logic [                   63:0] write_value,
    input logic                           csr_req_valid,
    input logic [                    2:0] retire_count_reg
);

  // minstret is counted a cycle late, which a CSR access must never see
  a_instret_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_req_valid |-> retire_count_reg == 3'd0)
  else $error("CSR access while a retire count is still to be added to minstret");

  // Previous-cycle values are held in flops rather than taken with $past,
  // because Verilator 5.052 shares the $past state of every iteration of a
  // generate loop.
  for (genvar k = 0; k < NUM_HPM; k++) begin : g_counter
    logic [63:0] value;
    logic [INCREMENT_W-1:0] increment;
    logic written;
    logic [63:0] value_last;
    logic [63:0] expected_last;
    logic written_last;
    logic inhibited_last;
    logic [63:0] write_value_last;
    logic checked_last;

    assign value = hpm_value[k*64+:64];
    assign increment = hpm_increment[k*INCREMENT_W+:INCREMENT_W];
    assign written = write_hpm_counter && hpm_index == 5'(k);

    always_ff @(posedge clk) begin
      value_last       <= value;
      expected_last    <= value + 64'(increment);
      written_last     <= written;
      inhibited_last   <= inhibit_hpm_reg[k];
      write_value_last <= write_value;
      checked_last     <= rst_n;
    end

    a_write_sets :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked_last && written_last |-> value == write_value_last);

    a_inhibited_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked_last && !written_last && inhibited_last |-> value == value_last);

    a_counts_increment :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked_last && !written_last && !inhibited_last |-> value == expected_last);
  end

endmodule

bind ooe_csr ooe_csr_checker u_csr_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .hpm_value        (hpm_value),
    .hpm_increment    (hpm_increment),
    .inhibit_hpm_reg  (inhibit_hpm_reg),
    .write_hpm_counter(write_hpm_counter),
    .hpm_index        (hpm_index),
    .write_value      (write_value),
    .csr_req_valid    (csr_req_valid),
    .retire_count_reg (retire_count_reg)
);
