-- SIZES AND FIXES

const
  NUM_OPS: 4;
  NUM_TAGS: 2;
  QUEUE_DEPTH: 4;
  RESERVE: 2;
  CAP: 2;                 -- QUEUE_DEPTH - RESERVE
  IQ_PORTS: 1;            -- ALU port with branch unit
  MQ_PORTS: 2;            -- load port and store port
  MISS_MAX: 2;            -- a fill arrives within this many cycles
  LATE_MAX: 6;            -- the late register arrives within this many
  HOLD_MAX: 2;            -- cycles the front end may withhold an op
  REMOVE_MAX: 2;          -- removal latency target
  STALL_MAX: 15;          -- cycles without a retire

  -- Each switch restores one review fix. The fault runs set one to false.
  FIX_R1: true;           -- failing load marks its own column unavailable
  FIX_R2: true;           -- misspeculate kills in-flight holders
  FIX_R3: true;           -- clear mask also covers vectors written this cycle
  FIX_R5: true;           -- branch resolution is held across removal
  FIX_R7: true;           -- cap gate counts every port of the queue
  FIX_R8: true;           -- predicted access is cancelled by the row's issue
  FIX_A: true;            -- store forwards only with an empty vector
  FIX_B: true;            -- replay data of a predicted load waits for its vector
  FIX_W: true;            -- predicted load woken by counter passes only on a hit at its prediction
  FIX_S2: true;           -- predicted load with a pending vector starts no counter and holds its DC1 data
  FIX_C: true;            -- branch unit entry keeps resolved and verified bits

type
  op_t: 0..NUM_OPS - 1;
  src_t: 0..NUM_OPS + 1;  -- NUM_OPS is a ready register, NUM_OPS + 1 the late one
  tag_t: 1..NUM_TAGS;
  tag_or_none_t: 0..NUM_TAGS;
  vec_t: array [tag_t] of boolean;

  kind_t: enum { ALU, BRANCH, LOAD_PRED, LOAD_HIT, LOAD_PLAIN, STORE };
  value_t: enum { V_NONE, V_GOOD, V_BAD };
  stage_t: enum { S_IDLE, S_RENAME, S_QUEUE, S_REMOVED, S_RETIRED };
  predicted_access_t: enum { PA_NONE, PA_WAIT, PA_FLY1, PA_FLY2, PA_DONE, PA_MISS };
  real_access_t: enum { RA_NONE, RA_MISS, RA_BLOCKED, RA_HELD, RA_DONE };
  tag_state_t: enum { T_FREE, T_OWNED, T_RELEASE };

  program_t: record
    kind: kind_t;
    src1: src_t;          -- base for loads and stores
    src2: src_t;          -- store data
    forward: src_t;       -- older store a load overlaps, NUM_OPS if none
  end;

  op_state_t: record
    stage: stage_t;
    vec: vec_t;           -- rename register, then queue and VIQ row
    own: tag_or_none_t;
    predicted: boolean;   -- took a tag as a predicted load
    issued: boolean;      -- VIQ issued bit
    no_request: boolean;  -- queue no-request bit
    memo: boolean;
    exec: 0..3;           -- in-flight stage, 3 is the write of a counter wakeup
    woke: boolean;        -- this execution started the latency counter
    early: boolean;       -- read a counter-woken load whose write is still in flight
    exec_vec: vec_t;
    exec_bad: boolean;    -- the execution read a poisoned operand or a killed write
    hit: boolean;         -- check outcome, taken in the load's first stage
    pred_ok: boolean;     -- predicted address equals the true one
    pa: predicted_access_t;
    ra: real_access_t;
    ra_bad: boolean;      -- the real access used a wrong address
    miss_count: 0..MISS_MAX;
    mispredicted: boolean;
    resolved: boolean;
    resolved_taken: boolean;
    verified: boolean;    -- branch unit entry
    done: boolean;        -- redirect fired or checkpoint freed
    wait: 0..REMOVE_MAX + 1;
    sq_valid: boolean;
    sq_bad: boolean;
  end;

  reg_t: record
    avail: boolean;
    count: 0..1;
    value: value_t;
  end;

