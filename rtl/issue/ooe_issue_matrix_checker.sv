// Invariants of the dependence and age matrices, bound into every instance.
`include "ooe_defs.vh"

module ooe_issue_matrix_checker #(
    parameter DEPTH     = 24,
    parameter NUM_PORTS = 2
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire [      `OOE_NUM_PREGS-1:0] preg_ready,
    input wire [               DEPTH-1:0] valid_rows,
    input wire [               DEPTH-1:0] row_eligible,
    input wire [           NUM_PORTS-1:0] select_inhibit,
    input wire [         DEPTH*DEPTH-1:0] older_reg,
    input wire [DEPTH*`OOE_NUM_PREGS-1:0] dep_reg,
    input wire [     DEPTH*NUM_PORTS-1:0] bound_reg,
    input wire [     DEPTH*NUM_PORTS-1:0] grant_rows
);

  localparam PREGS = `OOE_NUM_PREGS;

  function automatic bit age_consistent(input bit [DEPTH-1:0] valid,
                                        input bit [DEPTH*DEPTH-1:0] older);
    for (int i = 0; i < DEPTH; i++) begin
      if (valid[i] && older[i*DEPTH+i]) return 1'b0;
      for (int j = i + 1; j < DEPTH; j++) begin
        if (valid[i] && valid[j] && (older[i*DEPTH+j] == older[j*DEPTH+i])) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit grants_legal(
      input bit [DEPTH*NUM_PORTS-1:0] grants, input bit [DEPTH*NUM_PORTS-1:0] bound,
      input bit [DEPTH-1:0] eligible, input bit [NUM_PORTS-1:0] inhibit,
      input bit [DEPTH*PREGS-1:0] dep, input bit [PREGS-1:0] ready);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if ($countones(grants[port*DEPTH+:DEPTH]) > 1) return 1'b0;
      for (int row = 0; row < DEPTH; row++) begin
        if (grants[port*DEPTH+row]) begin
          if (!eligible[row] || inhibit[port] || !bound[row*NUM_PORTS+port]) return 1'b0;
          if ((dep[row*PREGS+:PREGS] & ~ready) != '0) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  a_age_matrix :
  assert property (@(posedge clk) disable iff (!rst_n) age_consistent(valid_rows, older_reg))
  else $error("age matrix not antisymmetric and total over valid rows");

  a_grants :
  assert property (@(posedge clk) disable iff (!rst_n) grants_legal(
      grant_rows, bound_reg, row_eligible, select_inhibit, dep_reg, preg_ready
  ))
  else $error("grant of a row that is not ready, or two grants on one port");

endmodule

bind ooe_issue_matrix ooe_issue_matrix_checker #(
    .DEPTH    (DEPTH),
    .NUM_PORTS(NUM_PORTS)
) u_issue_matrix_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .preg_ready    (preg_ready),
    .valid_rows    (valid_rows),
    .row_eligible  (row_eligible),
    .select_inhibit(select_inhibit),
    .older_reg     (older_reg),
    .dep_reg       (dep_reg),
    .bound_reg     (bound_reg),
    .grant_rows    (grant_rows)
);
