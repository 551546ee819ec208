// Invariants of the store-set predictor, bound into every instance.
`include "ooe_defs.vh"

module ooe_store_set_checker #(
    parameter CLEAR_INTERVAL = 262144
) (
    input wire                              clk,
    input wire                              rst_n,
    input wire [            `OOE_WIDTH-1:0] lookup_valid,
    input wire [            `OOE_WIDTH-1:0] set_valid,
    input wire [            `OOE_WIDTH-1:0] wait_valid,
    input wire                              flush_valid,
    input wire                              train_valid,
    input wire                              train_accept,
    input wire                              train_t1_reg,
    input wire                              train_t2_reg,
    input wire                              train_t3_reg,
    input wire                              train_t4_reg,
    input wire                              entry_write_valid,
    input wire [                      63:0] lfst_valid_reg,
    input wire [$clog2(CLEAR_INTERVAL)-1:0] clear_count_reg
);

  localparam CLEAR_W = $clog2(CLEAR_INTERVAL);
  localparam integer CLEAR_LIMIT_COUNT = CLEAR_INTERVAL;
  localparam [CLEAR_W:0] CLEAR_LIMIT = CLEAR_LIMIT_COUNT[CLEAR_W:0];

  // TRAINING PIPELINE
  a_one_stage :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {train_t1_reg, train_t2_reg, train_t3_reg}
  ))
  else $error("two trainings in the SSIT pipeline at once");

  a_accept_requested :
  assert property (@(posedge clk) disable iff (!rst_n) train_accept |-> train_valid)
  else $error("training accepted without a request");

  a_accept_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      train_accept |-> !train_t1_reg && !train_t2_reg)
  else $error("training accepted while the pipeline reads");

  a_writes_from_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_write_valid |-> train_t3_reg || train_t4_reg)
  else $error("SSIT write outside T3 and T4");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(train_t3_reg && train_t4_reg))
  else $error("two SSIT writes in one cycle");

  a_stage_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) train_accept |=> train_t1_reg ##1
      train_t2_reg ##1 train_t3_reg ##1 train_t4_reg)
  else $error("training did not pass T1 to T4 in order");

  // LOOKUP AND WAIT
  a_set_needs_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> ((set_valid & ~$past(
      lookup_valid
  )) == '0))
  else $error("set found for a slot that did not look up");

  a_wait_needs_set :
  assert property (@(posedge clk) disable iff (!rst_n) (wait_valid & ~set_valid) == '0)
  else $error("wait answer for a slot without a set");

  // LFST AND CLEAR
  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) flush_valid |=> lfst_valid_reg == '0)
  else $error("LFST entry survived a flush");

  a_clear_count :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, clear_count_reg} < CLEAR_LIMIT)
  else $error("clear counter past its interval");

endmodule

bind ooe_store_set ooe_store_set_checker #(
    .CLEAR_INTERVAL(CLEAR_INTERVAL)
) u_store_set_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .lookup_valid     (lookup_valid),
    .set_valid        (set_valid),
    .wait_valid       (wait_valid),
    .flush_valid      (flush_valid),
    .train_valid      (train_valid),
    .train_accept     (train_accept),
    .train_t1_reg     (train_t1_reg),
    .train_t2_reg     (train_t2_reg),
    .train_t3_reg     (train_t3_reg),
    .train_t4_reg     (train_t4_reg),
    .entry_write_valid(entry_write_valid),
    .lfst_valid_reg   (lfst_valid_reg),
    .clear_count_reg  (clear_count_reg)
);