-- STATE

var
  program: array [op_t] of program_t;
  ops: array [op_t] of op_state_t;
  regs: array [op_t] of reg_t;
  cgt: array [op_t] of vec_t;
  ckpt_valid: boolean;
  ckpt_cgt: array [op_t] of vec_t;
  tags: array [tag_t] of tag_state_t;
  tag_owner: array [tag_t] of op_t;
  kill_pending: boolean;
  kill_branch: op_t;
  late_avail: boolean;
  late_count: 0..LATE_MAX;
  next_rename: 0..NUM_OPS;
  retire_ptr: 0..NUM_OPS;
  stall: 0..STALL_MAX;
  holds_left: 0..HOLD_MAX;

-- HELPERS

function empty(v: vec_t): boolean;
begin
  for t: tag_t do
    if v[t] then return false; end;
  end;
  return true;
end;

function meets(a: vec_t; b: vec_t): boolean;
begin
  for t: tag_t do
    if a[t] & b[t] then return true; end;
  end;
  return false;
end;

function is_load(k: kind_t): boolean;
begin
  return k = LOAD_PRED | k = LOAD_HIT | k = LOAD_PLAIN;
end;

function in_mq(k: kind_t): boolean;
begin
  return is_load(k) | k = STORE;
end;

function has_dest(k: kind_t): boolean;
begin
  return k != BRANCH & k != STORE;
end;

function src_avail(s: src_t): boolean;
begin
  if s = NUM_OPS then return true; end;
  if s = NUM_OPS + 1 then return late_avail; end;
  return regs[s].avail;
end;

function src_bad(s: src_t): boolean;
begin
  if s >= NUM_OPS then return false; end;
  return regs[s].value != V_GOOD;
end;

function src_vec(s: src_t): vec_t;
var v: vec_t;
begin
  for t: tag_t do v[t] := false; end;
  if s < NUM_OPS then v := cgt[s]; end;
  return v;
end;

function empty_less(v: vec_t; c: vec_t): boolean;
begin
  for t: tag_t do
    if v[t] & !c[t] then return false; end;
  end;
  return true;
end;

function reads_in_flight(i: op_t): boolean;
var s: src_t;
begin
  s := program[i].src1;
  if s < NUM_OPS then
    if ops[s].woke & ops[s].exec != 0 then return true; end;
  end;
  s := program[i].src2;
  if program[i].kind = STORE & s < NUM_OPS then
    if ops[s].woke & ops[s].exec != 0 then return true; end;
  end;
  return false;
end;

function reads(j: op_t; i: op_t): boolean;
begin
  return program[j].src1 = i | (program[j].kind = STORE & program[j].src2 = i);
end;

function merge(a: vec_t; b: vec_t): vec_t;
var v: vec_t;
begin
  for t: tag_t do v[t] := a[t] | b[t]; end;
  return v;
end;

function pending_count(mem: boolean): 0..NUM_OPS;
var n: 0..NUM_OPS;
begin
  n := 0;
  for i: op_t do
    if ops[i].stage = S_QUEUE & ops[i].issued & !empty(ops[i].vec)
       & in_mq(program[i].kind) = mem then
      n := n + 1;
    end;
  end;
  return n;
end;

function queue_rows(mem: boolean): 0..NUM_OPS;
var n: 0..NUM_OPS;
begin
  n := 0;
  for i: op_t do
    if (ops[i].stage = S_QUEUE | ops[i].stage = S_RENAME)
       & in_mq(program[i].kind) = mem then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Fields of an idle op are cleared so that squashed and fresh ops compare equal.
procedure clear_op(i: op_t);
begin
  clear ops[i];
  clear regs[i];
  for t: tag_t do cgt[i][t] := false; end;
end;

procedure release_tag(t: tag_t);
begin
  tags[t] := T_RELEASE;
  undefine tag_owner[t];
