// Dependence and age matrices of an issue queue, with the select per port.
`include "ooe_defs.vh"

module ooe_issue_matrix #(
    parameter DEPTH     = 24,
    parameter NUM_PORTS = 2
) (
    input wire clk,
    input wire rst_n,

    // INSERT, live slots only
    input wire [         `OOE_WIDTH*DEPTH-1:0] insert_rows,
    input wire [   `OOE_WIDTH*`OOE_PREG_W-1:0] insert_src1_preg,
    input wire [               `OOE_WIDTH-1:0] insert_src1_valid,
    input wire [   `OOE_WIDTH*`OOE_PREG_W-1:0] insert_src2_preg,
    input wire [               `OOE_WIDTH-1:0] insert_src2_valid,
    input wire [`OOE_WIDTH*`OOE_IQ_PORT_W-1:0] insert_port,
    input wire [                    DEPTH-1:0] valid_rows,

    // SELECT
    input  wire [ `OOE_NUM_PREGS-1:0] preg_ready,
    input  wire [          DEPTH-1:0] row_eligible,
    input  wire [      NUM_PORTS-1:0] select_inhibit,
    output wire [DEPTH*NUM_PORTS-1:0] grant_rows
);

  localparam SLOTS = `OOE_WIDTH;
  localparam PREGS = `OOE_NUM_PREGS;
  localparam PREG_W = `OOE_PREG_W;
  localparam PORT_W = `OOE_IQ_PORT_W;

  // ---------------------------------------------------------------------------
  // ROW STATE
  // ---------------------------------------------------------------------------
  reg     [    DEPTH*PREGS-1:0] dep_reg;  // one column per physical register
  reg     [DEPTH*NUM_PORTS-1:0] bound_reg;  // one-hot local port per row
  reg     [    DEPTH*DEPTH-1:0] older_reg;  // [i*DEPTH+j]: row j is older than row i

  reg     [    DEPTH*PREGS-1:0] dep_next;
  reg     [DEPTH*NUM_PORTS-1:0] bound_next;
  reg     [    DEPTH*DEPTH-1:0] older_next;

  integer                       slot;
  integer                       row;
  integer                       col;
  integer                       port;

  // ---------------------------------------------------------------------------
  // INSERT
  // ---------------------------------------------------------------------------
  reg     [          DEPTH-1:0] insert_any;
  reg     [    SLOTS*PREGS-1:0] insert_dep;
  reg     [SLOTS*NUM_PORTS-1:0] insert_bound;

  function automatic [PREGS-1:0] preg_onehot;
    input [PREG_W-1:0] preg;
    input valid;
    begin
      preg_onehot = {PREGS{1'b0}};
      if (valid && (preg != {PREG_W{1'b0}})) begin
        preg_onehot[preg] = 1'b1;
      end
    end
  endfunction

  always @* begin
    insert_any = {DEPTH{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      insert_any = insert_any | insert_rows[slot*DEPTH+:DEPTH];
      insert_dep[slot*PREGS+:PREGS] =
          preg_onehot(insert_src1_preg[slot*PREG_W+:PREG_W], insert_src1_valid[slot]) |
          preg_onehot(insert_src2_preg[slot*PREG_W+:PREG_W], insert_src2_valid[slot]);
      for (port = 0; port < NUM_PORTS; port = port + 1) begin
        insert_bound[slot*NUM_PORTS+port] = (insert_port[slot*PORT_W+:PORT_W] == port[PORT_W-1:0]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WAKEUP
  // ---------------------------------------------------------------------------
  reg  [DEPTH-1:0] row_ready;
  wire [DEPTH-1:0] row_request;

  always @* begin
    for (row = 0; row < DEPTH; row = row + 1) begin
      row_ready[row] = &(preg_ready | ~dep_reg[row*PREGS+:PREGS]);
    end
  end

  assign row_request = row_eligible & row_ready;

  // ---------------------------------------------------------------------------
  // SELECT
  // ---------------------------------------------------------------------------
  // Each row is bound to one port, so a port's oldest requester is the row
  // with no older requester on the same port.
  reg [DEPTH*NUM_PORTS-1:0] grant;  // [port*DEPTH+row]
  reg [          DEPTH-1:0] port_request;

  always @* begin
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      for (row = 0; row < DEPTH; row = row + 1) begin
        port_request[row] = row_request[row] && bound_reg[row*NUM_PORTS+port] &&
            !select_inhibit[port];
      end
      for (row = 0; row < DEPTH; row = row + 1) begin
        grant[port*DEPTH+row] = port_request[row] &&
            !(|(port_request & older_reg[row*DEPTH+:DEPTH]));
      end
    end
  end

  assign grant_rows = grant;

  // ---------------------------------------------------------------------------
  // ROW UPDATE
  // ---------------------------------------------------------------------------
  always @* begin
    dep_next   = dep_reg;
    bound_next = bound_reg;
    for (row = 0; row < DEPTH; row = row + 1) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (insert_rows[slot*DEPTH+row]) begin
          dep_next[row*PREGS+:PREGS] = insert_dep[slot*PREGS+:PREGS];
          bound_next[row*NUM_PORTS+:NUM_PORTS] = insert_bound[slot*NUM_PORTS+:NUM_PORTS];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AGE MATRIX
  // ---------------------------------------------------------------------------
  // A new row is younger than every valid row and than the rows written by
  // lower insert slots in the same cycle.
  reg [SLOTS*DEPTH-1:0] earlier_rows;

  always @* begin
    earlier_rows = {SLOTS * DEPTH{1'b0}};
    for (slot = 1; slot < SLOTS; slot = slot + 1) begin
      earlier_rows[slot*DEPTH+:DEPTH] = earlier_rows[(slot-1)*DEPTH+:DEPTH] |
          insert_rows[(slot-1)*DEPTH+:DEPTH];
    end
    older_next = older_reg;
    for (row = 0; row < DEPTH; row = row + 1) begin
      for (col = 0; col < DEPTH; col = col + 1) begin
        if (insert_any[col] && !insert_any[row]) begin
          older_next[row*DEPTH+col] = 1'b0;
        end
      end
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (insert_rows[slot*DEPTH+row]) begin
          older_next[row*DEPTH+:DEPTH] = (valid_rows & ~insert_any) |
              earlier_rows[slot*DEPTH+:DEPTH];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      older_reg <= {DEPTH * DEPTH{1'b0}};
    end else begin
      older_reg <= older_next;
    end
  end

  // row contents change only on insert
  always @(posedge clk) begin
    dep_reg   <= dep_next;
    bound_reg <= bound_next;
  end

endmodule
