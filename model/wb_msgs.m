-- messages between the retire side (wb_commit), the recovery sequencer
-- (wb_recover), the shadow queue and walk buffer (wb_freelist), the store
-- buffer and the front end, each delivered after an arbitrary delay

const
  NT: 2;       -- threads
  P: 4;        -- micro-ops per thread
  W: 4;        -- shadow queue and walk buffer
  QD: 2;       -- channel depth
  MAXERR: 2;   -- error reports per run

  -- resolved choices, each set false reproduces its counterexample
  FREEZE_UNTIL_TRIM: true;
  EXTEND_WALK: true;
  DONE_NAMES_TARGET: true;
  SB_KILL_FIRST: true;
  SHARED_ROOM: true;
  DROP_STALE_REPORT: true;

type
  tid_t: 0..NT-1;
  seq_t: 0..P-1;
  pt_t: -1..P-1;
  cnt_t: 0..W;
  kind_t: enum { RETIRE, COPY, EXTEND, STOP, ROLLBACK, REFETCH, MCHECK, KILL };
  msg_t: record
    kind: kind_t;
    seq: seq_t;
  end;
  fifo_t: record
    n: 0..QD;
    m: array[0..QD-1] of msg_t;
  end;
  slot_t: record
    valid: boolean;
    seq: seq_t;
  end;
  cm_t: enum { CM_RUN, CM_ROLLBACK, CM_STOP };
  rc_t: enum { RC_IDLE, RC_WALK, RC_STOP };
  fe_t: enum { FE_RUN, FE_KILLED };
  st_t: enum { ST_NONE, ST_HELD, ST_RELEASED };

var
  -- retire side
  commit: array[tid_t] of cm_t;
  retired: array[tid_t] of pt_t;
  hardened: array[tid_t] of pt_t;

  -- recovery sequencer
  recover: array[tid_t] of rc_t;
  target: array[tid_t] of seq_t;

  -- shadow queue, walk buffer and committed map, as ranges of sequence
  -- numbers per thread
  shadow_lo: array[tid_t] of 0..P;
  shadow_n: array[tid_t] of cnt_t;
  walk_lo: array[tid_t] of 0..P;
  walk_n: array[tid_t] of cnt_t;
  walking: array[tid_t] of boolean;
  committed: array[tid_t] of pt_t;

  -- store buffer and front end
  store: array[tid_t] of array[seq_t] of st_t;
  front: array[tid_t] of fe_t;

  -- channels
  report_ch: array[tid_t] of slot_t;
  done_ch: array[tid_t] of slot_t;
  commit_ch: array[tid_t] of fifo_t;
  shadow_ch: array[tid_t] of fifo_t;
  store_ch: array[tid_t] of fifo_t;
  front_ch: array[tid_t] of fifo_t;

  reports: 0..MAXERR;

-- program: one store per thread, and thread 1 has a non-retryable micro-op
function is_store(t: tid_t; s: seq_t): boolean;
begin
  return s = 2 - t;
end;

function is_nr(t: tid_t; s: seq_t): boolean;
begin
  return t = 1 & s = 2;
end;

procedure send(var f: fifo_t; k: kind_t; s: seq_t);
begin
  assert f.n < QD "channel overflow";
  f.m[f.n].kind := k;
  f.m[f.n].seq := s;
  f.n := f.n + 1;
end;

procedure pop(var f: fifo_t);
begin
  for i: 0..QD-2 do
    if i + 1 < f.n then
      f.m[i] := f.m[i + 1];
    end;
  end;
  f.n := f.n - 1;
  undefine f.m[f.n];
end;

function pending(f: fifo_t; k: kind_t): boolean;
begin
  for i: 0..QD-1 do
    if i < f.n then
      if f.m[i].kind = k then
        return true;
      end;
    end;
  end;
  return false;
end;

function shadow_used(): 0..2*W;
var c: 0..2*W;
begin
  c := 0;
  for t: tid_t do
    c := c + shadow_n[t];
  end;
  return c;
end;

function in_flight_retires(): 0..NT*QD;
var c: 0..NT*QD;
begin
  c := 0;
  for t: tid_t do
    for i: 0..QD-1 do
      if i < shadow_ch[t].n then
        if shadow_ch[t].m[i].kind = RETIRE then
          c := c + 1;
        end;
      end;
    end;
  end;
  return c;
