// Register read stage and operand bypass for the seven issue ports.
`include "ooe_defs.vh"

module ooe_bypass #(
    parameter NUM_TAGS = 16
) (
    input wire clk,
    input wire rst_n,

    // ISSUE, register-read stage, global port order P0 to P6
    input wire [              `OOE_NUM_PORTS-1:0] issue_valid,
    input wire [              `OOE_NUM_PORTS-1:0] issue_issued,   // before the cycle's recovery
    input wire [   `OOE_NUM_PORTS*`OOE_MOP_W-1:0] issue_mop,
    input wire [`OOE_NUM_PORTS*`OOE_BRMASK_W-1:0] issue_br_mask,
    input wire [     `OOE_NUM_PORTS*NUM_TAGS-1:0] issue_vector,

    // REGISTER FILE issue read ports
    output wire [            `OOE_NUM_RF_READ-1:0] rf_read_en,
    output wire [`OOE_NUM_RF_READ*`OOE_PREG_W-1:0] rf_read_preg,
    input  wire [  `OOE_NUM_RF_READ*`OOE_XLEN-1:0] rf_read_data,

    // RESULT BUSES, valid before this cycle's kill, flush and misspeculate
    input wire [            `OOE_NUM_WB-1:0] wb_forward,
    input wire [`OOE_NUM_WB*`OOE_PREG_W-1:0] wb_preg,
    input wire [  `OOE_NUM_WB*`OOE_XLEN-1:0] wb_data,

    // RECOVERY
    input wire                     flush_valid,
    input wire                     kill_valid,
    input wire [`OOE_BRMASK_W-1:0] kill_mask,
    input wire [`OOE_BRMASK_W-1:0] resolve_mask,

    // TAG BROADCAST
    input wire [NUM_TAGS-1:0] tag_clear,
    input wire [NUM_TAGS-1:0] tag_misspeculate,

    // EXECUTE STAGE
    output wire [              `OOE_NUM_PORTS-1:0] ex_valid,
    output wire [              `OOE_NUM_PORTS-1:0] ex_issued,
    output wire [   `OOE_NUM_PORTS*`OOE_MOP_W-1:0] ex_mop,
    output wire [`OOE_NUM_PORTS*`OOE_BRMASK_W-1:0] ex_br_mask,
    output wire [     `OOE_NUM_PORTS*NUM_TAGS-1:0] ex_vector,
    output wire [    `OOE_NUM_PORTS*`OOE_XLEN-1:0] ex_src1,
    output wire [    `OOE_NUM_PORTS*`OOE_XLEN-1:0] ex_src2
);

  localparam PORTS = `OOE_NUM_PORTS;
  localparam MOP_W = `OOE_MOP_W;
  localparam MASK_W = `OOE_BRMASK_W;
  localparam PREG_W = `OOE_PREG_W;
  localparam XLEN = `OOE_XLEN;
  localparam BUSES = `OOE_NUM_WB;

  // Register-file read port of each operand; the load port has no second one.
  function automatic integer src1_read_port;
    input integer port_index;
    begin
      if (port_index <= `OOE_PORT_LOAD) begin
        src1_read_port = 2 * port_index;
      end else begin
        src1_read_port = 2 * port_index - 1;
      end
    end
  endfunction

  function automatic integer src2_read_port;
    input integer port_index;
    begin
      src2_read_port = src1_read_port(port_index) + 1;
    end
  endfunction

  // result buses that carry the preg
  function automatic [BUSES-1:0] bus_select;
    input [PREG_W-1:0] preg;
    input [BUSES-1:0] bus_valid;
    input [BUSES*PREG_W-1:0] bus_preg;
    integer bus;
    begin
      for (bus = 0; bus < BUSES; bus = bus + 1) begin
        bus_select[bus] = bus_valid[bus] && (bus_preg[bus*PREG_W+:PREG_W] == preg);
      end
    end
  endfunction

  // data of the selected buses, zero with none
  function automatic [XLEN-1:0] bus_value;
    input [BUSES-1:0] select;
    input [BUSES*XLEN-1:0] bus_data;
    integer bus;
    begin
      bus_value = {XLEN{1'b0}};
      for (bus = 0; bus < BUSES; bus = bus + 1) begin
        bus_value = bus_value | (bus_data[bus*XLEN+:XLEN] & {XLEN{select[bus]}});
      end
    end
  endfunction

  wire [PORTS-1:0] ex_valid_live;
  wire [PORTS*MASK_W-1:0] ex_mask_live;
  wire [PORTS*NUM_TAGS-1:0] ex_vector_live;

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      localparam READ1 = src1_read_port(port);
      localparam READ2 = src2_read_port(port);
      localparam HAS_SRC2 = (port != `OOE_PORT_LOAD);

      wire [MOP_W-1:0] rr_mop = issue_mop[port*MOP_W+:MOP_W];
      wire [MASK_W-1:0] rr_mask = issue_br_mask[port*MASK_W+:MASK_W];
      wire rr_src1_valid = rr_mop[`OOE_MOP_SRC1_VALID];
      wire [PREG_W-1:0] rr_src1 = rr_mop[`OOE_MOP_SRC1_LSB+:PREG_W];

      reg ex_valid_reg;
      reg [MOP_W-1:0] ex_mop_reg;
      reg [MASK_W-1:0] ex_mask_reg;
      reg [NUM_TAGS-1:0] ex_vector_reg;
      reg [XLEN-1:0] operand1_reg;

      // RR STAGE
      // Gate the bus compares of both stages with registered valids (issue_issued,
      // ex_valid_reg), never with issue_valid or ex_valid. Those carry the cycle's kill,
      // flush and misspeculate, and the execute-stage compare of the load port lies on
      // the engine's slowest path, from the result buses to the load address.
      wire rr_read1 = issue_issued[port] && rr_src1_valid;
      wire [BUSES-1:0] rr_select1 = bus_select(rr_src1, wb_forward, wb_preg) & {BUSES{rr_read1}};

      assign rf_read_en[READ1] = issue_valid[port] && rr_src1_valid;
      assign rf_read_preg[READ1*PREG_W+:PREG_W] = rr_src1;

      always @(posedge clk) begin
        if (!rst_n) begin
          ex_valid_reg <= 1'b0;
        end else begin
          ex_valid_reg <= issue_valid[port] && !flush_valid &&
              !(kill_valid && |(rr_mask & kill_mask));
        end
      end

      always @(posedge clk) begin
        if (issue_valid[port]) begin
          ex_mop_reg <= rr_mop;
          ex_mask_reg <= rr_mask & ~resolve_mask;
          ex_vector_reg <= issue_vector[port*NUM_TAGS+:NUM_TAGS] & ~tag_clear;
          if (!rr_src1_valid) begin
            operand1_reg <= {XLEN{1'b0}};
          end else if (|rr_select1) begin
            operand1_reg <= bus_value(rr_select1, wb_data);
          end else begin
            operand1_reg <= rf_read_data[READ1*XLEN+:XLEN];
          end
        end
      end

      // EX STAGE
      wire ex_src1_valid = ex_mop_reg[`OOE_MOP_SRC1_VALID];
      wire ex_read1 = ex_valid_reg && ex_src1_valid;
      wire [BUSES-1:0] ex_select1 = bus_select(
          ex_mop_reg[`OOE_MOP_SRC1_LSB+:PREG_W], wb_forward, wb_preg
      ) & {BUSES{ex_read1}};

      assign ex_src1[port*XLEN+:XLEN] = (|ex_select1) ? bus_value(
          ex_select1, wb_data
      ) : operand1_reg;
      assign ex_issued[port] = ex_valid_reg;
      assign ex_valid_live[port] = ex_valid_reg && !flush_valid &&
          !(kill_valid && |(ex_mask_reg & kill_mask)) && !(|(ex_vector_reg & tag_misspeculate));
      assign ex_mask_live[port*MASK_W+:MASK_W] = ex_mask_reg & ~resolve_mask;
      assign ex_vector_live[port*NUM_TAGS+:NUM_TAGS] = ex_vector_reg & ~tag_clear;
      assign ex_mop[port*MOP_W+:MOP_W] = ex_mop_reg;

      if (HAS_SRC2) begin : g_src2
        wire rr_src2_valid = rr_mop[`OOE_MOP_SRC2_VALID];
        wire [PREG_W-1:0] rr_src2 = rr_mop[`OOE_MOP_SRC2_LSB+:PREG_W];
        wire rr_read2 = issue_issued[port] && rr_src2_valid;
        wire [BUSES-1:0] rr_select2 = bus_select(rr_src2, wb_forward, wb_preg) & {BUSES{rr_read2}};
        reg [XLEN-1:0] operand2_reg;

        assign rf_read_en[READ2] = issue_valid[port] && rr_src2_valid;
        assign rf_read_preg[READ2*PREG_W+:PREG_W] = rr_src2;

        always @(posedge clk) begin
          if (issue_valid[port]) begin
            if (!rr_src2_valid) begin
              operand2_reg <= {XLEN{1'b0}};
            end else if (|rr_select2) begin
              operand2_reg <= bus_value(rr_select2, wb_data);
            end else begin
              operand2_reg <= rf_read_data[READ2*XLEN+:XLEN];
            end
          end
        end

        wire ex_src2_valid = ex_mop_reg[`OOE_MOP_SRC2_VALID];
        wire ex_read2 = ex_valid_reg && ex_src2_valid;
        wire [BUSES-1:0] ex_select2 = bus_select(
            ex_mop_reg[`OOE_MOP_SRC2_LSB+:PREG_W], wb_forward, wb_preg
        ) & {BUSES{ex_read2}};

        assign ex_src2[port*XLEN+:XLEN] = (|ex_select2) ? bus_value(
            ex_select2, wb_data
        ) : operand2_reg;
      end else begin : g_no_src2
        assign ex_src2[port*XLEN+:XLEN] = {XLEN{1'b0}};
      end
    end
  endgenerate

  assign ex_valid   = ex_valid_live;
  assign ex_br_mask = ex_mask_live;
  assign ex_vector  = ex_vector_live;

endmodule
