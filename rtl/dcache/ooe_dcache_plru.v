// Tree pseudo-LRU state for every set of the data cache.
`include "ooe_defs.vh"

module ooe_dcache_plru (
    input wire clk,
    input wire rst_n,

    // VICTIM LOOKUP
    input  wire [`OOE_DC_INDEX_W-1:0] victim_set,
    output wire [                2:0] victim_way,

    // TOUCH BY A LOAD HIT
    input wire                       hit_touch_valid,
    input wire [`OOE_DC_INDEX_W-1:0] hit_touch_set,
    input wire [                2:0] hit_touch_way,

    // TOUCH BY A FILL OR STORE
    input wire                       job_touch_valid,
    input wire [`OOE_DC_INDEX_W-1:0] job_touch_set,
    input wire [                2:0] job_touch_way
);

  localparam NODES = `OOE_DC_WAYS - 1;

  // Node 0 is the root and node n has children 2n+1 and 2n+2. A node bit
  // points at the half that holds the next victim.
  reg  [NODES-1:0] tree_reg                                                [0:`OOE_DC_SETS-1];

  // VICTIM WALK
  wire [NODES-1:0] victim_tree = tree_reg[victim_set];
  wire             victim_b2 = victim_tree[0];
  wire             victim_b1 = victim_b2 ? victim_tree[2] : victim_tree[1];
  reg              victim_b0;

  always @(*) begin
    case ({
      victim_b2, victim_b1
    })
      2'b00:   victim_b0 = victim_tree[3];
      2'b01:   victim_b0 = victim_tree[4];
      2'b10:   victim_b0 = victim_tree[5];
      default: victim_b0 = victim_tree[6];
    endcase
  end

  assign victim_way = {victim_b2, victim_b1, victim_b0};

  // TOUCH
  function automatic [NODES-1:0] touched;
    input [NODES-1:0] tree;
    input [2:0] way;
    reg [NODES-1:0] result;
    begin
      result = tree;
      result[0] = ~way[2];
      if (way[2]) begin
        result[2] = ~way[1];
      end else begin
        result[1] = ~way[1];
      end
      case (way[2:1])
        2'b00:   result[3] = ~way[0];
        2'b01:   result[4] = ~way[0];
        2'b10:   result[5] = ~way[0];
        default: result[6] = ~way[0];
      endcase
      touched = result;
    end
  endfunction

  integer set;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (set = 0; set < `OOE_DC_SETS; set = set + 1) begin
        tree_reg[set] <= {NODES{1'b0}};
      end
    end else begin
      // A fill or store touch in the same set wins over the load touch.
      if (hit_touch_valid && !(job_touch_valid && job_touch_set == hit_touch_set)) begin
        tree_reg[hit_touch_set] <= touched(tree_reg[hit_touch_set], hit_touch_way);
      end
      if (job_touch_valid) begin
        tree_reg[job_touch_set] <= touched(tree_reg[job_touch_set], job_touch_way);
      end
    end
  end

endmodule