end;

function walk_used(): 0..2*W;
var c: 0..2*W;
begin
  c := 0;
  for u: tid_t do
    c := c + walk_n[u];
  end;
  return c;
end;

-- hardening stops while a report is on its way to the delay line
function frozen(t: tid_t): boolean;
begin
  if report_ch[t].valid then
    return true;
  end;
  return FREEZE_UNTIL_TRIM &
    (pending(commit_ch[t], ROLLBACK) | pending(commit_ch[t], EXTEND) | pending(commit_ch[t], MCHECK));
end;

-- retire side

ruleset t: tid_t do
  rule "retire"
    commit[t] = CM_RUN & front[t] = FE_RUN & retired[t] < P - 1 & shadow_ch[t].n < QD &
    shadow_used() + in_flight_retires() + (SHARED_ROOM ? walk_used() : 0) < W &
    (!is_nr(t, retired[t] + 1) | hardened[t] = retired[t])
  ==>
  begin
    retired[t] := retired[t] + 1;
    send(shadow_ch[t], RETIRE, retired[t]);
    if is_store(t, retired[t]) then
      store[t][retired[t]] := ST_HELD;
    end;
  end;

  -- the store buffer sees H in the same cycle
  rule "harden"
    commit[t] != CM_STOP & hardened[t] < retired[t] & !frozen(t)
  ==>
  begin
    hardened[t] := hardened[t] + 1;
    if store[t][hardened[t]] = ST_HELD then
      store[t][hardened[t]] := ST_RELEASED;
    end;
  end;

  rule "commit takes a command"
    commit_ch[t].n > 0 & shadow_ch[t].n < QD
  ==>
  var m: msg_t;
  begin
    m := commit_ch[t].m[0];
    pop(commit_ch[t]);
    switch m.kind
    case ROLLBACK:
      if commit[t] = CM_RUN | (commit[t] = CM_ROLLBACK & !EXTEND_WALK) then
        assert m.seq > hardened[t] "rollback reaches a hardened micro-op";
        assert m.seq <= retired[t] "rollback past the retire point";
        commit[t] := CM_ROLLBACK;
        retired[t] := m.seq - 1;
        send(shadow_ch[t], COPY, m.seq);
      else
        error "unexpected rollback at commit";
      end;
    case EXTEND:
      if commit[t] = CM_ROLLBACK then
        assert m.seq > hardened[t] "extension reaches a hardened micro-op";
        assert m.seq <= retired[t] "extension not older than the rollback";
        retired[t] := m.seq - 1;
        send(shadow_ch[t], EXTEND, m.seq);
      else
        error "unexpected extension at commit";
      end;
    case REFETCH:
      if commit[t] = CM_ROLLBACK & m.seq = retired[t] + 1 then
        assert committed[t] = retired[t] "committed map not restored at refetch";
        commit[t] := CM_RUN;
      else
        error "unexpected refetch at commit";
      end;
    case MCHECK:
      if commit[t] != CM_STOP then
        commit[t] := CM_STOP;
        send(shadow_ch[t], STOP, 0);
      else
        error "unexpected machine check at commit";
      end;
    else
      error "unexpected message at commit";
    end;
  end;
end;

-- error reports and the recovery sequencer

ruleset t: tid_t; s: seq_t do
  rule "cluster reports an error"
    reports < MAXERR & commit[t] != CM_STOP & s > hardened[t] & s <= retired[t] &
    (!report_ch[t].valid | s < report_ch[t].seq)
  ==>
  begin
    reports := reports + 1;
    report_ch[t].valid := true;
    report_ch[t].seq := s;
  end;
end;