end;

-- The LSU drops a pending completion when its load is invalidated or killed.
procedure cancel_load(i: op_t);
begin
  ops[i].ra := RA_NONE;
  ops[i].miss_count := 0;
end;

-- Real data reaches the register and wakes consumers.
procedure announce(i: op_t);
begin
  regs[i].value := (ops[i].ra_bad ? V_BAD : V_GOOD);
  regs[i].count := 1;
  ops[i].ra := RA_DONE;
  ops[i].miss_count := 0;
end;

-- Real data is back. A predicted load's consumers lack its base tags, so they
-- are woken only once the load's own vector is empty.
procedure real_data(i: op_t);
begin
  if FIX_B & ops[i].predicted & !empty(ops[i].vec) then
    ops[i].ra := RA_HELD;
    ops[i].miss_count := 0;
  else
    announce(i);
  end;
end;

function forward_ready(i: op_t): boolean;
var s: src_t;
begin
  s := program[i].forward;
  if s = NUM_OPS then return true; end;
  return ops[s].sq_valid & (!FIX_A | empty(ops[s].vec));
end;

function forward_bad(i: op_t): boolean;
var s: src_t;
begin
  s := program[i].forward;
  if s = NUM_OPS then return false; end;
  return ops[s].sq_bad;
end;

-- ONE CLOCK CYCLE

procedure cycle(c_check: boolean; c_pa: boolean; c_fill: boolean; c_dispatch: boolean;
                c_hold: boolean; c_same: boolean);
var
  mis: vec_t;
  ver: vec_t;
  clr: vec_t;
  inhibit: vec_t;
  restored: boolean;
  captured: boolean;
  renamed: 0..NUM_OPS;
  dispatched: 0..NUM_OPS;
  load_port_used: boolean;
  selected: boolean;
  count_iq: 0..NUM_OPS;
  count_mq: 0..NUM_OPS;
  ports: 0..3;
  b: op_t;
  t: tag_or_none_t;
  v: vec_t;
  ok: boolean;
  match: boolean;
  retired: boolean;
  landing: array [op_t] of boolean;
