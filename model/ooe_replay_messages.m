-- SIZES AND FIXES

const
  NUM_ROWS: 4;
  NUM_TAGS: 2;

  -- Each switch restores one review fix. The fault runs set one to false.
  FIX_R1: true;           -- failing load marks its own column unavailable
  FIX_R2: true;           -- misspeculate kills in-flight holders
  FIX_R5: true;           -- branch resolution is held across removal
  FIX_R8: true;           -- predicted access is cancelled by the row's issue
  FIX_C: true;            -- branch unit entry keeps resolved and verified bits

  -- rows in program order
  BASE: 0;                -- hit-speculated load, owns tag 1
  LOAD: 1;                -- predicted load on BASE, owns tag 2
  BRANCH: 2;              -- branch on LOAD
  USER: 3;                -- ALU op on LOAD, younger than BRANCH

type
  row_t: 0..NUM_ROWS - 1;
  tag_t: 1..NUM_TAGS;
  tag_or_none_t: 0..NUM_TAGS;
  row_state_t: enum { R_WAIT, R_ISSUED, R_REMOVED, R_KILLED };
  report_t: enum { REP_NONE, REP_PASS, REP_FAIL };
  tag_state_t: enum { T_OWNED, T_RELEASE, T_FREE };
  entry_t: enum { BR_ACTIVE, BR_FIRED };

var
  row: array [row_t] of row_state_t;
  vec: array [row_t] of array [tag_t] of boolean;
  own: array [row_t] of tag_or_none_t;
  memo: array [row_t] of boolean;
  column: array [row_t] of boolean;            -- scoreboard availability

  -- messages in flight
  exec: array [row_t] of boolean;              -- issued execution
  exec_vec: array [row_t] of array [tag_t] of boolean;   -- kept until reported
  report: array [row_t] of report_t;           -- LSU to VIQ
  announce: array [row_t] of boolean;          -- LSU to scoreboard
  predicted_access: boolean;                   -- LQ entry of LOAD
  resolve: boolean;                            -- ALU0 to branch unit
  kill: boolean;                               -- branch unit to rows
  free: array [tag_t] of boolean;              -- VIQ to tag pool

  tags: array [tag_t] of tag_state_t;
  entry: entry_t;
  resolved: boolean;
  verified: boolean;
  mispredicted: boolean;

-- HELPERS

function vec_empty(r: row_t): boolean;
begin
  for t: tag_t do
    if vec[r][t] then return false; end;
  end;
  return true;
end;

function owner(t: tag_t): row_t;
begin
  return (t = 1 ? BASE : LOAD);
end;

function sources_ready(r: row_t): boolean;
begin
  switch r
  case BASE: return true;
  case LOAD: return column[BASE];
  else       return column[LOAD];
  end;
end;

-- A tag resolves. Its column clears in every holder in one cycle, and the tag
-- goes back to the pool a cycle later.
procedure resolve_tag(t: tag_t; failed: boolean);
begin
  for r: row_t do
    -- A report or resolution already produced carries the execution's
    -- vector and is dropped with it.
    if failed & exec_vec[r][t] & FIX_R2 then
      exec[r] := false;
      report[r] := REP_NONE;
      if r = BRANCH then resolve := false; end;
      if r != USER then announce[r] := false; end;
    end;
    if failed & row[r] = R_ISSUED & vec[r][t] then
      row[r] := R_WAIT;
      memo[r] := false;
      if r != BRANCH then column[r] := false; end;
      if r = BRANCH then resolved := false; end;
      if FIX_R2 & r != USER & r != BRANCH then announce[r] := false; end;
    end;
    vec[r][t] := false;
    exec_vec[r][t] := false;
  end;
  own[owner(t)] := 0;
  memo[owner(t)] := false;
  tags[t] := T_RELEASE;
  free[t] := true;
end;

-- START

ruleset m: boolean; pa: boolean do
  startstate "start"
  begin
    for r: row_t do
      row[r] := R_WAIT;
      for t: tag_t do
        vec[r][t] := false;
        exec_vec[r][t] := false;
      end;
      own[r] := 0;
      memo[r] := false;
      column[r] := false;
      exec[r] := false;
      report[r] := REP_NONE;
      announce[r] := false;
    end;
    own[BASE] := 1;
    own[LOAD] := 2;
    vec[LOAD][1] := true;
    vec[BRANCH][2] := true;
    vec[USER][2] := true;
    predicted_access := pa;
    resolve := false;
    kill := false;
    for t: tag_t do
      tags[t] := T_OWNED;
      free[t] := false;
    end;
    entry := BR_ACTIVE;
    resolved := false;
    verified := false;
    mispredicted := m;
  end;
end;

-- QUEUE AND VIQ