ruleset t: tid_t do
  rule "recover takes a report"
    report_ch[t].valid & commit_ch[t].n < QD & store_ch[t].n < QD & front_ch[t].n < QD
  ==>
  var
    x: seq_t;
    nr: boolean;
  begin
    x := report_ch[t].seq;
    report_ch[t].valid := false;
    undefine report_ch[t].seq;
    assert x > hardened[t] "report names a hardened micro-op";

    -- reaching a retired non-retryable micro-op is a machine check
    nr := false;
    for s: seq_t do
      if s >= x & s <= retired[t] & is_nr(t, s) then
        nr := true;
      end;
    end;

    if recover[t] = RC_STOP then
      -- check-stopped, nothing more to do
    elsif x > retired[t] & DROP_STALE_REPORT then
      -- its micro-op was rolled back after the report was sent
    elsif recover[t] = RC_WALK & x >= target[t] then
      -- younger than the running rollback, dropped
    elsif nr then
      recover[t] := RC_STOP;
      undefine target[t];
      send(commit_ch[t], MCHECK, 0);
      send(store_ch[t], KILL, hardened[t] + 1);
      send(front_ch[t], KILL, x);
    elsif recover[t] = RC_IDLE then
      recover[t] := RC_WALK;
      target[t] := x;
      send(commit_ch[t], ROLLBACK, x);
      send(store_ch[t], KILL, x);
      send(front_ch[t], KILL, x);
    else
      target[t] := x;
      if EXTEND_WALK then
        send(commit_ch[t], EXTEND, x);
      else
        send(commit_ch[t], ROLLBACK, x);
      end;
      send(store_ch[t], KILL, x);
      send(front_ch[t], KILL, x);
    end;
  end;

  -- the store buffer must have taken the kill before the thread can retire
  -- the refetched copies, which reuse the killed sequence numbers
  rule "recover takes a walk end"
    done_ch[t].valid & commit_ch[t].n < QD & front_ch[t].n < QD & (store_ch[t].n = 0 | !SB_KILL_FIRST)
  ==>
  var x: seq_t;
  begin
    x := done_ch[t].seq;
    done_ch[t].valid := false;
    undefine done_ch[t].seq;
    if recover[t] = RC_WALK then
      if x = target[t] | !DONE_NAMES_TARGET then
        send(commit_ch[t], REFETCH, target[t]);
        send(front_ch[t], REFETCH, target[t]);
        recover[t] := RC_IDLE;
        undefine target[t];
      elsif x < target[t] then
        error "walk ended below the rollback target";
      end;
      -- a walk that ended before an extension reached the buffer is stale
    elsif recover[t] = RC_STOP then
      -- walk abandoned at check-stop
    else
      error "unexpected walk end at recover";
    end;
  end;
end;

-- shadow queue, walk buffer and committed map

procedure to_walk(t: tid_t; x: seq_t);
var moved: cnt_t;
begin
  assert x >= shadow_lo[t] "entry popped before the rollback reached it";
  moved := shadow_lo[t] + shadow_n[t] - x;
  shadow_n[t] := x - shadow_lo[t];
  walk_lo[t] := x;
  walk_n[t] := walk_n[t] + moved;
  walking[t] := true;
end;

ruleset t: tid_t do
  rule "shadow queue takes a message"
    shadow_ch[t].n > 0
  ==>
  var m: msg_t;
  begin
    m := shadow_ch[t].m[0];
    pop(shadow_ch[t]);
    switch m.kind
    case RETIRE:
      if walking[t] then
        error "retire into a thread under rollback";
      end;
      assert m.seq = shadow_lo[t] + shadow_n[t] "retire out of order";
      assert shadow_used() < W "shadow queue overflow";
      shadow_n[t] := shadow_n[t] + 1;
      committed[t] := m.seq;
    case COPY:
      if walking[t] then
        -- restart: the unwalked entries are dropped
        walk_n[t] := 0;
      end;
      to_walk(t, m.seq);
    case EXTEND:
      -- older entries go below the unwalked ones
      to_walk(t, m.seq);
    case STOP:
      -- entries become holes and the walk is abandoned
      shadow_lo[t] := shadow_lo[t] + shadow_n[t];
      shadow_n[t] := 0;
      walk_n[t] := 0;
      walking[t] := false;
    else
      error "unexpected message at the shadow queue";
    end;
    assert walk_used() <= W "walk buffer overflow";
  end;

  rule "shadow pop"
    shadow_n[t] > 0 & shadow_lo[t] <= hardened[t]
  ==>
  begin
    shadow_lo[t] := shadow_lo[t] + 1;
    shadow_n[t] := shadow_n[t] - 1;
  end;

  rule "walk step"
    walking[t] & walk_n[t] > 0
  ==>
  begin
    assert committed[t] = walk_lo[t] + walk_n[t] - 1 "walk out of order";
    committed[t] := committed[t] - 1;
    walk_n[t] := walk_n[t] - 1;
  end;

  rule "walk end"
    walking[t] & walk_n[t] = 0 & !done_ch[t].valid
  ==>
  begin
    walking[t] := false;
    done_ch[t].valid := true;
    done_ch[t].seq := walk_lo[t];
  end;
