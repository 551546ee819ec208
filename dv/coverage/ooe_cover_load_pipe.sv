module ooe_cover_load_pipe (
    input logic clk,
    input logic rst_n,

    // VERIFYING ISSUE
    input logic ex_predicted,
    input logic ex_misaligned,
    input logic ex_out_of_range,

    // DC1
    input logic d1_live,
    input logic d1_access_reg,
    input logic d1_predicted_reg,
    input logic d1_lap_valid_reg,
    input logic d1_match_reg,
    input logic d1_lookup,
    input logic d1_skip_reg,
    input logic d1_skip_conflict,
    input logic d1_cancel,
    input logic d1_block,
    input logic d1_forward,
    input logic d1_deliver,
    input logic d1_check_pass,
    input logic d1_vector_empty,
    input logic search_older_known,
    input logic search_hit,
    input logic dc_load_dc1_hit,
    input logic dc_mshr_free
);

  wire d1_miss = d1_lookup && search_older_known && !search_hit && !dc_load_dc1_hit;
  wire d1_address_wrong = d1_predicted_reg && d1_lap_valid_reg && !d1_match_reg;

  // ---------------------------------------------------------------------------
  // DIRECTED CORNER CASES
  // ---------------------------------------------------------------------------
  corner_address_mispredict_miss_mshrs_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      d1_live && d1_address_wrong && d1_miss && !dc_mshr_free);

  corner_address_mispredict_mshrs_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      d1_live && d1_address_wrong && !dc_mshr_free);

  corner_predicted_load_misaligned :
  cover property (@(posedge clk) disable iff (!rst_n) ex_predicted && ex_misaligned);

  corner_predicted_load_access_fault :
  cover property (@(posedge clk) disable iff (!rst_n)
      ex_predicted && !ex_misaligned && ex_out_of_range);

  // ---------------------------------------------------------------------------
  // DESIGN REVIEW
  // ---------------------------------------------------------------------------
  review_r8_predicted_access_cancelled :
  cover property (@(posedge clk) disable iff (!rst_n) d1_live && d1_access_reg && d1_cancel);

  review_r11_verify_skips_array :
  cover property (@(posedge clk) disable iff (!rst_n)
      d1_live && d1_skip_reg && !d1_skip_conflict);

  review_r11_skip_finds_older_store :
  cover property (@(posedge clk) disable iff (!rst_n) d1_live && d1_skip_conflict);

  review_s1_forward_blocked_by_tagged_store :
  cover property (@(posedge clk) disable iff (!rst_n) d1_live && d1_block);

  review_s2_predicted_real_data_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
      d1_live && d1_predicted_reg && !d1_skip_reg && d1_deliver && d1_check_pass &&
      !d1_vector_empty);

  // ---------------------------------------------------------------------------
  // FORWARDING
  // ---------------------------------------------------------------------------
  load_forwarded_from_store :
  cover property (@(posedge clk) disable iff (!rst_n) d1_live && d1_forward);

endmodule

bind ooe_load_pipe ooe_cover_load_pipe u_cover_load_pipe (
    .clk               (clk),
    .rst_n             (rst_n),
    .ex_predicted      (ex_predicted),
    .ex_misaligned     (ex_misaligned),
    .ex_out_of_range   (ex_out_of_range),
    .d1_live           (d1_live),
    .d1_access_reg     (d1_access_reg),
    .d1_predicted_reg  (d1_predicted_reg),
    .d1_lap_valid_reg  (d1_lap_valid_reg),
    .d1_match_reg      (d1_match_reg),
    .d1_lookup         (d1_lookup),
    .d1_skip_reg       (d1_skip_reg),
    .d1_skip_conflict  (d1_skip_conflict),
    .d1_cancel         (d1_cancel),
    .d1_block          (d1_block),
    .d1_forward        (d1_forward),
    .d1_deliver        (d1_deliver),
    .d1_check_pass     (d1_check_pass),
    .d1_vector_empty   ((d1_vector_reg & ~tag_clear) == '0),
    .search_older_known(search_older_known),
    .search_hit        (search_hit),
    .dc_load_dc1_hit   (dc_load_dc1_hit),
    .dc_mshr_free      (dc_mshr_free)
);
