// Checkpoint copies of the load-address predictor's record accept counts.
`include "ooe_defs.vh"
`include "ooe_lap_defs.vh"

module ooe_lap_checkpoints (
    input wire clk,
    input wire rst_n,

    // CAPTURE
    input wire                                         checkpoint_valid,
    input wire [                      `OOE_CKPT_W-1:0] checkpoint_id,
    input wire [`OOE_LAP_RECORDS*`OOE_LAP_COUNT_W-1:0] record_accepted_next,
    input wire [                 `OOE_LAP_RECORDS-1:0] record_allocate,

    // RESTORE
    input  wire                                         kill_valid,
    input  wire [                      `OOE_CKPT_W-1:0] kill_checkpoint,
    input  wire                                         flush_valid,
    output wire [`OOE_LAP_RECORDS*`OOE_LAP_COUNT_W-1:0] restore_accepted,
    output wire [                 `OOE_LAP_RECORDS-1:0] restore_stale
);

  localparam NUM_RECORDS = `OOE_LAP_RECORDS;
  localparam NUM_CKPT = `OOE_NUM_CKPT;
  localparam COUNT_W = `OOE_LAP_COUNT_W;

  genvar g;
  genvar r;

  // CHECKPOINT COPIES
  // A copy holds every record's accept count after the group that took the
  // checkpoint. A stale bit marks a record allocated since, which a kill of
  // that checkpoint invalidates, because all of its instances are younger.
  wire capture_valid = checkpoint_valid && !kill_valid && !flush_valid;
  wire [NUM_CKPT*NUM_RECORDS*COUNT_W-1:0] checkpoint_accepted;
  wire [NUM_CKPT*NUM_RECORDS-1:0] checkpoint_stale;

  generate
    for (g = 0; g < NUM_CKPT; g = g + 1) begin : g_checkpoint
      reg  [NUM_RECORDS*COUNT_W-1:0] copy_reg;  // guarded by the stale bits, not reset
      reg  [        NUM_RECORDS-1:0] stale_reg;
      wire                           capture = capture_valid && (checkpoint_id == g);

      for (r = 0; r < NUM_RECORDS; r = r + 1) begin : g_copy
        always @(posedge clk) begin
          if (capture) begin
            copy_reg[r*COUNT_W+:COUNT_W] <= record_accepted_next[r*COUNT_W+:COUNT_W];
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n || flush_valid) begin
          stale_reg <= {NUM_RECORDS{1'b1}};
        end else if (capture) begin
          stale_reg <= {NUM_RECORDS{1'b0}};
        end else if (|record_allocate) begin
          stale_reg <= stale_reg | record_allocate;
        end
      end

      assign checkpoint_accepted[g*NUM_RECORDS*COUNT_W+:NUM_RECORDS*COUNT_W] = copy_reg;
      assign checkpoint_stale[g*NUM_RECORDS+:NUM_RECORDS] = stale_reg;
    end
  endgenerate

  // RESTORE MUX
  assign restore_accepted =
      checkpoint_accepted[kill_checkpoint*NUM_RECORDS*COUNT_W+:NUM_RECORDS*COUNT_W];
  assign restore_stale = checkpoint_stale[kill_checkpoint*NUM_RECORDS+:NUM_RECORDS];

endmodule