end;

-- store buffer and front end

ruleset t: tid_t do
  rule "store buffer takes a kill"
    store_ch[t].n > 0
  ==>
  var m: msg_t;
  begin
    m := store_ch[t].m[0];
    pop(store_ch[t]);
    if m.kind != KILL then
      error "unexpected message at the store buffer";
    end;
    for s: seq_t do
      if s >= m.seq then
        if store[t][s] = ST_RELEASED then
          error "kill covers a released store";
        end;
        store[t][s] := ST_NONE;
      end;
    end;
  end;

  rule "front end takes a message"
    front_ch[t].n > 0
  ==>
  var m: msg_t;
  begin
    m := front_ch[t].m[0];
    pop(front_ch[t]);
    switch m.kind
    case KILL:
      front[t] := FE_KILLED;
    case REFETCH:
      if front[t] != FE_KILLED then
        error "refetch without a kill";
      end;
      front[t] := FE_RUN;
    else
      error "unexpected message at the front end";
    end;
  end;
end;

procedure reset();
begin
  undefine target;
  undefine report_ch;
  undefine done_ch;
  undefine commit_ch;
  undefine shadow_ch;
  undefine store_ch;
  undefine front_ch;
  reports := 0;
  for t: tid_t do
    commit[t] := CM_RUN;
    retired[t] := -1;
    hardened[t] := -1;
    recover[t] := RC_IDLE;
    shadow_lo[t] := 0;
    shadow_n[t] := 0;
    walk_lo[t] := 0;
    walk_n[t] := 0;
    walking[t] := false;
    committed[t] := -1;
    front[t] := FE_RUN;
    for s: seq_t do
      store[t][s] := ST_NONE;
    end;
    report_ch[t].valid := false;
    done_ch[t].valid := false;
    commit_ch[t].n := 0;
    shadow_ch[t].n := 0;
    store_ch[t].n := 0;
    front_ch[t].n := 0;
  end;
end;

startstate "reset"
begin
  reset();
end;

-- a finished run starts again, so that a state with nothing enabled is a
-- deadlock
rule "restart"
  forall t: tid_t do
    (commit[t] = CM_STOP | (commit[t] = CM_RUN & hardened[t] = P - 1)) & !report_ch[t].valid &
    !done_ch[t].valid & commit_ch[t].n = 0 & shadow_ch[t].n = 0 & store_ch[t].n = 0 &
    front_ch[t].n = 0 & !walking[t] & (commit[t] = CM_STOP | shadow_n[t] = 0)
  end
==>
begin
  reset();
end;

invariant "order"
  forall t: tid_t do
    hardened[t] <= retired[t] & (commit[t] != CM_RUN | shadow_ch[t].n > 0 | committed[t] = retired[t])
  end;

invariant "store release"
  forall t: tid_t do
    forall s: seq_t do store[t][s] != ST_RELEASED | s <= hardened[t] end
  end;

invariant "walk buffer"
  forall t: tid_t do walking[t] | walk_n[t] = 0 end;

cover "older report extends a running walk"
  exists t: tid_t do walking[t] & walk_n[t] > 0 & pending(shadow_ch[t], EXTEND) end;

cover "walk ended before its extension arrived"
  exists t: tid_t do done_ch[t].valid & recover[t] = RC_WALK & done_ch[t].seq > target[t] end;

cover "check-stop"
  exists t: tid_t do commit[t] = CM_STOP end;

cover "both threads in rollback"
  commit[0] = CM_ROLLBACK & commit[1] = CM_ROLLBACK;
