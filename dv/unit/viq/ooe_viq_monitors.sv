// REMOVAL LATENCY
// A row's clock restarts at its select and at every tag_clear of a column it
// holds, own tag included. The removal must come within LIMIT cycles of the
// latest of them, and a row that waits longer with nothing pending is an
// error even if it is never removed.
module ooe_viq_removal_monitor #(
    parameter int DEPTH    = 24,
    parameter int NUM_TAGS = 16,
    parameter int LIMIT    = 2
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [                     3:0] insert_valid,
    input logic [             4*DEPTH-1:0] insert_rows,
    input logic [          4*NUM_TAGS-1:0] insert_vector,
    input logic [                     3:0] insert_own_valid,
    input logic [4*$clog2(NUM_TAGS)-1:0] insert_own_tag,
    input logic [               DEPTH-1:0] select_rows,
    input logic [               DEPTH-1:0] row_kill,
    input logic [            NUM_TAGS-1:0] tag_clear,
    input logic [               DEPTH-1:0] remove_rows,
    input logic [               DEPTH-1:0] reissue_rows
);

  localparam int TAG_W = $clog2(NUM_TAGS);

  logic   [   DEPTH-1:0] valid_reg;
  logic   [   DEPTH-1:0] issued_reg;
  logic   [NUM_TAGS-1:0] vector_reg        [DEPTH];
  logic   [   DEPTH-1:0] own_valid_reg;
  logic   [   TAG_W-1:0] own_tag_reg       [DEPTH];
  longint                start_reg         [DEPTH];  // latest select or clear
  logic   [   DEPTH-1:0] after_clear_reg;  // latest event was a clear
  logic   [   DEPTH-1:0] late_reported_reg;
  longint                cycle;

  longint                removals;
  longint                removals_after_clear;
  int                    worst_latency;
  int                    worst_latency_after_clear;
  longint                latency_histogram [LIMIT+2];
  int                    errors;

  initial begin
    removals = 0;
    removals_after_clear = 0;
    worst_latency = 0;
    worst_latency_after_clear = 0;
    errors = 0;
    cycle = 0;
    for (int i = 0; i < LIMIT + 2; i++) latency_histogram[i] = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      valid_reg <= '0;
      issued_reg <= '0;
      own_valid_reg <= '0;
      late_reported_reg <= '0;
    end else begin
      for (int r = 0; r < DEPTH; r++) begin
        automatic int latency = int'(cycle - start_reg[r]);
        automatic logic cleared;

        // removal
        if (remove_rows[r]) begin
          if (!valid_reg[r] || !issued_reg[r] || vector_reg[r] != '0 || own_valid_reg[r]) begin
            errors++;
            $display("ERROR removal monitor: cycle %0d row %0d removed while not ready", cycle, r);
          end else begin
            removals++;
            if (latency > worst_latency) worst_latency = latency;
            latency_histogram[(latency > LIMIT) ? LIMIT + 1 : latency]++;
            if (after_clear_reg[r]) begin
              removals_after_clear++;
              if (latency > worst_latency_after_clear) worst_latency_after_clear = latency;
            end
            if (latency > LIMIT) begin
              errors++;
              $display("ERROR removal monitor: cycle %0d row %0d removed %0d cycles late", cycle, r,
                       latency);
            end
          end
        end else if (valid_reg[r] && issued_reg[r] && vector_reg[r] == '0 && !own_valid_reg[r] &&
                     !row_kill[r] && latency > LIMIT && !late_reported_reg[r]) begin
          errors++;
          late_reported_reg[r] <= 1'b1;
          $display("ERROR removal monitor: cycle %0d row %0d still not removed %0d cycles after its last event",
                   cycle, r, latency);
        end

        // shadow row
        cleared = |(vector_reg[r] & tag_clear) || (own_valid_reg[r] && tag_clear[own_tag_reg[r]]);
        if (row_kill[r] || remove_rows[r]) begin
          valid_reg[r] <= 1'b0;
          issued_reg[r] <= 1'b0;
          own_valid_reg[r] <= 1'b0;
        end else if (valid_reg[r]) begin
          if (reissue_rows[r]) issued_reg[r] <= 1'b0;
          else if (select_rows[r]) issued_reg[r] <= 1'b1;
          if (select_rows[r] || cleared) begin
            start_reg[r] <= cycle;
            after_clear_reg[r] <= cleared;
            late_reported_reg[r] <= 1'b0;
          end
          vector_reg[r] <= vector_reg[r] & ~tag_clear;
          if (own_valid_reg[r] && tag_clear[own_tag_reg[r]]) own_valid_reg[r] <= 1'b0;
        end
      end

      // inserts
      for (int s = 0; s < 4; s++) begin
        if (insert_valid[s]) begin
          for (int r = 0; r < DEPTH; r++) begin
            if (insert_rows[s*DEPTH+r]) begin
              valid_reg[r] <= 1'b1;
              issued_reg[r] <= 1'b0;
              vector_reg[r] <= insert_vector[s*NUM_TAGS+:NUM_TAGS] & ~tag_clear;
              own_valid_reg[r] <= insert_own_valid[s] && !tag_clear[insert_own_tag[s*TAG_W+:TAG_W]];
              own_tag_reg[r] <= insert_own_tag[s*TAG_W+:TAG_W];
              start_reg[r] <= cycle;
              after_clear_reg[r] <= 1'b0;
              late_reported_reg[r] <= 1'b0;
            end
          end
        end
      end
    end
  end

  function automatic void report(string name);
    $display("%s removal latency: %0d removals, worst %0d cycles (limit %0d), %0d last timed from a tag clear with worst %0d, histogram 0:%0d 1:%0d 2:%0d over:%0d",
             name, removals, worst_latency, LIMIT, removals_after_clear, worst_latency_after_clear,
             latency_histogram[0], latency_histogram[1], latency_histogram[2],
             latency_histogram[LIMIT+1]);
  endfunction

endmodule

// SELECTIVE RECOVERY
// On every tag_misspeculate, the rows that reissue must be exactly the
// issued, surviving rows whose vector holds a misspeculating column.
module ooe_viq_recovery_monitor #(
    parameter int DEPTH    = 24,
    parameter int NUM_TAGS = 16
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [                   3:0] insert_valid,
    input logic [           4*DEPTH-1:0] insert_rows,
    input logic [        4*NUM_TAGS-1:0] insert_vector,
    input logic [             DEPTH-1:0] select_rows,
    input logic [             DEPTH-1:0] row_kill,
    input logic [          NUM_TAGS-1:0] tag_clear,
    input logic [          NUM_TAGS-1:0] tag_misspeculate,
    input logic [             DEPTH-1:0] remove_rows,
    input logic [             DEPTH-1:0] reissue_rows
);

  logic [DEPTH-1:0] valid_reg;
  logic [DEPTH-1:0] issued_reg;
  logic [NUM_TAGS-1:0] vector_reg[DEPTH];
  longint cycle;

  longint events;
  longint reissues;
  longint spared_rows;
  int errors;

  initial begin
    events = 0;
    reissues = 0;
    spared_rows = 0;
    errors = 0;
    cycle = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      valid_reg <= '0;
      issued_reg <= '0;
    end else begin
      automatic logic [DEPTH-1:0] expected = '0;
      automatic logic [DEPTH-1:0] spared = '0;
      for (int r = 0; r < DEPTH; r++) begin
        if (valid_reg[r] && issued_reg[r] && !row_kill[r]) begin
          if (|(vector_reg[r] & tag_misspeculate)) expected[r] = 1'b1;
          else if (tag_misspeculate != '0) spared[r] = 1'b1;
        end
      end
      if (tag_misspeculate != '0) begin
        events++;
        reissues += $countones(reissue_rows);
        spared_rows += $countones(spared);
      end
      if (reissue_rows != expected) begin
        errors++;
        $display("ERROR recovery monitor: cycle %0d misspeculate %h reissued %h, expected %h", cycle,
                 tag_misspeculate, reissue_rows, expected);
      end

      for (int r = 0; r < DEPTH; r++) begin
        if (row_kill[r] || remove_rows[r]) begin
          valid_reg[r] <= 1'b0;
          issued_reg[r] <= 1'b0;
        end else if (valid_reg[r]) begin
          if (reissue_rows[r]) issued_reg[r] <= 1'b0;
          else if (select_rows[r]) issued_reg[r] <= 1'b1;
          vector_reg[r] <= vector_reg[r] & ~tag_clear;
        end
      end
      for (int s = 0; s < 4; s++) begin
        if (insert_valid[s]) begin
          for (int r = 0; r < DEPTH; r++) begin
            if (insert_rows[s*DEPTH+r]) begin
              valid_reg[r] <= 1'b1;
              issued_reg[r] <= 1'b0;
              vector_reg[r] <= insert_vector[s*NUM_TAGS+:NUM_TAGS] & ~tag_clear;
            end
          end
        end
      end
    end
  end

  function automatic void report(string name);
    $display("%s selective recovery: %0d misspeculate cycles, %0d rows reissued, %0d issued rows without the tag kept",
             name, events, reissues, spared_rows);
  endfunction

endmodule
