// Releases each issued row two cycles after its select.
module ooe_issue_release #(
    parameter DEPTH = 24
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             flush_valid,
    input  wire [DEPTH-1:0] select_rows,
    output wire [DEPTH-1:0] remove_rows
);

  reg [DEPTH-1:0] stage1_reg;
  reg [DEPTH-1:0] stage2_reg;

  always @(posedge clk) begin
    if (!rst_n || flush_valid) begin
      stage1_reg <= {DEPTH{1'b0}};
      stage2_reg <= {DEPTH{1'b0}};
    end else begin
      stage1_reg <= select_rows;
      stage2_reg <= stage1_reg;
    end
  end

  assign remove_rows = stage2_reg;

endmodule