begin
  for t2: tag_t do
    mis[t2] := false;
    ver[t2] := false;
  end;
  restored := false;
  captured := false;
  renamed := NUM_OPS;
  dispatched := NUM_OPS;
  retired := false;

  -- TAG RETURN
  for t2: tag_t do
    if tags[t2] = T_RELEASE then tags[t2] := T_FREE; end;
  end;

  -- BRANCH KILL
  if kill_pending then
    b := kill_branch;
    for i: op_t do
      if i > b & ops[i].stage != S_IDLE then
        if ops[i].own != 0 then release_tag(ops[i].own); end;
        clear_op(i);
      end;
    end;
    for i: op_t do cgt[i] := ckpt_cgt[i]; end;
    restored := true;
    ckpt_valid := false;
    for i: op_t do
      for t2: tag_t do ckpt_cgt[i][t2] := false; end;
    end;
    ops[b].mispredicted := false;
    next_rename := b + 1;
    kill_pending := false;
    undefine kill_branch;
  end;

  -- LATENCY COUNTERS
  for i: op_t do
    if regs[i].count = 1 then
      regs[i].count := 0;
      regs[i].avail := true;
    end;
  end;
  if !late_avail then
    if c_fill | late_count = LATE_MAX then
      late_avail := true;
      late_count := 0;
    else
      late_count := late_count + 1;
    end;
  end;

  -- EXECUTION AND LSU
  for i: op_t do
    landing[i] := is_load(program[i].kind) & ops[i].exec = 3;
  end;
  for i: op_t do
    alias o: ops[i] do
    switch program[i].kind
    case ALU, STORE:
      if o.exec = 1 then
        o.exec := 0;
        if program[i].kind = STORE then
          o.sq_valid := true;
          o.sq_bad := o.exec_bad;
        end;
      end;

    case BRANCH:
      if o.exec = 3 then
        o.exec := 0;
        o.resolved := true;
        -- A branch that read a poisoned operand may resolve either way.
        o.resolved_taken := (o.exec_bad ? c_check : o.mispredicted);
      elsif o.exec != 0 then
        o.exec := o.exec + 1;
      end;

    else
      -- first load stage: address check, data and forwarding
      if o.exec = 1 then
        o.ra_bad := o.exec_bad;
        if program[i].forward != NUM_OPS then
          o.hit := forward_ready(i);
          if o.hit then
            regs[i].value := ((o.exec_bad | forward_bad(i)) ? V_BAD : V_GOOD);
          end;
        elsif o.own != 0 & program[i].kind = LOAD_PRED & o.pa = PA_DONE then
          -- A poisoned base gives a wrong computed address, which can only
          -- match a wrong prediction.
          match := (o.exec_bad ? (c_check & !o.pred_ok) : o.pred_ok);
          o.hit := match;
          -- kept data of a reissued load with no counter
          if !o.woke & !regs[i].avail then regs[i].count := 1; end;
        elsif FIX_S2 & o.own != 0 & program[i].kind = LOAD_PRED & !empty(o.exec_vec) then
          -- Its data is not used while a base tag is pending, and the check is
          -- on the address alone. The data waits for the vector as a replay.
          o.hit := (o.exec_bad ? (c_pa & !o.pred_ok) : o.pred_ok);
          o.ra := RA_HELD;
        else
          o.hit := c_check;
          -- A predicted load without delivered data woke its consumers by
          -- counter, and they lack its base tags. Its check also needs the
          -- address to match, so a poisoned base that passed once cannot pass
          -- again after the base reissues. The predicted-access choice is
          -- reused for the match of a poisoned address.
          if FIX_W & o.own != 0 & program[i].kind = LOAD_PRED then
            match := (o.exec_bad ? (c_pa & !o.pred_ok) : o.pred_ok);
            o.hit := c_check & match;
          end;
          if o.hit then
            regs[i].value := (o.exec_bad ? V_BAD : V_GOOD);
          else
            regs[i].value := V_BAD;
          end;
        end;

        if o.own = 0 then
          o.exec := 0;
          if o.hit then
            if program[i].forward != NUM_OPS then
              o.ra_bad := o.exec_bad | forward_bad(i);
            end;
            real_data(i);
          elsif program[i].forward != NUM_OPS then
            o.ra := RA_BLOCKED;
          else
            o.ra := RA_MISS;
          end;
        else
          o.exec := 2;
        end;

      -- second load stage: LSU report
      elsif o.exec = 2 then
        o.exec := 0;
        t := o.own;
        -- A load that woke its consumers writes its register one cycle after
        -- the report, so a misspeculate can still kill the write after they read it.
        if o.woke & o.hit then o.exec := 3; end;
        if t != 0 then
          if o.hit then
            if o.ra != RA_HELD then o.ra := RA_DONE; end;
            if empty(o.vec) then
              ver[t] := true;
            else
              o.memo := true;
            end;
          else
            mis[t] := true;
            if FIX_R1 then
              regs[i].avail := false;
              regs[i].count := 0;
            end;
            o.ra := (program[i].forward != NUM_OPS ? RA_BLOCKED : RA_MISS);
          end;
        end;
      end;

      -- predicted access
      if o.pa = PA_FLY1 then
        o.pa := PA_FLY2;
      elsif o.pa = PA_FLY2 then
        if c_pa then
          o.pa := PA_DONE;
          -- A wrong address can hold the right value.
          regs[i].value := ((o.pred_ok | c_same) ? V_GOOD : V_BAD);
          regs[i].avail := true;
        else
          o.pa := PA_MISS;
        end;
      end;

      -- pending completion
      if o.ra = RA_MISS then
        if c_fill | o.miss_count = MISS_MAX then
          real_data(i);
        else
          o.miss_count := o.miss_count + 1;
        end;
      elsif o.ra = RA_BLOCKED then
        if forward_ready(i) then
          o.ra_bad := o.ra_bad | forward_bad(i);
          real_data(i);
        end;
      elsif o.ra = RA_HELD then
        if empty(o.vec) then announce(i); end;
      end;
    end;
    end;
  end;

  -- DECISION LOGIC
  for i: op_t do
    if ops[i].stage = S_QUEUE & ops[i].own != 0 & ops[i].issued
       & ops[i].memo & empty(ops[i].vec) & ops[i].exec = 0 then
      ver[ops[i].own] := true;
    end;
  end;
  for t2: tag_t do
    if mis[t2] | ver[t2] then
      ops[tag_owner[t2]].own := 0;
      ops[tag_owner[t2]].memo := false;
      release_tag(t2);
    end;
  end;
  clr := merge(mis, ver);
  inhibit := mis;

  -- MISSPECULATE
  for i: op_t do
    alias o: ops[i] do
    if o.exec != 0 & meets(o.exec_vec, mis) & FIX_R2 then
      -- A killed write leaves the register as it was, so an op that the
      -- counter woke has read a wrong value.
      if o.woke then
        for j: op_t do
          if ops[j].early & reads(j, i) then
            ops[j].early := false;
            ops[j].exec_bad := true;
            if is_load(program[j].kind) then ops[j].ra_bad := true; end;
            if has_dest(program[j].kind) & regs[j].value != V_NONE then
              regs[j].value := V_BAD;
            end;
            if program[j].kind = STORE & ops[j].sq_valid then
              ops[j].sq_bad := true;
            end;
          end;
        end;
      end;
      o.exec := 0;
      regs[i].count := 0;
      if is_load(program[i].kind) then cancel_load(i); end;
    end;
    if o.stage = S_QUEUE & o.issued & meets(o.vec, mis) then
      o.issued := false;
      o.no_request := false;
      o.memo := false;
      o.early := false;
      o.resolved := false;
      o.wait := 0;
      if has_dest(program[i].kind) then
        regs[i].avail := false;
        regs[i].count := 0;
      end;
      if is_load(program[i].kind) & FIX_R2 then cancel_load(i); end;
      if program[i].kind = STORE & FIX_A then
        o.sq_valid := false;
      end;
    end;
    end;
  end;

  -- LOAD WRITE
  for i: op_t do
    if landing[i] & ops[i].exec = 3 then ops[i].exec := 0; end;
  end;
  for j: op_t do
    if ops[j].early & !reads_in_flight(j) then ops[j].early := false; end;
  end;

  -- REMOVE
  for i: op_t do
    alias o: ops[i] do
    if o.stage = S_QUEUE & o.issued & empty(o.vec) & o.own = 0
       & (program[i].kind != BRANCH | FIX_C | !FIX_R5 | o.resolved) then
      if o.exec_bad then
        error "op removed having read an invalidated operand";
      end;
      o.stage := S_REMOVED;
      o.wait := 0;
      if program[i].kind = BRANCH then
        o.verified := true;
      end;
    end;
    end;
  end;

  -- BRANCH UNIT
  for i: op_t do
    alias o: ops[i] do
    if program[i].kind = BRANCH & o.verified & !o.done then
      if o.resolved then
        if o.resolved_taken != o.mispredicted then
          error "verified branch resolved on wrong data";
        end;
        if o.resolved_taken then
          kill_pending := true;
          kill_branch := i;
        else
          ckpt_valid := false;
          for j: op_t do
            for t2: tag_t do ckpt_cgt[j][t2] := false; end;
          end;
        end;
        o.done := true;
      elsif !FIX_C & !FIX_R5 then
        -- the redirect is tied to the removal cycle and is lost
        o.done := true;
      end;
    end;
    end;
  end;

  -- SELECT
  count_iq := pending_count(false);
  count_mq := pending_count(true);
  load_port_used := false;
  for port: 0..2 do
    selected := false;
    for i: op_t do
      alias o: ops[i] do
      ok := !selected & o.stage = S_QUEUE & !o.no_request
            & !meets(o.vec, inhibit)
            & src_avail(program[i].src1);
      if ok & program[i].kind = STORE then
        ok := src_avail(program[i].src2);
      end;
      switch port
      case 0: ok := ok & (program[i].kind = ALU | program[i].kind = BRANCH);
      case 1: ok := ok & is_load(program[i].kind);
      else    ok := ok & program[i].kind = STORE;
      end;
      if ok & o.exec != 0 then
        error "row selected while its earlier execution is in flight";
      end;
      -- row reserve cap
      if ok & !empty(o.vec) then
        if port = 0 then
          ports := IQ_PORTS;
          if FIX_R7 then ok := count_iq + ports <= CAP;
          else ok := count_iq < CAP; end;
        else
          ports := MQ_PORTS;
          if FIX_R7 then ok := count_mq + ports <= CAP;
          else ok := count_mq < CAP; end;
        end;
      end;
      if ok then
        selected := true;
        o.no_request := true;
        o.issued := true;
        o.exec := 1;
        o.exec_vec := o.vec;
        o.exec_bad := src_bad(program[i].src1)
                      | (program[i].kind = STORE & src_bad(program[i].src2));
        o.early := reads_in_flight(i);
        o.wait := 0;
        o.resolved := false;
        o.memo := false;
        switch program[i].kind
        case ALU:
          regs[i].value := (o.exec_bad ? V_BAD : V_GOOD);
          regs[i].count := 1;
        case LOAD_PRED, LOAD_HIT, LOAD_PLAIN:
          load_port_used := true;
          o.ra := RA_NONE;
          if FIX_R8 & (o.pa = PA_WAIT | o.pa = PA_FLY1 | o.pa = PA_FLY2) then
            o.pa := PA_NONE;
          end;
          -- speculative wakeup of a tag-owning load, except a predicted load
          -- whose delivered data is still available or whose vector, less
          -- this cycle's clears, still holds a tag
          if o.own != 0 & !(o.predicted & regs[i].avail)
             & (!FIX_S2 | !o.predicted | empty_less(o.vec, clr)) then
            regs[i].count := 1;
            o.woke := true;
          end;
        else
        end;
      end;
      end;
    end;
  end;

  -- predicted access takes a free load port
  if !load_port_used then
    selected := false;
    for i: op_t do
      if !selected & ops[i].pa = PA_WAIT then
        ops[i].pa := PA_FLY1;
        selected := true;
      end;
    end;
  end;

  -- DISPATCH
  for i: op_t do
    if ops[i].stage = S_RENAME & dispatched = NUM_OPS
       & queue_rows(in_mq(program[i].kind)) <= QUEUE_DEPTH then
      ops[i].stage := S_QUEUE;
      dispatched := i;
      if ops[i].predicted & !src_avail(program[i].src1) then
        ops[i].pa := PA_WAIT;
      end;
    end;
  end;

  -- RENAME
  if c_hold & holds_left > 0 & next_rename < NUM_OPS then
    holds_left := holds_left - 1;
  elsif next_rename < NUM_OPS & !kill_pending
     & !exists i: op_t do ops[i].stage = S_RENAME end
     & (program[next_rename].kind != BRANCH | !ckpt_valid) then
    renamed := next_rename;
    alias o: ops[renamed] do
      v := merge(src_vec(program[renamed].src1), src_vec(program[renamed].src2));
      o.stage := S_RENAME;
      o.vec := v;
      t := 0;
      if program[renamed].kind = LOAD_PRED | program[renamed].kind = LOAD_HIT then
        for t2: tag_t do
          if t = 0 & tags[t2] = T_FREE then t := t2; end;
        end;
      end;
      if t != 0 then
        tags[t] := T_OWNED;
        tag_owner[t] := renamed;
        o.own := t;
        o.predicted := program[renamed].kind = LOAD_PRED;
        o.pred_ok := c_dispatch;
        if o.predicted then
          for t2: tag_t do cgt[renamed][t2] := false; end;
          cgt[renamed][t] := true;
        else
          cgt[renamed] := v;
          cgt[renamed][t] := true;
        end;
      else
        cgt[renamed] := v;
      end;
      if program[renamed].kind = BRANCH then
        o.mispredicted := c_dispatch;
        ckpt_valid := true;
        for j: op_t do ckpt_cgt[j] := cgt[j]; end;
        captured := true;
      end;
      regs[renamed].avail := false;
      regs[renamed].value := V_NONE;
    end;
    next_rename := next_rename + 1;
  end;

  -- CLEAR MASK
  -- Without R3, vectors written in this cycle keep the resolving tags.
  for i: op_t do
    for t2: tag_t do
      if clr[t2] then
        if FIX_R3 | (i != renamed & i != dispatched) then
          ops[i].vec[t2] := false;
        end;
        ops[i].exec_vec[t2] := false;
        if FIX_R3 | (i != renamed & !restored) then
          cgt[i][t2] := false;
        end;
        if FIX_R3 | (!captured & !restored) then
          ckpt_cgt[i][t2] := false;
        end;
      end;
    end;
  end;

  -- RETIRE
  if retire_ptr < NUM_OPS & !kill_pending then
    alias o: ops[retire_ptr] do
    if o.stage = S_REMOVED & o.exec = 0 then
      switch program[retire_ptr].kind
      case ALU:
        ok := regs[retire_ptr].avail;
      case STORE:
        ok := o.sq_valid;
      case BRANCH:
        ok := o.done;
      else
        ok := regs[retire_ptr].avail & (o.ra = RA_NONE | o.ra = RA_DONE)
              & o.pa != PA_FLY1 & o.pa != PA_FLY2;
      end;
      if ok then
        if has_dest(program[retire_ptr].kind) & regs[retire_ptr].value != V_GOOD then
          error "op retired a wrong value";
        end;
        if program[retire_ptr].kind = STORE & o.sq_bad then
          error "store retired wrong data";
        end;
        if program[retire_ptr].kind = BRANCH & o.mispredicted then
          error "mispredicted branch retired without its redirect";
        end;
        ok := o.sq_valid;
        clear ops[retire_ptr];
        o.stage := S_RETIRED;
        o.sq_valid := ok;
        retire_ptr := retire_ptr + 1;
        retired := true;
      end;
    end;
    end;
  end;

  -- PROGRESS AND REMOVAL LATENCY
  if retired then
    stall := 0;
  elsif stall = STALL_MAX then
    error "no op retired within the stall bound";
  else
    stall := stall + 1;
  end;
  for i: op_t do
    alias o: ops[i] do
    if o.stage = S_QUEUE & o.issued & empty(o.vec) & o.own = 0 then
      if o.wait = REMOVE_MAX then
        error "issued and verified row not removed within two cycles";
      end;
      o.wait := o.wait + 1;
    else
      o.wait := 0;
    end;
    if o.stage != S_QUEUE & o.stage != S_RENAME then
      for t2: tag_t do o.vec[t2] := false; end;
    end;
    if o.exec = 0 then
      for t2: tag_t do o.exec_vec[t2] := false; end;
      o.hit := false;
      o.woke := false;
      if o.stage != S_QUEUE then o.exec_bad := false; end;
    end;
    if o.stage = S_REMOVED then
      o.issued := false;
      o.no_request := false;
      o.memo := false;
    end;
    -- A tag-owning load keeps the address outcome of its first stage until its report.
    if (o.ra = RA_DONE | o.ra = RA_NONE) & o.exec = 0 then o.ra_bad := false; end;
    end;
  end;
