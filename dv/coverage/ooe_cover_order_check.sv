module ooe_cover_order_check #(
    parameter int DEPTH = 48,
    parameter int IDX_W = 6
) (
    input logic             clk,
    input logic             rst_n,
    input logic             check_valid,
    input logic             update_valid,
    input logic [IDX_W-1:0] update_idx,
    input logic             update_done,
    input logic [DEPTH-1:0] entry_done,
    input logic [DEPTH-1:0] order_cand,
    input logic [DEPTH-1:0] stale_mark
);

  review_r4_store_search_finds_load_in_dc2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      check_valid && update_valid && update_done && order_cand[update_idx] &&
      !entry_done[update_idx]);

  order_store_meets_predicted_access :
  cover property (@(posedge clk) disable iff (!rst_n) stale_mark != '0);

endmodule

bind ooe_lq_order_check ooe_cover_order_check #(
    .DEPTH(DEPTH),
    .IDX_W(IDX_W)
) u_cover_order_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .check_valid (check_valid),
    .update_valid(update_valid),
    .update_idx  (update_idx),
    .update_done (update_done),
    .entry_done  (entry_done),
    .order_cand  (order_cand),
    .stale_mark  (stale_mark)
);