ruleset r: row_t do
  rule "select"
    row[r] = R_WAIT & sources_ready(r) & !kill
  ==>
  begin
    if exec[r] then
      error "row selected with its earlier execution in flight";
    end;
    row[r] := R_ISSUED;
    exec[r] := true;
    exec_vec[r] := vec[r];
    if r = LOAD & FIX_R8 then predicted_access := false; end;
    -- speculative wakeup of a tag owner
    if own[r] != 0 then column[r] := true; end;
  end;

  rule "remove"
    row[r] = R_ISSUED & vec_empty(r) & own[r] = 0
    & (r != BRANCH | FIX_C | !FIX_R5 | resolved)
  ==>
  begin
    row[r] := R_REMOVED;
    if r = BRANCH then
      verified := true;
      if !FIX_C & !FIX_R5 then
        -- redirect tied to the removal cycle
        if resolved & mispredicted then kill := true; end;
        entry := BR_FIRED;
      end;
    end;
  end;

  rule "memorized check verifies"
    row[r] = R_ISSUED & own[r] != 0 & memo[r] & vec_empty(r)
  ==>
  begin
    resolve_tag(own[r], false);
  end;
end;

-- EXECUTION AND LSU

ruleset r: row_t; outcome: boolean do
  rule "execution completes"
    exec[r]
  ==>
  begin
    exec[r] := false;
    switch r
    case BASE, LOAD:
      -- A load whose tag has already resolved completes without a check.
      if own[r] = 0 then
        announce[r] := true;
        for t: tag_t do exec_vec[r][t] := false; end;
      else
        report[r] := (outcome ? REP_PASS : REP_FAIL);
      end;
    case BRANCH:
      resolve := true;
    else
      for t: tag_t do exec_vec[r][t] := false; end;
    end;
  end;
end;

ruleset r: row_t do
  rule "report reaches the VIQ"
    report[r] != REP_NONE
  ==>
  begin
    if row[r] != R_ISSUED | own[r] = 0 then
      error "report for a row that is not waiting on its check";
    end;
    for t: tag_t do exec_vec[r][t] := false; end;
    if report[r] = REP_PASS then
      if vec_empty(r) then
        resolve_tag(own[r], false);
      else
        memo[r] := true;
      end;
    else
      resolve_tag(own[r], true);
      if FIX_R1 then column[r] := false; end;
      announce[r] := true;
    end;
    report[r] := REP_NONE;
  end;

  rule "data announced"
    announce[r]
  ==>
  begin
    if column[r] then
      error "data announced for a column that is already available";
    end;
    column[r] := true;
    announce[r] := false;
  end;
end;

rule "predicted access returns"
  predicted_access
==>
begin
  if row[LOAD] != R_WAIT then
    error "predicted access data after its load issued";
  end;
  column[LOAD] := true;
  predicted_access := false;
end;

-- BRANCH UNIT

rule "branch resolves"
  resolve
==>
begin
  if entry != BR_ACTIVE | row[BRANCH] = R_WAIT then
    error "resolution for a dropped branch entry";
  end;
  resolved := true;
  resolve := false;
  for t: tag_t do exec_vec[BRANCH][t] := false; end;
end;

rule "branch entry fires"
  entry = BR_ACTIVE & resolved & verified & (FIX_C | FIX_R5)
==>
begin
  if mispredicted then kill := true; end;
  entry := BR_FIRED;
end;

rule "kill reaches younger rows"
  kill
==>
begin
  row[USER] := R_KILLED;
  exec[USER] := false;
  for t: tag_t do
    vec[USER][t] := false;
    exec_vec[USER][t] := false;
  end;
  kill := false;
  mispredicted := false;
end;

-- TAG POOL

ruleset t: tag_t do
  rule "tag returns to the pool"
    free[t]
  ==>
  begin
    if tags[t] != T_RELEASE then
      error "free for a tag that is not being released";
    end;
    for r: row_t do
      if vec[r][t] | exec_vec[r][t] then
        error "tag freed while a holder keeps it";
      end;
    end;
    tags[t] := T_FREE;
    free[t] := false;
  end;
end;

-- PROPERTIES

invariant "a removed or killed row holds no tag and no execution"
  forall r: row_t do
    (row[r] = R_REMOVED | row[r] = R_KILLED) ->
      (own[r] = 0 & forall t: tag_t do !vec[r][t] end)
  end;

invariant "a mispredicted branch is not removed without its redirect"
  (row[BRANCH] = R_REMOVED & entry = BR_FIRED & !kill) ->
    (!mispredicted | row[USER] = R_KILLED);

liveness "every row leaves the queue"
  forall r: row_t do row[r] = R_REMOVED | row[r] = R_KILLED end;