end;

-- PROGRAMS
-- Sources name older ops by index. NUM_OPS is a ready register, and
-- NUM_OPS + 1 a register whose producer is outside the window and late.

procedure load_program(p: 0..4);
var r, l: src_t;
begin
  r := NUM_OPS;
  l := NUM_OPS + 1;
  for i: op_t do
    program[i].kind := ALU;
    program[i].src1 := r;
    program[i].src2 := r;
    program[i].forward := NUM_OPS;
  end;
  switch p
  case 0:
    -- pointer chase behind a predicted load
    program[0].kind := ALU;        program[0].src1 := l;
    program[1].kind := LOAD_PRED;  program[1].src1 := 0;
    program[2].kind := LOAD_HIT;   program[2].src1 := 1;
    program[3].kind := ALU;        program[3].src1 := 2;
  case 1:
    -- forwarding from a store of predicted data
    program[0].kind := LOAD_PRED;  program[0].src1 := l;
    program[1].kind := STORE;      program[1].src2 := 0;
    program[2].kind := LOAD_PLAIN; program[2].forward := 1;
    program[3].kind := ALU;        program[3].src1 := 2;
  case 2:
    -- predicted load on a predicted base
    program[0].kind := LOAD_PRED;  program[0].src1 := l;
    program[1].kind := LOAD_PRED;  program[1].src1 := 0;
    program[2].kind := ALU;        program[2].src1 := 1;
    program[3].kind := ALU;        program[3].src1 := 2;
  case 3:
    -- branch on a load, with a tag reused on the right path
    program[0].kind := LOAD_HIT;
    program[1].kind := BRANCH;     program[1].src1 := 0;
    program[2].kind := LOAD_HIT;   program[2].src1 := 0;
    program[3].kind := ALU;        program[3].src1 := 2;
  case 4:
    -- memory queue full of consumers of one load
    program[0].kind := LOAD_PRED;  program[0].src1 := l;
    program[1].kind := STORE;      program[1].src2 := 0;
    program[2].kind := LOAD_PLAIN; program[2].src1 := 0;
    program[3].kind := STORE;      program[3].src2 := 0;
  end;
