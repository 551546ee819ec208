// Invariants of the integer cluster, bound into ooe_int_cluster.
`include "ooe_defs.vh"

module ooe_int_cluster_checker #(
    parameter NUM_TAGS = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       div_ex_valid,
    input logic                       flush_valid,
    input logic                       kill_valid,
    input logic [  `OOE_BRMASK_W-1:0] kill_mask,
    input logic [  `OOE_BRMASK_W-1:0] resolve_mask,
    input logic [                3:0] wb_valid,
    input logic [                3:0] cmpl_valid,
    input logic [3*`OOE_BRMASK_W-1:0] alu_mask,
    input logic [5*`OOE_BRMASK_W-1:0] ex_br_mask,
    input logic [2*`OOE_BRMASK_W-1:0] mul_mask,        // M2, M3
    input logic                       div_start,
    input logic                       mul_out_valid,
    input logic                       mul_out_raw,
    input logic [  `OOE_BRMASK_W-1:0] mul_out_mask,
    input logic                       div_out_valid,
    input logic                       div_out_raw,
    input logic [  `OOE_BRMASK_W-1:0] div_out_mask,
    input logic                       div_busy,
    input logic                       div_abandon,
    input logic                       div_inhibit,
    input logic                       div_announce_valid,
    input logic                       skip_enter,
    input logic [                2:0] skip_valid,
    input logic                       skip_take,
    input logic [  `OOE_BRMASK_W-1:0] skip_head_mask,
    input logic                       branch_fire,
    input logic                       branch_fire_at_execute,
    input logic [    `OOE_CKPT_W-1:0] branch_ckpt,
    input logic                       branch_fire_verified,
    input logic [  `OOE_NUM_CKPT-1:0] branch_resolved,
    input logic                       brk_kill_valid,
    input logic [  `OOE_BRMASK_W-1:0] brk_kill_mask,
    input logic [  `OOE_BRMASK_W-1:0] brk_resolve_mask,

    // TAG VECTORS IN FLIGHT
    input logic [  NUM_TAGS-1:0] tag_misspeculate,
    input logic [  NUM_TAGS-1:0] tag_owned,
    input logic [           4:0] ex_valid,
    input logic [5*NUM_TAGS-1:0] ex_vector,
    input logic [           2:0] alu_valid,
    input logic [3*NUM_TAGS-1:0] alu_vector,
    input logic [           2:0] mul_valid,         // M2, M3, result
    input logic [3*NUM_TAGS-1:0] mul_vector,
    input logic [  NUM_TAGS-1:0] div_vector,
    input logic                  div_slot1,
    input logic                  div_slot2,
    input logic [3*NUM_TAGS-1:0] skip_vector
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic logic hit(input logic [`OOE_BRMASK_W-1:0] mask);
    return flush_valid || (kill_valid && |(mask & kill_mask));
  endfunction

  // DIVIDER OCCUPANCY
  a_div_single :
  assert property (div_ex_valid |-> !div_busy)
  else $error("divide entered execute while the divider is busy");

  a_div_inhibit :
  assert property (div_busy |-> div_inhibit)
  else $error("divider busy without div_inhibit");

  // DIVIDES WITHOUT A DESTINATION
  a_skip_room :
  assert property (skip_enter |-> !(&skip_valid))
  else $error("divide without a destination finds its queue full");

  a_skip_killed :
  assert property (skip_take |-> !hit(skip_head_mask))
  else $error("killed divide without a destination completes");

  a_skip_inhibit :
  assert property ((|skip_valid) |-> div_inhibit)
  else $error("divide queue occupied without div_inhibit");

  // MUL/DIV BUS
  a_bus_exclusive :
  assert property (!(mul_out_raw && div_out_raw))
  else $error("multiplier and divider both drive the MUL/DIV bus");

  a_announce_write :
  assert property (div_announce_valid ##1 !div_abandon |=> (div_out_valid || div_abandon))
  else $error("divider announcement not followed by its bus write two cycles later");

  // KILLED OPS
  genvar alu;
  generate
    for (alu = 0; alu < 3; alu = alu + 1) begin : g_alu
      a_alu_killed :
      assert property (cmpl_valid[alu] |-> !hit(alu_mask[alu*`OOE_BRMASK_W+:`OOE_BRMASK_W]))
      else $error("ALU%0d completes a killed op", alu);
    end
  endgenerate

  a_mul_killed :
  assert property (mul_out_valid |-> !hit(mul_out_mask))
  else $error("multiplier completes a killed op");

  a_div_killed :
  assert property (div_out_valid |-> !hit(div_out_mask))
  else $error("divider completes a killed op");

  // STAGE MASKS
  // A stage mask loads only with its op, or on a resolve where the stage holds
  // an op for more than a cycle, so every valid stage must see the mask of its
  // own op with every resolve since its issue applied.
  generate
    for (alu = 0; alu < 3; alu = alu + 1) begin : g_alu_mask
      localparam integer PORT = (alu == 0) ? 0 : alu + 1;

      a_alu_mask :
      assert property (alu_valid[alu] |-> alu_mask[alu*`OOE_BRMASK_W+:`OOE_BRMASK_W] == $past(
          ex_br_mask[PORT*`OOE_BRMASK_W+:`OOE_BRMASK_W] & ~resolve_mask
      ))
      else $error("ALU%0d holds a mask other than its op's", alu);
    end
  endgenerate

  a_mul_stage2_mask :
  assert property (mul_valid[0] |-> mul_mask[0+:`OOE_BRMASK_W] == $past(
      ex_br_mask[1*`OOE_BRMASK_W+:`OOE_BRMASK_W] & ~resolve_mask
  ))
  else $error("multiplier M2 holds a mask other than its op's");

  a_mul_stage3_mask :
  assert property (mul_valid[1] |-> mul_mask[`OOE_BRMASK_W+:`OOE_BRMASK_W] == $past(
      mul_mask[0+:`OOE_BRMASK_W] & ~resolve_mask
  ))
  else $error("multiplier M3 holds a mask other than its op's");

  a_mul_out_mask :
  assert property (mul_valid[2] |-> mul_out_mask == $past(
      mul_mask[`OOE_BRMASK_W+:`OOE_BRMASK_W] & ~resolve_mask
  ))
  else $error("multiplier result holds a mask other than its op's");

  a_div_mask_loads :
  assert property (div_start |=> div_out_mask == $past(
      ex_br_mask[4*`OOE_BRMASK_W+:`OOE_BRMASK_W] & ~resolve_mask
  ))
  else $error("divider holds a mask other than its op's");

  a_div_mask_resolved :
  assert property (div_busy |-> (div_out_mask & $past(resolve_mask)) == '0)
  else $error("divider mask keeps a resolved branch");

  a_skip_mask_resolved :
  assert property (skip_valid[0] |-> (skip_head_mask & $past(resolve_mask)) == '0)
  else $error("divide queue mask keeps a resolved branch");

  a_write_completes :
  assert property ((wb_valid & ~cmpl_valid) == 4'b0)
  else $error("register write without completion");

  // MISSPECULATE KILLS
  function automatic logic doomed(input logic [NUM_TAGS-1:0] vector);
    return |(vector & tag_misspeculate);
  endfunction

  function automatic logic stale(input logic [NUM_TAGS-1:0] vector);
    return |(vector & ~tag_owned);
  endfunction

  generate
    for (alu = 0; alu < 3; alu = alu + 1) begin : g_alu_vector
      a_alu_misspeculated :
      assert property ((cmpl_valid[alu] || wb_valid[alu]) |-> !doomed(
          alu_vector[alu*NUM_TAGS+:NUM_TAGS]
      ))
      else $error("ALU%0d writes or completes an op holding a misspeculated tag", alu);

      a_alu_owned :
      assert property (alu_valid[alu] |-> !stale(alu_vector[alu*NUM_TAGS+:NUM_TAGS]))
      else $error("ALU%0d holds a free tag", alu);
    end
  endgenerate

  genvar port;
  generate
    for (port = 0; port < 5; port = port + 1) begin : g_ex_vector
      a_ex_misspeculated :
      assert property (ex_valid[port] |-> !doomed(ex_vector[port*NUM_TAGS+:NUM_TAGS]))
      else $error("port %0d executes an op holding a misspeculated tag", port);

      a_ex_owned :
      assert property (ex_valid[port] |-> !stale(ex_vector[port*NUM_TAGS+:NUM_TAGS]))
      else $error("port %0d executes an op holding a free tag", port);
    end
  endgenerate

  generate
    for (port = 0; port < 3; port = port + 1) begin : g_mul_vector
      a_mul_owned :
      assert property (mul_valid[port] |-> !stale(mul_vector[port*NUM_TAGS+:NUM_TAGS]))
      else $error("multiplier stage %0d holds a free tag", port + 2);
    end
  endgenerate

  a_mul_misspeculated :
  assert property (mul_out_valid |-> !doomed(mul_vector[2*NUM_TAGS+:NUM_TAGS]))
  else $error("multiplier writes or completes an op holding a misspeculated tag");

  a_div_misspeculated :
  assert property ((div_out_valid || div_announce_valid) |-> !doomed(div_vector))
  else $error("divider announces or completes an op holding a misspeculated tag");

  a_div_owned :
  assert property (div_busy |-> !stale(div_vector))
  else $error("divider holds a free tag");

  // A killed divide leaves nothing behind that could reach the bus.
  a_div_abandon_quiet :
  assert property (div_abandon |=> !div_busy && !div_slot1 && !div_slot2)
  else $error("abandoned divide still in progress");

  a_skip_misspeculated :
  assert property (skip_take |-> !doomed(skip_vector[0+:NUM_TAGS]))
  else $error("divide without a destination completes holding a misspeculated tag");

  generate
    for (port = 0; port < 3; port = port + 1) begin : g_skip_vector
      a_skip_owned :
      assert property (skip_valid[port] |-> !stale(skip_vector[port*NUM_TAGS+:NUM_TAGS]))
      else $error("divide queue entry %0d holds a free tag", port);
    end
  endgenerate

  // A branch fires only once its row is verified, and the row's vector is the execution's,
  // so a resolution never waits with a tag. A resolution held unverified would be dropped
  // by branch_reissued, which the same misspeculate raises.
  a_branch_fire_empty :
  assert property (branch_fire_at_execute |-> (ex_vector[0+:NUM_TAGS] == '0))
  else $error("branch fires with tags in its vector");

  // RECOVERY BROADCASTS
  a_kill_onehot :
  assert property (brk_kill_valid |-> $onehot(brk_kill_mask))
  else $error("kill mask not one-hot");

  a_kill_idle_mask :
  assert property (!brk_kill_valid |-> (brk_kill_mask == '0))
  else $error("kill mask set without kill");

  a_resolve_kill_disjoint :
  assert property ((brk_resolve_mask & brk_kill_mask) == '0)
  else $error("one checkpoint resolved and killed in the same cycle");

  a_recovery_inputs_disjoint :
  assert property (kill_valid |-> ((resolve_mask & kill_mask) == '0))
  else $error("resolve and kill of one checkpoint arrive together");

  a_resolve_onehot :
  assert property ($onehot0(brk_resolve_mask))
  else $error("more than one checkpoint resolved in a cycle");

  a_resolve_once :
  assert property (branch_fire |-> !branch_resolved[branch_ckpt])
  else $error("checkpoint fired twice without a new prediction");

  // A branch fires only once its row is removed, whether at execute or later.
  a_fire_verified :
  assert property (branch_fire |-> branch_fire_verified)
  else $error("branch fired before its row was verified");

  a_known_valids :
  assert property (!$isunknown({wb_valid, cmpl_valid, div_announce_valid, brk_kill_valid}))
  else $error("unknown valid after reset");

endmodule

bind ooe_int_cluster ooe_int_cluster_checker #(
    .NUM_TAGS(NUM_TAGS)
) u_int_cluster_checker (
    .clk(clk),
    .rst_n(rst_n),
    .div_ex_valid(ex_valid[4]),
    .flush_valid(flush_valid),
    .kill_valid(kill_valid),
    .kill_mask(kill_mask),
    .resolve_mask(resolve_mask),
    .wb_valid(wb_valid),
    .cmpl_valid(cmpl_valid),
    .alu_mask({alu_mask_reg[2], alu_mask_reg[1], alu_mask_reg[0]}),
    .ex_br_mask(ex_br_mask),
    .mul_mask({u_multiplier.stage3_mask_reg, u_multiplier.stage2_mask_reg}),
    .div_start(!u_divider.active && u_divider.ex_valid),
    .mul_out_valid(mul_out_valid),
    .mul_out_raw(u_multiplier.out_valid_reg),
    .mul_out_mask(mul_out_mask),
    .div_out_valid(div_out_valid),
    .div_out_raw(u_divider.slot2_reg),
    .div_out_mask(div_out_mask),
    .div_busy(div_busy),
    .div_abandon(div_abandon),
    .div_inhibit(div_inhibit),
    .div_announce_valid(div_announce_valid),
    .skip_enter        (skip_enter),
    .skip_valid        (skip_valid_reg),
    .skip_take         (skip_take),
    .skip_head_mask    (skip_mask_reg[0]),
    .branch_fire       (u_branch.fire),
    .branch_fire_at_execute(u_branch.ex_fire),
    .branch_ckpt       (u_branch.fire_ckpt),
    .branch_fire_verified(u_branch.verified_reg[u_branch.fire_ckpt] ||
                          u_branch.branch_verified[u_branch.fire_ckpt]),
    .branch_resolved   (u_branch.fired_reg),
    .brk_kill_valid    (brk_kill_valid),
    .brk_kill_mask     (brk_kill_mask),
    .brk_resolve_mask  (brk_resolve_mask),
    .tag_misspeculate  (tag_misspeculate),
    .tag_owned         (tag_owned),
    .ex_valid          (ex_valid),
    .ex_vector         (ex_vector),
    .alu_valid         (alu_valid_reg),
    .alu_vector        ({alu_vector_reg[2], alu_vector_reg[1], alu_vector_reg[0]}),
    .mul_valid         ({u_multiplier.out_valid_reg, u_multiplier.stage3_valid_reg,
                         u_multiplier.stage2_valid_reg}),
    .mul_vector        ({u_multiplier.out_vector_reg, u_multiplier.stage3_vector_reg,
                         u_multiplier.stage2_vector_reg}),
    .div_vector        (u_divider.vector_reg),
    .div_slot1         (u_divider.slot1_reg),
    .div_slot2         (u_divider.slot2_reg),
    .skip_vector       ({skip_vector_reg[2], skip_vector_reg[1], skip_vector_reg[0]})
);
