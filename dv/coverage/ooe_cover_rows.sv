module ooe_cover_rows #(
    parameter int DEPTH    = 24,
    parameter int NUM_TAGS = 16
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [           3:0] insert_valid,
    input  logic [   4*DEPTH-1:0] insert_rows,
    input  logic [     DEPTH-1:0] select_rows,
    input  logic [     DEPTH-1:0] row_kill,
    input  logic [     DEPTH-1:0] remove_rows,
    input  logic [     DEPTH-1:0] reissue_rows,
    input  logic [  NUM_TAGS-1:0] tag_misspeculate,
    output logic                  second_tag,        // a row reissued by a tag other than its first
    output logic [     DEPTH-1:0] waiting            // reissued, not yet selected again
);

  logic [NUM_TAGS-1:0] first_tags[DEPTH];
  logic [   DEPTH-1:0] inserted;

  always_comb begin
    inserted = '0;
    for (int s = 0; s < 4; s++) begin
      if (insert_valid[s]) inserted = inserted | insert_rows[s*DEPTH+:DEPTH];
    end
  end

  always_comb begin
    second_tag = 1'b0;
    for (int r = 0; r < DEPTH; r++) begin
      if (reissue_rows[r] && first_tags[r] != '0 && (tag_misspeculate & ~first_tags[r]) != '0)
        second_tag = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < DEPTH; r++) begin
      if (!rst_n || row_kill[r] || remove_rows[r] || inserted[r]) begin
        first_tags[r] <= '0;
        waiting[r]    <= 1'b0;
      end else if (reissue_rows[r]) begin
        waiting[r] <= 1'b1;
        if (first_tags[r] == '0) first_tags[r] <= tag_misspeculate;
      end else if (select_rows[r]) begin
        waiting[r] <= 1'b0;
      end
    end
  end

endmodule