end;

-- START AND RULES

ruleset p: 0..4 do
  startstate "program"
  begin
    load_program(p);
    for i: op_t do clear_op(i); end;
    for i: op_t do
      for t: tag_t do ckpt_cgt[i][t] := false; end;
    end;
    ckpt_valid := false;
    for t: tag_t do
      tags[t] := T_FREE;
      undefine tag_owner[t];
    end;
    kill_pending := false;
    undefine kill_branch;
    late_avail := false;
    late_count := 0;
    next_rename := 0;
    retire_ptr := 0;
    stall := 0;
    holds_left := HOLD_MAX;
  end;
end;

ruleset c_check: boolean; c_pa: boolean; c_fill: boolean; c_dispatch: boolean;
        c_hold: boolean; c_same: boolean do
  rule "cycle"
    retire_ptr < NUM_OPS
  ==>
  begin
    cycle(c_check, c_pa, c_fill, c_dispatch, c_hold, c_same);
  end;
end;

-- INVARIANTS

invariant "issued and no-request bits agree"
  forall i: op_t do
    ops[i].stage = S_QUEUE -> ops[i].issued = ops[i].no_request
  end;

invariant "every owned tag has exactly one live owner"
  forall t: tag_t do
    (tags[t] = T_OWNED ->
       (ops[tag_owner[t]].own = t & ops[tag_owner[t]].stage != S_IDLE))
  end
  & forall i: op_t do
    ops[i].own != 0 -> (tags[ops[i].own] = T_OWNED & tag_owner[ops[i].own] = i)
  end;

invariant "no holder keeps a free tag"
  forall t: tag_t do
    tags[t] != T_OWNED ->
      forall i: op_t do
        !ops[i].vec[t] & !ops[i].exec_vec[t] & !cgt[i][t] & !ckpt_cgt[i][t]
      end
  end;

invariant "no op waits on its own tag"
  forall i: op_t do
    ops[i].own != 0 -> !ops[i].vec[ops[i].own]
  end;

invariant "row reserve cap holds in each queue"
  pending_count(false) <= CAP & pending_count(true) <= CAP;

liveness "the program retires"
  retire_ptr = NUM_OPS;
