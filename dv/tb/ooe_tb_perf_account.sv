`include "ooe_defs.vh"
`include "ooe_lap_defs.vh"

// CYCLE ACCOUNTING of the measured kernel calls
// A window opens at a retired read of mcycle and closes at the next one, so
// it covers exactly the call that a perf program measures. Each window prints
// one record group per line, and the counters restart at the next window.
// Every reference into the engine is hierarchical, so the module is left out
// of the netlist build.
module ooe_tb_perf_account (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         sleep,
    input logic [       `OOE_WIDTH-1:0] dispatch_valid,
    input logic [       `OOE_WIDTH-1:0] dispatch_ready,
    input logic [       `OOE_WIDTH-1:0] trace_valid,
    input logic [    `OOE_WIDTH*32-1:0] trace_insn
);

  localparam int LQ_DEPTH = `OOE_LQ_DEPTH;
  localparam int IQ_DEPTH = 24;
  localparam int MQ_DEPTH = 20;

  // LOAD PATHS
  localparam int PATH_PREDICTED = 0;
  localparam int PATH_HIT_SPEC = 1;
  localparam int PATH_UNTAGGED = 2;
  localparam int NUM_PATHS = 3;

  // RETIRE BLOCK REASONS, what the ROB head waits on
  localparam int HEAD_EMPTY = 0;
  localparam int HEAD_ISSUE = 1;  // row not yet selected
  localparam int HEAD_EXECUTE = 2;
  localparam int HEAD_LOAD_HIT = 3;  // load data in the pipe after a hit
  localparam int HEAD_LOAD_REPLAY = 9;  // load ready, waiting for its replay slot
  localparam int HEAD_LOAD_MISS = 4;
  localparam int HEAD_LOAD_STORE = 5;  // load held by a store
  localparam int HEAD_VERIFY = 6;  // done, row holds a pending tag
  localparam int HEAD_REMOVE = 7;  // done, row verified and not yet removed
  localparam int HEAD_OTHER = 8;
  localparam int NUM_HEAD = 10;

  // DISPATCH STALL REASONS, the resource that stopped the group
  localparam int STALL_FRONT = 0;  // decode buffer short
  localparam int STALL_CONTROL = 1;  // group ends after a control op
  localparam int STALL_RECOVER = 2;
  localparam int STALL_ROB = 3;
  localparam int STALL_IQ0 = 4;
  localparam int STALL_IQ0_CAP = 5;
  localparam int STALL_IQ1 = 6;
  localparam int STALL_IQ1_CAP = 7;
  localparam int STALL_MQ = 8;
  localparam int STALL_MQ_CAP = 9;
  localparam int STALL_LQ = 10;
  localparam int STALL_SQ = 11;
  localparam int STALL_CKPT = 12;
  localparam int STALL_PREG = 13;
  localparam int NUM_STALL = 14;

  // LOAD PORT USE at the address stage
  localparam int SLOT_LOAD = 0;  // queue issue of an unpredicted load
  localparam int SLOT_VERIFY = 1;  // verifying issue of a predicted load
  localparam int SLOT_ACCESS = 2;  // predicted access
  localparam int SLOT_REPLAY = 3;
  localparam int SLOT_ATOMIC = 4;
  localparam int SLOT_CACHE = 5;  // left free for the cache
  localparam int SLOT_IDLE = 6;
  localparam int NUM_SLOT = 7;

  // PREDICTED ACCESS WAITS, why a pending access did not take the address stage
  localparam int WAIT_PICK = 0;  // no pick of a pending entry offered
  localparam int WAIT_LOAD = 1;  // queue issue in the address stage
  localparam int WAIT_REPLAY = 2;
  localparam int WAIT_CACHE = 3;
  localparam int WAIT_ATOMIC = 4;
  localparam int NUM_WAIT = 5;

  // WRONG LAP CHECKS, by the offset of the checked address from the LAP's
  localparam int MISS_BEHIND = 0;  // LAP short by whole strides, count below the instances
  localparam int MISS_AHEAD = 1;  // LAP ahead by whole strides, trained address ahead
  localparam int MISS_UNCOUNTED = 2;  // no in-flight record counted the instance
  localparam int MISS_BASE = 3;  // issue on a wrong base, right after its reissue
  localparam int MISS_BREAK = 4;  // walk wrap or stride change
  localparam int NUM_MISS = 5;

  // WINDOW STATE
  bit          window_open;
  int          window_count;
  logic [ 7:0] window_spec_ctl;
  longint      cycles;
  longint      ops;
  longint      front_short;
  longint      retire_blocked;
  longint      head_wait     [NUM_HEAD];
  longint      stall         [NUM_STALL];
  longint      port_busy     [`OOE_NUM_PORTS];
  longint      load_slot     [NUM_SLOT];
  longint      load_inhibit;
  longint      path_count    [NUM_PATHS];
  longint      path_issue    [NUM_PATHS];  // rename to queue select
  longint      path_data     [NUM_PATHS];  // queue select to load bus
  longint      path_total    [NUM_PATHS];  // rename to load bus
  longint      predict_made;
  longint      predict_used;
  longint      predict_right;
  longint      predict_wrong;
  longint      predict_throttled;
  longint      predict_no_tag;
  longint      lap_right;  // every LAP address checked, used or not
  longint      lap_wrong;
  longint      hit_spec_fail;
  longint      issues;
  longint      reissues;
  longint      lq_replays;
  longint      tags_owned;
  longint      tags_exhausted;
  longint      lq_used;
  longint      mq_used;
  longint      mq_pending;
  longint      mshrs_busy;
  longint      mshrs_full;
  longint      access_wait   [NUM_WAIT];
  longint      access_sent;
  longint      access_delivered;
  longint      access_cancelled;
  longint      access_cancel_age;
  longint      access_missed;  // sent, not cancelled, delivered nothing
  longint      access_wrong;  // sent on an address that the verifying issue found wrong
  longint      line_reads;  // AXI line reads
  longint      wake_select;  // predicted-load selects
  longint      wake_pending;  // of them with a tag in the vector, so no counter
  longint      wake_delivered;  // of them with the access announced, so no counter either
  longint      wake_counter;  // of them that start the counter
  longint      wake_dc1;  // DC1 announcements of a predicted load's own read
  bit          entry_sent    [LQ_DEPTH];
  longint      verify_held;  // real data of a verifying issue held for the base's tags
  longint      lap_miss      [NUM_MISS];
  longint      fill_access;  // MSHRs taken by a predicted access
  longint      fill_speculative;  // by a load whose address waits for tags
  longint      fill_plain;  // by any other load
  longint      store_commits;  // store-queue entries committed
  longint      store_writes;  // words the cache took from the drain register
  longint      store_full;  // store queue full
  longint      store_committed;  // committed entries not yet released, summed per cycle
  longint      store_drain_wait;  // drain register valid and the cache not ready
  longint      store_array_wait;  // cache store buffer held behind a load's array read
  longint      store_starve;  // starve pulses of the cache
  bit          entry_counted [LQ_DEPTH];  // an in-flight record counted the instance
  logic [15:0] entry_stride  [LQ_DEPTH];  // entry stride at the lookup
  int          entry_miss    [LQ_DEPTH];  // class of the instance's wrong checks, or -1
  int          entry_misses  [LQ_DEPTH];  // its wrong checks in this window

  // PER LOAD-QUEUE ENTRY
  int          entry_path    [LQ_DEPTH];
  longint      entry_rename  [LQ_DEPTH];
  longint      entry_issue   [LQ_DEPTH];
  longint      entry_data    [LQ_DEPTH];
  logic [`OOE_PREG_W-1:0] entry_dst [LQ_DEPTH];
  longint      now;
  int          records;

  function automatic void clear_counters();
    cycles = 0;
    ops = 0;
    front_short = 0;
    retire_blocked = 0;
    load_inhibit = 0;
    predict_made = 0;
    predict_used = 0;
    predict_right = 0;
    predict_wrong = 0;
    predict_throttled = 0;
    predict_no_tag = 0;
    lap_right = 0;
    lap_wrong = 0;
    hit_spec_fail = 0;
    issues = 0;
    reissues = 0;
    lq_replays = 0;
    tags_owned = 0;
    tags_exhausted = 0;
    lq_used = 0;
    mq_used = 0;
    mq_pending = 0;
    mshrs_busy = 0;
    mshrs_full = 0;
    access_sent = 0;
    access_delivered = 0;
    access_cancelled = 0;
    access_cancel_age = 0;
    verify_held = 0;
    access_missed = 0;
    access_wrong = 0;
    line_reads = 0;
    wake_select = 0;
    wake_pending = 0;
    wake_delivered = 0;
    wake_counter = 0;
    wake_dc1 = 0;
    for (int i = 0; i < NUM_WAIT; i++) access_wait[i] = 0;
    for (int i = 0; i < NUM_MISS; i++) lap_miss[i] = 0;
    fill_access = 0;
    fill_speculative = 0;
    fill_plain = 0;
    store_commits = 0;
    store_writes = 0;
    store_full = 0;
    store_committed = 0;
    store_drain_wait = 0;
    store_array_wait = 0;
    store_starve = 0;
    for (int i = 0; i < NUM_HEAD; i++) head_wait[i] = 0;
    for (int i = 0; i < NUM_STALL; i++) stall[i] = 0;
    for (int i = 0; i < `OOE_NUM_PORTS; i++) port_busy[i] = 0;
    for (int i = 0; i < NUM_SLOT; i++) load_slot[i] = 0;
    for (int i = 0; i < NUM_PATHS; i++) begin
      path_count[i] = 0;
      path_issue[i] = 0;
      path_data[i]  = 0;
      path_total[i] = 0;
    end
  endfunction

  initial begin
    window_open = 0;
    window_count = 0;
    window_spec_ctl = '0;
    now = 0;
    records = 0;
    clear_counters();
    for (int e = 0; e < LQ_DEPTH; e++) begin
      entry_path[e] = PATH_UNTAGGED;
      entry_rename[e] = -1;
      entry_issue[e] = -1;
      entry_data[e] = -1;
      entry_dst[e] = '0;
      entry_sent[e] = 0;
      entry_counted[e] = 0;
      entry_stride[e] = '0;
      entry_miss[e] = -1;
      entry_misses[e] = 0;
    end
  end

  // csrrs rd, mcycle, x0 in any retired slot
  function automatic bit mcycle_read();
    logic [31:0] insn;
    for (int i = 0; i < `OOE_WIDTH; i++) begin
      insn = trace_insn[32*i+:32];
      if (trace_valid[i] && insn[6:0] == 7'h73 && insn[14:12] == 3'b010 && insn[19:15] == 5'd0 &&
          insn[31:20] == 12'hb00)
        return 1;
    end
    return 0;
  endfunction

  function automatic string spec_name(logic [7:0] spec_ctl);
    if (spec_ctl[1:0] == 2'b11) return "off";
    if (spec_ctl[1:0] == 2'b00) return "on";
    return $sformatf("ctl%02h", spec_ctl);
  endfunction

  function automatic string ratio(longint total, longint count);
    if (count == 0) return "-";
    return $sformatf("%0.2f", real'(total) / real'(count));
  endfunction

  function automatic void print_window();
    string head;
    head = $sformatf("tb: account %0d %s", window_count, spec_name(window_spec_ctl));
    $display("%s window cycles=%0d ops=%0d", head, cycles, ops);
    $display("%s front short=%0d", head, front_short);
    $display(
        "%s retire blocked=%0d empty=%0d issue=%0d execute=%0d load_hit=%0d load_replay=%0d load_miss=%0d load_store=%0d verify=%0d remove=%0d other=%0d",
        head, retire_blocked, head_wait[HEAD_EMPTY], head_wait[HEAD_ISSUE], head_wait[HEAD_EXECUTE],
        head_wait[HEAD_LOAD_HIT], head_wait[HEAD_LOAD_REPLAY], head_wait[HEAD_LOAD_MISS], head_wait[HEAD_LOAD_STORE],
        head_wait[HEAD_VERIFY], head_wait[HEAD_REMOVE], head_wait[HEAD_OTHER]);
    $display(
        "%s dispatch front=%0d control=%0d recover=%0d rob=%0d iq0=%0d iq0_cap=%0d iq1=%0d iq1_cap=%0d mq=%0d mq_cap=%0d lq=%0d sq=%0d ckpt=%0d preg=%0d",
        head, stall[STALL_FRONT], stall[STALL_CONTROL], stall[STALL_RECOVER], stall[STALL_ROB],
        stall[STALL_IQ0], stall[STALL_IQ0_CAP], stall[STALL_IQ1], stall[STALL_IQ1_CAP],
        stall[STALL_MQ], stall[STALL_MQ_CAP], stall[STALL_LQ], stall[STALL_SQ], stall[STALL_CKPT],
        stall[STALL_PREG]);
    $display("%s ports alu0=%0d mul=%0d alu1=%0d alu2=%0d div=%0d load=%0d store=%0d", head,
             port_busy[0], port_busy[1], port_busy[2], port_busy[3], port_busy[4], port_busy[5],
             port_busy[6]);
    $display(
        "%s load_port load=%0d verify=%0d access=%0d replay=%0d atomic=%0d cache=%0d idle=%0d inhibit=%0d",
        head, load_slot[SLOT_LOAD], load_slot[SLOT_VERIFY], load_slot[SLOT_ACCESS],
        load_slot[SLOT_REPLAY], load_slot[SLOT_ATOMIC], load_slot[SLOT_CACHE], load_slot[SLOT_IDLE],
        load_inhibit);
    $display(
        "%s loads predicted=%0d predicted_issue=%s predicted_data=%s predicted_total=%s hit_spec=%0d hit_spec_issue=%s hit_spec_data=%s hit_spec_total=%s untagged=%0d untagged_issue=%s untagged_data=%s untagged_total=%s",
        head, path_count[PATH_PREDICTED], ratio(path_issue[PATH_PREDICTED], path_count[PATH_PREDICTED]),
        ratio(path_data[PATH_PREDICTED], path_count[PATH_PREDICTED]),
        ratio(path_total[PATH_PREDICTED], path_count[PATH_PREDICTED]), path_count[PATH_HIT_SPEC],
        ratio(path_issue[PATH_HIT_SPEC], path_count[PATH_HIT_SPEC]),
        ratio(path_data[PATH_HIT_SPEC], path_count[PATH_HIT_SPEC]),
        ratio(path_total[PATH_HIT_SPEC], path_count[PATH_HIT_SPEC]), path_count[PATH_UNTAGGED],
        ratio(path_issue[PATH_UNTAGGED], path_count[PATH_UNTAGGED]),
        ratio(path_data[PATH_UNTAGGED], path_count[PATH_UNTAGGED]),
        ratio(path_total[PATH_UNTAGGED], path_count[PATH_UNTAGGED]));
    $display(
        "%s speculation made=%0d used=%0d right=%0d wrong=%0d throttled=%0d no_tag=%0d lap_right=%0d lap_wrong=%0d hit_fail=%0d issues=%0d replayed=%0d lq_replays=%0d",
        head, predict_made, predict_used, predict_right, predict_wrong, predict_throttled,
        predict_no_tag, lap_right, lap_wrong, hit_spec_fail, issues, reissues, lq_replays);
    $display(
        "%s access sent=%0d delivered=%0d cancelled=%0d cancel_age=%s wait_pick=%0d wait_load=%0d wait_replay=%0d wait_cache=%0d wait_atomic=%0d held=%0d missed=%0d wrong=%0d",
        head, access_sent, access_delivered, access_cancelled, ratio(access_cancel_age, access_cancelled),
        access_wait[WAIT_PICK], access_wait[WAIT_LOAD], access_wait[WAIT_REPLAY], access_wait[WAIT_CACHE],
        access_wait[WAIT_ATOMIC], verify_held, access_missed, access_wrong);
    $display("%s wakeup select=%0d pending=%0d delivered=%0d counter=%0d dc1=%0d", head,
             wake_select, wake_pending, wake_delivered, wake_counter, wake_dc1);
    $display("%s lap_check behind=%0d ahead=%0d uncounted=%0d base=%0d break=%0d", head,
             lap_miss[MISS_BEHIND], lap_miss[MISS_AHEAD], lap_miss[MISS_UNCOUNTED],
             lap_miss[MISS_BASE], lap_miss[MISS_BREAK]);
    $display("%s fills access=%0d speculative=%0d plain=%0d", head, fill_access, fill_speculative,
             fill_plain);
    $display("%s stores commits=%0d writes=%0d full=%0d committed=%s drain_wait=%0d array_wait=%0d starve=%0d",
             head, store_commits, store_writes, store_full, ratio(store_committed, cycles),
             store_drain_wait, store_array_wait, store_starve);
    $display("%s occupancy tags=%s tags_exhausted=%0d lq=%s mq=%s mq_pending=%s mshrs=%s mshrs_full=%0d line_reads=%0d",
             head, ratio(tags_owned, cycles), tags_exhausted, ratio(lq_used, cycles),
             ratio(mq_used, cycles), ratio(mq_pending, cycles), ratio(mshrs_busy, cycles), mshrs_full,
             line_reads);
    records++;
  endfunction

  // ---------------------------------------------------------------------------
  // ROB HEAD
  // ---------------------------------------------------------------------------
  // The head's row is looked up in every queue by its ROB index, as the
  // queues' retire check does.
  function automatic int head_reason();
    logic [`OOE_ROBE_W-1:0] entry;
    logic [`OOE_ROB_IDX_W-1:0] rob;
    bit found;
    bit issued;
    bit pending;
    logic [3:0] state;
    entry = ooe_tb_top.u_core.u_commit.u_retire.head_entry[`OOE_ROBE_W-1:0];
    rob = ooe_tb_top.u_core.head_rob[`OOE_ROB_IDX_W-1:0];
    if (!ooe_tb_top.u_core.u_commit.u_retire.head_valid[0]) return HEAD_EMPTY;

    found = 0;
    issued = 0;
    pending = 0;
    for (int r = 0; r < IQ_DEPTH; r++) begin
      if (ooe_tb_top.u_core.u_iq0.valid_reg[r] &&
          ooe_tb_top.u_core.u_iq0.rob_reg[r*`OOE_ROB_IDX_W+:`OOE_ROB_IDX_W] == rob) begin
        found = 1;
        issued = ooe_tb_top.u_core.u_iq0.issued_reg[r];
        pending = ooe_tb_top.u_core.u_iq0_viq.pending[r] || ooe_tb_top.u_core.u_iq0.own_valid_reg[r];
      end
      if (ooe_tb_top.u_core.u_iq1.valid_reg[r] &&
          ooe_tb_top.u_core.u_iq1.rob_reg[r*`OOE_ROB_IDX_W+:`OOE_ROB_IDX_W] == rob) begin
        found = 1;
        issued = ooe_tb_top.u_core.u_iq1.issued_reg[r];
        pending = ooe_tb_top.u_core.u_iq1_viq.pending[r] || ooe_tb_top.u_core.u_iq1.own_valid_reg[r];
      end
    end
    for (int r = 0; r < MQ_DEPTH; r++) begin
      if (ooe_tb_top.u_core.u_mq.valid_reg[r] &&
          ooe_tb_top.u_core.u_mq.rob_reg[r*`OOE_ROB_IDX_W+:`OOE_ROB_IDX_W] == rob) begin
        found = 1;
        issued = ooe_tb_top.u_core.u_mq.issued_reg[r];
        pending = ooe_tb_top.u_core.u_mq_viq.pending[r] || ooe_tb_top.u_core.u_mq.own_valid_reg[r];
      end
    end

    if (found && !issued) return HEAD_ISSUE;
    if (!entry[`OOE_ROBE_DONE]) begin
      if (!entry[`OOE_ROBE_IS_LOAD]) return HEAD_EXECUTE;
      state = ooe_tb_top.u_core.u_lsu.u_load.u_load_queue.state_reg[
          ooe_tb_top.u_core.u_lsu.u_load.u_load_queue.head_reg[`OOE_LQ_IDX_W-1:0]];
      case (state)
        4'd4, 4'd5: return HEAD_LOAD_MISS;  // fill or MSHR wait
        4'd3, 4'd6, 4'd10: return HEAD_LOAD_STORE;  // store address, drain or block wait
        4'd1: return HEAD_ISSUE;
        4'd7: return HEAD_LOAD_REPLAY;
        default: return HEAD_LOAD_HIT;
      endcase
    end
    if (found) return pending ? HEAD_VERIFY : HEAD_REMOVE;
    return HEAD_OTHER;
  endfunction

  // ---------------------------------------------------------------------------
  // RENAME GROUP
  // ---------------------------------------------------------------------------
  // The first slot that rename did not take is checked against each resource
  // in the order of the dispatch check, with the running counts of the slots
  // before it.
  function automatic int stall_reason();
    int iq0_used, iq1_used, mq_used_here, alloc_used, load_used, store_used;
    int first;
    bit ctrl_before;
    if (ooe_tb_top.u_core.u_front.u_dispatch.recover) return STALL_RECOVER;
    first = -1;
    for (int s = 0; s < `OOE_WIDTH; s++)
      if (first < 0 && !ooe_tb_top.u_core.u_front.u_dispatch.take[s]) first = s;
    if (!ooe_tb_top.u_core.u_front.u_dispatch.slot_valid[first]) return STALL_FRONT;

    iq0_used = 0;
    iq1_used = 0;
    mq_used_here = 0;
    alloc_used = 0;
    load_used = 0;
    store_used = 0;
    ctrl_before = 0;
    for (int s = 0; s <= first; s++) begin
      if (s == first && ctrl_before) return STALL_CONTROL;
      iq0_used += ooe_tb_top.u_core.u_front.u_dispatch.to_queue[0][s];
      iq1_used += ooe_tb_top.u_core.u_front.u_dispatch.to_queue[1][s];
      mq_used_here += ooe_tb_top.u_core.u_front.u_dispatch.to_queue[2][s];
      alloc_used += ooe_tb_top.u_core.u_front.u_dispatch.dst_alloc[s];
      load_used += ooe_tb_top.u_core.u_front.u_dispatch.is_load[s];
      store_used += ooe_tb_top.u_core.u_front.u_dispatch.is_store[s];
      ctrl_before |= ooe_tb_top.u_core.u_front.u_dispatch.is_ctrl[s];
    end
    if (first >= int'(ooe_tb_top.u_core.u_front.u_dispatch.rob_free_count)) return STALL_ROB;
    if (iq0_used > int'(ooe_tb_top.u_core.u_front.u_dispatch.iq0_avail))
      return ooe_tb_top.u_core.u_iq0.cap_block ? STALL_IQ0_CAP : STALL_IQ0;
    if (iq1_used > int'(ooe_tb_top.u_core.u_front.u_dispatch.iq1_avail))
      return ooe_tb_top.u_core.u_iq1.cap_block ? STALL_IQ1_CAP : STALL_IQ1;
    if (mq_used_here > int'(ooe_tb_top.u_core.u_front.u_dispatch.mq_avail))
      return ooe_tb_top.u_core.u_mq.cap_block ? STALL_MQ_CAP : STALL_MQ;
    if (load_used > int'(ooe_tb_top.u_core.u_front.u_dispatch.lq_free_count)) return STALL_LQ;
    if (store_used > int'(ooe_tb_top.u_core.u_front.u_dispatch.sq_free_count)) return STALL_SQ;
    if (ooe_tb_top.u_core.u_front.u_dispatch.is_ctrl[first] &&
        !ooe_tb_top.u_core.u_front.u_dispatch.ckpt_available)
      return STALL_CKPT;
    return STALL_PREG;
  endfunction

  // ---------------------------------------------------------------------------
  // LAP CHECKS
  // ---------------------------------------------------------------------------
  // A rename slot's instance is counted when a record matched its key or was
  // allocated for it in the predict cycle.
  function automatic bit lap_counted(int slot);
    if (ooe_tb_top.u_core.u_front.u_predict_stage.u_lap.slot_match[slot] != '0) return 1;
    for (int r = 0; r < `OOE_LAP_RECORDS; r++)
      if (ooe_tb_top.u_core.u_front.u_predict_stage.u_lap.record_allocate[r] &&
          ooe_tb_top.u_core.u_front.u_predict_stage.u_lap.predict_key_reg[
              ooe_tb_top.u_core.u_front.u_predict_stage.u_lap.record_slot[r]] ==
          ooe_tb_top.u_core.u_front.u_predict_stage.u_lap.predict_key_reg[slot])
        return 1;
    return 0;
  endfunction

  function automatic int lap_miss_class(int entry, logic [`OOE_PADDR_W-1:0] actual,
                                        logic [`OOE_PADDR_W-1:0] predicted);
    longint offset;
    longint stride;
    if (!entry_counted[entry]) return MISS_UNCOUNTED;
    offset = longint'(signed'({1'b0, actual})) - longint'(signed'({1'b0, predicted}));
    stride = longint'(signed'(entry_stride[entry]));
    if (stride == 0 || offset % stride != 0) return MISS_BREAK;
    // more strides than the load queue holds instances is a walk that wrapped
    if (offset / stride > LQ_DEPTH || offset / stride < -LQ_DEPTH) return MISS_BREAK;
    return (offset / stride > 0) ? MISS_BEHIND : MISS_AHEAD;
  endfunction

  // ---------------------------------------------------------------------------
  // PER-CYCLE COUNTS
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    int load_field;
    int entry;
    logic [`OOE_SQ_IDX_W:0] store_left;
    int path;
    now++;
    if (!rst_n) begin
      window_open = 0;
    end else if (!sleep) begin
      // load-queue entries, also outside a window so that a load renamed
      // before the window opens is tracked
      load_field = 0;
      if (!ooe_tb_top.u_core.u_front.u_dispatch.recover) begin
        for (int s = 0; s < `OOE_WIDTH; s++) begin
          if (ooe_tb_top.u_core.u_front.u_dispatch.take[s] &&
              ooe_tb_top.u_core.u_front.u_dispatch.is_load[s]) begin
            entry = (int'(ooe_tb_top.u_core.u_lsu.u_load.u_load_queue.tail_reg[`OOE_LQ_IDX_W-1:0]) +
                     load_field) % LQ_DEPTH;
            if (ooe_tb_top.u_core.u_front.u_dispatch.predicted[s]) path = PATH_PREDICTED;
            else if (ooe_tb_top.u_core.u_front.u_dispatch.tag_grant[s]) path = PATH_HIT_SPEC;
            else path = PATH_UNTAGGED;
            entry_path[entry] = path;
            entry_rename[entry] = now;
            entry_issue[entry] = -1;
            entry_data[entry] = -1;
            entry_sent[entry] = 0;
            entry_counted[entry] = lap_counted(s);
            entry_stride[entry] = ooe_tb_top.u_core.u_front.u_predict_stage.u_lap.slot_entry_stride[s];
            entry_miss[entry] = -1;
            entry_misses[entry] = 0;
            entry_dst[entry] = ooe_tb_top.u_core.u_front.u_dispatch.dst_alloc[s] ?
                ooe_tb_top.u_core.u_front.u_dispatch.dst_preg[s*`OOE_PREG_W+:`OOE_PREG_W] : '0;
            load_field++;
          end
        end
      end
      if (ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.take_access &&
          !ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.ex_in_pipe)
        entry_sent[int'(ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.access_idx)] = 1;
      if (ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.ex_load) begin
        entry = int'(ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.ex_lq);
        if (entry_issue[entry] < 0) entry_issue[entry] = now - 2;
      end
      if (ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.wb_valid) begin
        for (int e = 0; e < LQ_DEPTH; e++)
          if (entry_rename[e] >= 0 && entry_data[e] < 0 && entry_dst[e] != '0 &&
              entry_dst[e] == ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.wb_preg)
            entry_data[e] = now;
      end

      if (window_open) begin
        cycles++;
        ops += $countones(trace_valid);

        // front end
        if ($countones(dispatch_valid) < $countones(dispatch_ready)) front_short++;

        // retirement
        if (ooe_tb_top.u_core.u_commit.u_retire.retire_count == 0) begin
          retire_blocked++;
          head_wait[head_reason()]++;
        end

        // dispatch
        if (ooe_tb_top.u_core.u_front.u_dispatch.take_count != 3'd4 ||
            ooe_tb_top.u_core.u_front.u_dispatch.recover)
          stall[stall_reason()]++;

        // issue ports and the load port's address stage
        for (int p = 0; p < `OOE_NUM_PORTS; p++) port_busy[p] += ooe_tb_top.u_core.issue_valid[p];
        if (ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.ex_in_pipe)
          load_slot[ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.ex_predicted ? SLOT_VERIFY : SLOT_LOAD]++;
        else if (ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.take_replay) load_slot[SLOT_REPLAY]++;
        else if (ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.take_access) load_slot[SLOT_ACCESS]++;
        else if (ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.take_atomic) load_slot[SLOT_ATOMIC]++;
        else if (ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.slot_starve) load_slot[SLOT_CACHE]++;
        else load_slot[SLOT_IDLE]++;
        if (ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.load_select_inhibit) load_inhibit++;
        if (ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.take_replay) lq_replays++;

        // predicted accesses: waits, and entries whose row was selected before the access went
        if (ooe_tb_top.u_core.u_lsu.u_load.u_load_queue.pending_vec != '0 &&
            !ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.take_access) begin
          if (!ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.access_valid) access_wait[WAIT_PICK]++;
          else if (ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.ex_in_pipe) access_wait[WAIT_LOAD]++;
          else if (ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.take_replay) access_wait[WAIT_REPLAY]++;
          else if (ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.slot_starve) access_wait[WAIT_CACHE]++;
          else access_wait[WAIT_ATOMIC]++;
        end
        if (ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.take_access &&
            !ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.ex_in_pipe)
          access_sent++;
        if (ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.access_done_valid &&
            ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.access_done_deliver)
          access_delivered++;
        if (ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.access_done_valid &&
            !ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.access_done_deliver &&
            !ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.d1_cancel)
          access_missed++;
        if (ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.ex_predicted &&
            !ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.ex_match &&
            entry_sent[int'(ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.ex_lq)])
          access_wrong++;
        if (ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.d1_live &&
            ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.d1_predicted_reg &&
            ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.d1_deliver &&
            ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.d1_check_pass &&
            (ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.d1_vector_reg &
             ~ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.tag_clear) != '0)
          verify_held++;
        for (int e = 0; e < LQ_DEPTH; e++) begin
          if (ooe_tb_top.u_core.u_lsu.u_load.u_load_queue.pending_reg[e] &&
              ooe_tb_top.u_core.u_lsu.u_load.u_load_queue.in_queue[e] &&
              !ooe_tb_top.u_core.u_lsu.u_load.u_load_queue.is_killed[e] &&
              !ooe_tb_top.u_core.u_lsu.u_load.u_load_queue.pending_vec[e]) begin
            access_cancelled++;
            if (entry_rename[e] >= 0) access_cancel_age += now - entry_rename[e];
          end
        end

        // wakeup of predicted loads at their select
        if (ooe_tb_top.u_core.load_select_predicted) wake_select++;
        if (ooe_tb_top.u_core.load_select_pending) wake_pending++;
        if (ooe_tb_top.u_core.load_select_predicted &&
            ooe_tb_top.u_core.u_scoreboard.ready_reg[
                ooe_tb_top.u_core.select_dst_preg[`OOE_PORT_LOAD*`OOE_PREG_W+:`OOE_PREG_W]])
          wake_delivered++;
        else if (ooe_tb_top.u_core.load_select_predicted &&
                 ooe_tb_top.u_core.sb_select_own_valid[`OOE_PORT_LOAD])
          wake_counter++;
        if (ooe_tb_top.u_core.load_announce_valid &&
            ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.d1_queue_reg &&
            ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.d1_predicted_reg &&
            !ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.d1_skip_reg)
          wake_dc1++;

        // predictions of the loads that rename takes
        if (!ooe_tb_top.u_core.u_front.u_dispatch.recover) begin
          for (int s = 0; s < `OOE_WIDTH; s++) begin
            if (ooe_tb_top.u_core.u_front.u_dispatch.take[s] &&
                ooe_tb_top.u_core.u_front.u_predict_stage.plain_load[s] &&
                ooe_tb_top.u_core.u_front.u_predict_stage.lap_predict_valid[s] &&
                ooe_tb_top.u_core.u_front.u_predict_stage.base_pending[s]) begin
              predict_made++;
              if (!ooe_tb_top.u_core.u_front.u_predict_stage.addr_allow[s]) predict_throttled++;
              else if (!ooe_tb_top.u_core.u_front.u_dispatch.tag_grant[s]) predict_no_tag++;
              else predict_used++;
            end
          end
        end
        if (ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.ex_predicted) begin
          if (ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.ex_match) predict_right++;
          else predict_wrong++;
        end
        if (ooe_tb_top.u_core.addr_train_valid) begin
          entry = int'(ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.d1_lq_reg);
          if (ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.d1_match_reg) begin
            lap_right++;
            // a wrong check of this instance came from an issue on a wrong base
            if (entry_miss[entry] >= 0 && entry_misses[entry] > 0) begin
              lap_miss[entry_miss[entry]] -= entry_misses[entry];
              lap_miss[MISS_BASE] += entry_misses[entry];
            end
            entry_miss[entry] = -1;
            entry_misses[entry] = 0;
          end else begin
            lap_wrong++;
            if (entry_miss[entry] < 0)
              entry_miss[entry] = lap_miss_class(entry,
                  ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.d1_addr_reg[`OOE_PADDR_W-1:0],
                  ooe_tb_top.u_core.u_lsu.u_load.u_load_queue.lap_addr_reg[entry]);
            lap_miss[entry_miss[entry]]++;
            entry_misses[entry]++;
          end
        end
        if (ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.report_valid &&
            !ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.report_pass)
          hit_spec_fail++;
        issues += $countones(ooe_tb_top.u_core.u_iq0.select_rows) +
            $countones(ooe_tb_top.u_core.u_iq1.select_rows) +
            $countones(ooe_tb_top.u_core.u_mq.select_rows);
        reissues += $countones(ooe_tb_top.u_core.u_iq0_viq.reissue_rows) +
            $countones(ooe_tb_top.u_core.u_iq1_viq.reissue_rows) +
            $countones(ooe_tb_top.u_core.u_mq_viq.reissue_rows);

        // occupancy
        tags_owned += $countones(ooe_tb_top.u_core.u_tag_pool.owned);
        if (ooe_tb_top.u_core.u_tag_pool.free_count == 0) tags_exhausted++;
        lq_used += LQ_DEPTH - int'(ooe_tb_top.u_core.u_lsu.u_load.u_load_queue.free_count);
        mq_used += MQ_DEPTH - int'(ooe_tb_top.u_core.u_mq.free_count);
        mq_pending += int'(ooe_tb_top.u_core.u_mq.pending_count_reg);
        mshrs_busy += $countones(ooe_tb_top.u_core.u_dcache.u_mshr.busy);
        if (&ooe_tb_top.u_core.u_dcache.u_mshr.busy) mshrs_full++;
        if (ooe_tb_top.axi_arvalid && ooe_tb_top.axi_arready) line_reads++;
        // store drain
        store_commits += int'(ooe_tb_top.u_core.u_lsu.u_store_queue.commit_count);
        if (ooe_tb_top.u_core.dc_store_valid && ooe_tb_top.u_core.dc_store_ready) store_writes++;
        if (ooe_tb_top.u_core.dc_store_valid && !ooe_tb_top.u_core.dc_store_ready)
          store_drain_wait++;
        if (ooe_tb_top.u_core.u_lsu.u_store_queue.free_count == 0) store_full++;
        store_left = ooe_tb_top.u_core.u_lsu.u_store_queue.commit_reg -
            ooe_tb_top.u_core.u_lsu.u_store_queue.head_reg;
        store_committed += int'(store_left);
        if (ooe_tb_top.u_core.u_dcache.u_ctrl.idle_store &&
            ooe_tb_top.u_core.u_dcache.u_ctrl.load_blocked)
          store_array_wait++;
        if (ooe_tb_top.u_core.u_dcache.starve) store_starve++;

        if (ooe_tb_top.u_core.u_dcache.dc1_alloc) begin
          if (ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.d1_access_reg) fill_access++;
          else if ((ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.d1_vector_reg &
                    ~ooe_tb_top.u_core.u_lsu.u_load.u_load_pipe.tag_clear) != '0)
            fill_speculative++;
          else fill_plain++;
        end
      end

      // Delays are taken at commit, so loads of the killed path never count.
      for (int c = 0; c < int'(ooe_tb_top.u_core.u_lsu.u_load.u_load_queue.commit_count); c++) begin
        entry = (int'(ooe_tb_top.u_core.u_lsu.u_load.u_load_queue.head_reg[`OOE_LQ_IDX_W-1:0]) + c) %
            LQ_DEPTH;
        if (window_open && entry_rename[entry] >= 0 && entry_issue[entry] >= 0 &&
            entry_data[entry] >= 0) begin
          path = entry_path[entry];
          path_count[path]++;
          path_issue[path] += entry_issue[entry] - entry_rename[entry];
          path_data[path] += entry_data[entry] - entry_issue[entry];
          path_total[path] += entry_data[entry] - entry_rename[entry];
        end
        entry_rename[entry] = -1;
      end

      // window edges
      if (mcycle_read()) begin
        if (window_open) begin
          print_window();
          window_open = 0;
        end else begin
          clear_counters();
          for (int e = 0; e < LQ_DEPTH; e++) begin
            entry_miss[e]   = -1;
            entry_misses[e] = 0;
          end
          window_count++;
          window_spec_ctl = ooe_tb_top.u_core.spec_ctl;
          window_open = 1;
        end
      end
    end
  end

  final if (window_open) $display("tb: account %0d window left open at the end of the run", window_count);

endmodule
