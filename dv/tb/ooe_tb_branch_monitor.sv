`include "ooe_defs.vh"

// BRANCH PORT MONITOR
// Keeps every op accepted at the dispatch port, with the npc the front end
// gave it, until it retires or is discarded, and checks m_branch_mispredict
// against those npcs and against the redirects that follow. A discard is only
// applied where no op that the engine still holds can be dropped, so the
// window may keep dead ops for a while but never loses a live one.
module ooe_tb_branch_monitor (
    input logic                             clk,
    input logic                             rst_n,
    input logic [           `OOE_WIDTH-1:0] dispatch_valid,
    input logic [           `OOE_WIDTH-1:0] dispatch_ready,
    input logic [`OOE_WIDTH*`OOE_DOP_W-1:0] dispatch_op,
    input logic                             redirect_valid,
    input logic [                     63:0] redirect_pc,
    input logic [          `OOE_RDR_W-1:0] redirect_reason,
    input logic                             branch_valid,
    input logic [                     63:0] branch_pc,
    input logic                             branch_taken,
    input logic [                     63:0] branch_target,
    input logic                             branch_mispredict,
    input logic [                      1:0] branch_kind
);

  // Ops of a commit-time flush stay in the window this many cycles after the
  // redirect, because the trace shows retirements one cycle late.
  localparam int FLUSH_GRACE = 2;
  localparam int MAX_REPORTED = 10;

  typedef struct {
    logic [63:0] pc;
    logic [63:0] npc;
    bit          control;
    longint      segment;  // redirects before its acceptance
    longint      flushed_at;  // cycle of the commit-time flush, -1 while live
  } entry_t;

  entry_t window[$];
  longint cycle;
  longint segment;

  // COUNTS
  int     errors;
  longint reports;
  longint mispredict_reports;
  longint reports_exact;  // every candidate op agreed on the bit
  longint reports_mixed;
  longint branch_redirects;
  longint flushes;
  longint retire_checks;  // retired control ops checked against the model's next pc
  longint retire_mixed;
  int     most_entries;

  initial begin
    errors = 0;
    reports = 0;
    mispredict_reports = 0;
    reports_exact = 0;
    reports_mixed = 0;
    branch_redirects = 0;
    flushes = 0;
    retire_checks = 0;
    retire_mixed = 0;
    most_entries = 0;
    cycle = 0;
    segment = 0;
  end

  function automatic void error(string message);
    if (errors < MAX_REPORTED) $display("ERROR branch monitor: cycle %0d %s", cycle, message);
    errors++;
  endfunction

  function automatic bit candidate(int i, logic [63:0] pc);
    return window[i].control && window[i].pc == pc &&
        (window[i].flushed_at < 0 || cycle <= window[i].flushed_at + 1);
  endfunction

  // REPORT CHECK
  // Some op in flight at the report's pc must have an npc that gives the
  // reported bit. When every such op has the same npc the check is exact.
  function automatic void check_report(logic [63:0] next_pc);
    int agree = 0;
    int disagree = 0;
    for (int i = 0; i < window.size(); i++) begin
      if (!candidate(i, branch_pc)) continue;
      if ((window[i].npc != next_pc) == branch_mispredict) agree++;
      else disagree++;
    end
    if (agree == 0 && disagree == 0)
      error($sformatf("m_branch report at pc %h with no control op in flight at that pc", branch_pc));
    else if (agree == 0)
      error($sformatf("m_branch report at pc %h next pc %h mispredict %0d, but no op in flight at that pc has an npc that gives it",
                      branch_pc, next_pc, branch_mispredict));
    else if (disagree == 0) reports_exact++;
    else reports_mixed++;
  endfunction

  // BRANCH REDIRECT
  // The mispredicted op is one of the ops at the reported pc whose npc is not
  // the redirect pc. Everything after the youngest of them is discarded,
  // which is after the real one whichever it is.
  function automatic void branch_discard(logic [63:0] pc, logic [63:0] target);
    int youngest = -1;
    for (int i = 0; i < window.size(); i++)
      if (candidate(i, pc) && window[i].npc != target) youngest = i;
    if (youngest < 0) begin
      error($sformatf("BRANCH redirect to %h with no op at pc %h predicted elsewhere", target, pc));
      return;
    end
    while (window.size() > youngest + 1) void'(window.pop_back());
  endfunction

  // RETIREMENT
  // The retired op is taken to be the oldest op in the window at its pc.
  // Every older op has retired or was discarded, so it is dropped.
  function automatic int retire(logic [63:0] pc, output entry_t retired);
    int found = -1;
    for (int i = 0; i < window.size(); i++) begin
      if (window[i].pc == pc) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      error($sformatf("op at pc %h retired, but no op accepted at that pc is in flight", pc));
      return 0;
    end
    retired = window[found];
    for (int i = 0; i <= found; i++) void'(window.pop_front());
    return 1;
  endfunction

  // Called by the trace check for a retired control op, with the model's
  // outcome. Returns the bit its m_branch report must carry, or -1 when
  // another op in the window at that pc would give the other bit, because
  // the oldest one may be a discarded copy.
  //
  // An op taken for a retired control op whose npc was wrong ended its
  // segment. If it was that op, a redirect discarded the rest of the segment.
  // If it was an older copy already discarded, so was the rest of the
  // segment. The rest is dropped either way.
  function automatic int retire_control(logic [63:0] pc, logic [63:0] model_next);
    entry_t retired;
    bit other = 0;
    bit wrong;
    if (!retire(pc, retired)) return -1;
    wrong = retired.npc != model_next;
    foreach (window[i])
      if (window[i].control && window[i].pc == pc && (window[i].npc != model_next) != wrong) other = 1;
    if (wrong)
      while (window.size() != 0 && window[0].segment == retired.segment) void'(window.pop_front());
    if (other) begin
      retire_mixed++;
      return -1;
    end
    retire_checks++;
    return int'(wrong);
  endfunction

  function automatic void retire_other(logic [63:0] pc);
    entry_t retired;
    void'(retire(pc, retired));
  endfunction

  always @(posedge clk) begin
    logic [63:0] next_pc;
    bit misaligned;
    entry_t entry;
    cycle++;
    if (!rst_n) begin
      window.delete();
    end else begin

      // report
      next_pc = branch_taken ? branch_target : branch_pc + 64'd4;
      misaligned = branch_taken && branch_target[1:0] != 2'b00;
      if (branch_valid) begin
        reports++;
        if (branch_mispredict) mispredict_reports++;
        check_report(next_pc);
      end

      // A mispredicted report comes with its redirect in the same cycle, and
      // a commit-time flush of that cycle takes the redirect's place.
      if (branch_valid && branch_mispredict && !misaligned && !redirect_valid)
        error($sformatf("mispredicted m_branch report at pc %h, next pc %h, with no redirect",
                        branch_pc, next_pc));
      if (redirect_valid && redirect_reason == `OOE_RDR_BRANCH) begin
        branch_redirects++;
        if (!branch_valid || !branch_mispredict)
          error($sformatf("BRANCH redirect to %h without a mispredicted m_branch report", redirect_pc));
        else if (next_pc != redirect_pc)
          error($sformatf("BRANCH redirect to %h with a mispredicted report at pc %h, next pc %h",
                          redirect_pc, branch_pc, next_pc));
        else branch_discard(branch_pc, redirect_pc);
      end else if (redirect_valid) begin
        flushes++;
        foreach (window[i]) if (window[i].flushed_at < 0) window[i].flushed_at = cycle;
      end

      // accepted ops, discarded by the engine in a redirect cycle
      if (redirect_valid) segment++;
      else begin
        for (int s = 0; s < `OOE_WIDTH; s++) begin
          if (dispatch_valid[s] && dispatch_ready[s]) begin
            entry.pc = dispatch_op[s*`OOE_DOP_W+`OOE_DOP_PC_LSB+:64];
            entry.npc = dispatch_op[s*`OOE_DOP_W+`OOE_DOP_NPC_LSB+:64];
            entry.control = dispatch_op[s*`OOE_DOP_W+`OOE_DOP_OPC_LSB+:4] inside {
                `OOE_OPC_BRANCH, `OOE_OPC_JAL, `OOE_OPC_JALR};
            entry.segment = segment;
            entry.flushed_at = -1;
            window.push_back(entry);
          end
        end
      end

      // flushed ops leave once their retirements have been traced
      for (int i = window.size() - 1; i >= 0; i--)
        if (window[i].flushed_at >= 0 && cycle > window[i].flushed_at + FLUSH_GRACE)
          window.delete(i);
      if (window.size() > most_entries) most_entries = window.size();

    end
  end

  function automatic int report();
    $display("tb: m_branch_mispredict: %0d reports, %0d mispredicted, %0d BRANCH redirects paired, %0d commit-time flushes",
             reports, mispredict_reports, branch_redirects, flushes);
    $display("tb: m_branch_mispredict: %0d reports exact on the window, %0d with ops of both npcs at the pc, %0d retired control ops checked against the model, %0d not told apart, window at most %0d ops",
             reports_exact, reports_mixed, retire_checks, retire_mixed, most_entries);
    if (errors != 0) $display("ERROR branch monitor: %0d errors", errors);
    return errors;
  endfunction

endmodule
