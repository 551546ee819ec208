// Assertions on the speculation decision and the load-queue allocation fields.
`include "ooe_defs.vh"

module ooe_predict_stage_checker (
    input logic clk,
    input logic rst_n,

    input logic [`OOE_WIDTH-1:0] take,
    input logic [`OOE_WIDTH-1:0] plain_load,
    input logic [`OOE_WIDTH-1:0] lq_load,
    input logic [`OOE_WIDTH-1:0] tag_want,
    input logic [`OOE_WIDTH-1:0] tag_grant,
    input logic [`OOE_WIDTH-1:0] predicted,
    input logic [`OOE_WIDTH-1:0] predict_want,
    input logic [`OOE_WIDTH-1:0] lap_predict_valid,
    input logic [`OOE_WIDTH-1:0] lq_alloc_predicted,
    input logic [`OOE_WIDTH-1:0] lq_alloc_fill_allow,
    input logic [`OOE_WIDTH-1:0] lq_alloc_lap_valid
);

  int taken_loads;
  always_comb begin
    taken_loads = 0;
    for (int slot = 0; slot < `OOE_WIDTH; slot++) taken_loads += int'(take[slot] && lq_load[slot]);
  end

  // TAG REQUESTS AND GRANTS
  ap_want_is_load :
  assert property (@(posedge clk) disable iff (!rst_n) (tag_want & ~plain_load) == '0)
  else $error("a slot that is not a plain load wants a tag");

  ap_predicted_granted :
  assert property (@(posedge clk) disable iff (!rst_n) (predicted & ~(take & tag_grant)) == '0)
  else $error("a load is predicted without being renamed with a tag");

  ap_predict_has_address :
  assert property (@(posedge clk) disable iff (!rst_n) (predict_want & ~lap_predict_valid) == '0)
  else $error("a load wants a prediction the LAP did not give");

  // ALLOCATION FIELDS, up to the renamed load count
  for (genvar field = 0; field < `OOE_WIDTH; field++) begin : g_field
    ap_field_predicted_address :
    assert property (@(posedge clk) disable iff (!rst_n)
        (field < taken_loads) && lq_alloc_predicted[field] |-> lq_alloc_lap_valid[field])
    else $error("field %0d is predicted without a LAP address", field);

    ap_field_fill_predicted :
    assert property (@(posedge clk) disable iff (!rst_n)
        (field < taken_loads) && lq_alloc_fill_allow[field] |-> lq_alloc_predicted[field])
    else $error("field %0d may start a fill without a predicted access", field);
  end

endmodule

bind ooe_predict_stage ooe_predict_stage_checker u_predict_stage_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .take              (take),
    .plain_load        (plain_load),
    .lq_load           (lq_load),
    .tag_want          (tag_want),
    .tag_grant         (tag_grant),
    .predicted         (predicted),
    .predict_want      (predict_want),
    .lap_predict_valid (lap_predict_valid),
    .lq_alloc_predicted(lq_alloc_predicted),
    .lq_alloc_fill_allow(lq_alloc_fill_allow),
    .lq_alloc_lap_valid(lq_alloc_lap_valid)
);
