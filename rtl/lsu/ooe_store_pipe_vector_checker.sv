// Tag vector of the store pipe: a store holding a misspeculated tag leaves no trace.
`include "ooe_defs.vh"

module ooe_store_pipe_vector_checker #(
    parameter NUM_TAGS = 16
) (
    input wire                clk,
    input wire                rst_n,
    input wire                sq_write_valid,
    input wire [NUM_TAGS-1:0] ex_vector,
    input wire                cmpl_valid,
    input wire [NUM_TAGS-1:0] cmpl_vector,
    input wire [NUM_TAGS-1:0] tag_misspeculate
);

  a_write_misspeculated :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sq_write_valid |-> ((ex_vector & tag_misspeculate) == '0))
  else $error("store-queue write from a store holding a misspeculated tag");

  a_completion_misspeculated :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmpl_valid |-> ((cmpl_vector & tag_misspeculate) == '0))
  else $error("store completes holding a misspeculated tag");

endmodule

bind ooe_store_pipe ooe_store_pipe_vector_checker #(
    .NUM_TAGS(NUM_TAGS)
) u_store_pipe_vector_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .sq_write_valid  (sq_write_valid),
    .ex_vector       (ex_vector),
    .cmpl_valid      (cmpl_valid),
    .cmpl_vector     (cmpl_vector_reg),
    .tag_misspeculate(tag_misspeculate)
);
