-- commit pipeline of wb_commit, wb_recover and the shadow queue, one rule
-- firing per clock cycle

const
  NT: 2;       -- threads
  P: 5;        -- micro-ops per thread
  A: 2;        -- architectural registers per thread
  NP: 8;       -- physical registers
  RW: 2;       -- retire and pop width
  WW: 2;       -- walk width
  D: 2;        -- hardening delay
  SQN: 4;      -- shadow queue
  WBN: 4;      -- walk buffer
  MAXERR: 2;   -- error reports per run

  -- resolved choices, each set false reproduces its counterexample
  EXTEND_WALK: true;
  FLAGS_PER_UOP: true;
  FREEZE_REQ_CYCLE: true;

type
  tid_t: 0..NT-1;
  seq_t: 0..P-1;
  pt_t: -1..P-1;
  arch_t: 0..A-1;
  preg_t: 0..NP-1;
  value_t: 0..NT*P+NT*A-1;
  width_t: 0..RW;
  kind_t: 0..2;
  mode_t: enum { M_RUN, M_WALK, M_STOP };

  entry_t: record
    hole: boolean;
    tid: tid_t;
    seq: seq_t;
    arch: arch_t;
    prev: preg_t;
    new: preg_t;
  end;

  req_t: record
    valid: boolean;
    seq: seq_t;
  end;

var
  retired: array[tid_t] of pt_t;
  hardened: array[tid_t] of pt_t;
  delay: array[tid_t] of array[1..D] of pt_t;
  mode: array[tid_t] of mode_t;
  target: array[tid_t] of seq_t;
  req: array[tid_t] of req_t;
  cmap: array[tid_t] of array[arch_t] of preg_t;
  new_reg: array[tid_t] of array[seq_t] of preg_t;
  fflags: array[tid_t] of boolean;
  group_first: array[tid_t] of array[seq_t] of seq_t;
  flags_before: array[tid_t] of array[seq_t] of boolean;
  released: array[tid_t] of array[seq_t] of boolean;
  shadow: array[0..SQN-1] of entry_t;
  shadow_n: 0..SQN;
  walk: array[0..WBN-1] of entry_t;
  walk_n: 0..WBN;
  free: array[preg_t] of boolean;
  stopped: array[preg_t] of boolean;
  value: array[preg_t] of value_t;
  reports: 0..MAXERR;

-- program of each thread
--   thread 0: a0, a1 with fflags, a0, store, a1
--   thread 1: a0, a1 with fflags, non-retryable, a0, store

function has_dst(t: tid_t; s: seq_t): boolean;
begin
  if t = 0 then
    return s != 3;
  else
    return s != 2 & s != 4;
  end;
end;

function dst(t: tid_t; s: seq_t): arch_t;
begin
  if s = 1 | s = 4 then
    return 1;
  else
    return 0;
  end;
end;

function is_store(t: tid_t; s: seq_t): boolean;
begin
  return (t = 0 & s = 3) | (t = 1 & s = 4);
end;

function is_nr(t: tid_t; s: seq_t): boolean;
begin
  return t = 1 & s = 2;
end;

function flag(t: tid_t; s: seq_t): boolean;
begin
  return s = 1;
end;

function code(t: tid_t; s: seq_t): value_t;
begin
  return t * P + s;
end;

function init_code(t: tid_t; a: arch_t): value_t;
begin
  return NT * P + t * A + a;
end;

-- reference value of a register after micro-op r
function last_writer(t: tid_t; a: arch_t; r: pt_t): value_t;
var v: value_t;
begin
  v := init_code(t, a);
  for s: seq_t do
    if s <= r then
      if has_dst(t, s) then
        if dst(t, s) = a then
          v := code(t, s);
        end;
      end;
    end;
  end;
  return v;
end;

function ref_flags(t: tid_t; r: pt_t): boolean;
var f: boolean;
begin
  f := false;
  for s: seq_t do
    if s <= r & flag(t, s) then
      f := true;
    end;
  end;
  return f;
end;

-- hardening of this cycle
function frozen(ek: kind_t): boolean;
var f: boolean;
begin
  f := ek != 0;
  if FREEZE_REQ_CYCLE then
    for t: tid_t do
      if req[t].valid then
        f := true;
      end;
    end;
  end;
  return f;
end;

function h_next(t: tid_t; ek: kind_t): pt_t;
begin
  if frozen(ek) then
    return hardened[t];
  else
    return delay[t][D];
  end;
end;

-- entries the shadow queue head pops this cycle, holes without waiting for H
function pops(ek: kind_t): width_t;
var
  n: width_t;
  go: boolean;
  f: boolean;
begin
  f := frozen(ek);
  n := 0;
  go := true;
  for i: 0..SQN-1 do
    if go & i < shadow_n & n < RW then
      if shadow[i].hole then
        n := n + 1;
      elsif f then
        go := shadow[i].seq <= hardened[shadow[i].tid];
        if go then
          n := n + 1;
        end;
      else
        go := shadow[i].seq <= delay[shadow[i].tid][D];
        if go then
          n := n + 1;
        end;
      end;
    else
      go := false;
    end;
  end;
  return n;
end;

function can_retire(t: tid_t; n: width_t; ek: kind_t): boolean;
var
  push: 0..RW;
  s: pt_t;
begin
  if n = 0 then
    return true;
  end;
  if mode[t] != M_RUN | req[t].valid | retired[t] + n > P - 1 then
    return false;
  end;
  push := 0;
  for k: 1..RW do
    if k <= n then
      s := retired[t] + k;
      if has_dst(t, s) then
        if isundefined(new_reg[t][s]) then
          return false;
        end;
        push := push + 1;
      end;
      -- non-retryable: alone and with an empty window
      if is_nr(t, s) & (n != 1 | hardened[t] != retired[t]) then
        return false;
      end;
    end;
  end;
  return push <= SQN - shadow_n + pops(ek);
end;

function can_report(ek: kind_t; et: tid_t; es: seq_t): boolean;
begin
  if ek = 0 | ek = 2 then
    return et = 0 & es = 0 & (ek = 0 | reports < MAXERR);
  end;
  return reports < MAXERR & mode[et] != M_STOP & hardened[et] < es & es <= retired[et];
end;

function has_entries(t: tid_t): boolean;
begin
  for i: 0..WBN-1 do
    if i < walk_n then
      if walk[i].tid = t then
        return true;
      end;
    end;
  end;
  return false;
end;

procedure shadow_drop_head();
begin
  for i: 0..SQN-2 do
    if i + 1 < shadow_n then
      shadow[i] := shadow[i + 1];
    end;
  end;
  shadow_n := shadow_n - 1;
  undefine shadow[shadow_n];
end;

procedure walk_remove(j: 0..WBN-1);
begin
  for i: 0..WBN-2 do
    if i >= j & i + 1 < walk_n then
      walk[i] := walk[i + 1];
    end;
  end;
  walk_n := walk_n - 1;
  undefine walk[walk_n];
end;

-- push at the old end, below every unwalked entry
procedure walk_push_bottom(e: entry_t);
begin
  assert walk_n < WBN "walk buffer overflow";
  for i: 0..WBN-1 do
    if WBN - 1 - i >= 1 & WBN - 1 - i <= walk_n then
      walk[WBN - 1 - i] := walk[WBN - 2 - i];
    end;
  end;
  walk[0] := e;
  walk_n := walk_n + 1;
end;

-- copy the thread's entries at and after x into the walk buffer, leaving
-- holes behind
procedure copy_to_walk(t: tid_t; x: seq_t);
begin
  -- youngest first, each push going below the last
  for k: 0..SQN-1 do
    if SQN - 1 - k < shadow_n then
      if !shadow[SQN - 1 - k].hole then
        if shadow[SQN - 1 - k].tid = t & shadow[SQN - 1 - k].seq >= x then
          walk_push_bottom(shadow[SQN - 1 - k]);
          undefine shadow[SQN - 1 - k];
          shadow[SQN - 1 - k].hole := true;
        end;
      end;
    end;
  end;
end;

procedure free_reg(p: preg_t);
begin
  assert !free[p] "register freed twice";
  free[p] := true;
  undefine value[p];
end;

procedure release_inflight(t: tid_t);
begin
  for s: seq_t do
    if !isundefined(new_reg[t][s]) then
      free_reg(new_reg[t][s]);
      undefine new_reg[t][s];
    end;
  end;
end;

procedure trim(t: tid_t; x: seq_t);
begin
  for k: 1..D do
    if delay[t][k] > x - 1 then
      delay[t][k] := x - 1;
    end;
  end;
  retired[t] := x - 1;
  for s: seq_t do
    if s >= x then
      undefine group_first[t][s];
      undefine flags_before[t][s];
    end;
  end;
end;

procedure restore_flags(t: tid_t; x: seq_t);
var f: boolean;
begin
  if x > retired[t] then
    return;
  end;
  f := flags_before[t][x];
  if FLAGS_PER_UOP then
    for s: seq_t do
      if s >= group_first[t][x] & s < x & flag(t, s) then
        f := true;
      end;
    end;
  end;
  fflags[t] := f;
end;

procedure check_stop(t: tid_t);
begin
  mode[t] := M_STOP;
  undefine target[t];
  release_inflight(t);
  for a: arch_t do
    stopped[cmap[t][a]] := true;
  end;
  for i: 0..SQN-1 do
    if i < shadow_n then
      if !shadow[i].hole then
        if shadow[i].tid = t then
          stopped[shadow[i].prev] := true;
          undefine shadow[i];
          shadow[i].hole := true;
        end;
      end;
    end;
  end;
  for k: 0..WBN-1 do
    if WBN - 1 - k < walk_n then
      if walk[WBN - 1 - k].tid = t then
        stopped[walk[WBN - 1 - k].prev] := true;
        walk_remove(WBN - 1 - k);
      end;
    end;
  end;
end;

procedure start_rollback(t: tid_t; x: seq_t; h_new: pt_t);
begin
  if mode[t] = M_STOP then
    return;
  end;
  if mode[t] != M_RUN then
    if x >= target[t] then
      return;
    end;
  end;
  assert x > h_new "rollback target already hardened";

  -- reaching a retired non-retryable micro-op is a machine check
  for s: seq_t do
    if s >= x & s <= retired[t] & is_nr(t, s) then
      check_stop(t);
      return;
    end;
  end;

  for s: seq_t do
    if s >= x & is_store(t, s) then
      assert !released[t][s] "released store rolled back";
    end;
  end;

  restore_flags(t, x);
  if mode[t] = M_RUN then
    release_inflight(t);
    trim(t, x);
    target[t] := x;
    copy_to_walk(t, x);
    mode[t] := M_WALK;
  else
    trim(t, x);
    target[t] := x;
    if !EXTEND_WALK then
      -- restart the walk from the new target
      for k: 0..WBN-1 do
        if WBN - 1 - k < walk_n then
          if walk[WBN - 1 - k].tid = t then
            walk_remove(WBN - 1 - k);
          end;
        end;
      end;
    end;
    copy_to_walk(t, x);
  end;
end;

procedure cycle(rt: tid_t; n: width_t; ek: kind_t; et: tid_t; es: seq_t);
var
  h_new: array[tid_t] of pt_t;
  popped: width_t;
  s: pt_t;
  g: seq_t;
  flags_in: boolean;
  e: entry_t;
  applied: array[tid_t] of boolean;
  found: boolean;
begin
  for t: tid_t do
    h_new[t] := h_next(t, ek);
    assert h_new[t] >= hardened[t] "hardening point moved back";
  end;
  popped := pops(ek);

  -- shadow queue pops free previous mappings
  for k: 1..RW do
    if k <= popped then
      if !shadow[0].hole then
        free_reg(shadow[0].prev);
      end;
      shadow_drop_head();
    end;
  end;

  -- retire group
  if n > 0 then
    g := retired[rt] + 1;
    flags_in := fflags[rt];
    for k: 1..RW do
      if k <= n then
        s := retired[rt] + 1;
        if has_dst(rt, s) then
          undefine e;
          e.hole := false;
          e.tid := rt;
          e.seq := s;
          e.arch := dst(rt, s);
          e.prev := cmap[rt][dst(rt, s)];
          e.new := new_reg[rt][s];
          shadow[shadow_n] := e;
          shadow_n := shadow_n + 1;
          cmap[rt][dst(rt, s)] := new_reg[rt][s];
          undefine new_reg[rt][s];
        end;
        group_first[rt][s] := g;
        flags_before[rt][s] := flags_in;
        if flag(rt, s) then
          fflags[rt] := true;
        end;
        retired[rt] := s;
      end;
    end;
  end;

  -- walk step, youngest entry first
  for k: 1..WW do
    if walk_n > 0 then
      e := walk[walk_n - 1];
      assert cmap[e.tid][e.arch] = e.new "walk out of order";
      cmap[e.tid][e.arch] := e.prev;
      free_reg(e.new);
      undefine walk[walk_n - 1];
      walk_n := walk_n - 1;
    end;
  end;

  -- delay line
  for t: tid_t do
    for k: 0..D-2 do
      delay[t][D - k] := delay[t][D - k - 1];
    end;
    delay[t][1] := retired[t];
  end;

  -- registered reports take effect, both threads of one report at once
  for t: tid_t do
    applied[t] := req[t].valid;
    if req[t].valid then
      start_rollback(t, req[t].seq, h_new[t]);
    end;
  end;

  -- walk end
  for t: tid_t do
    if mode[t] = M_WALK & !applied[t] & !has_entries(t) then
      mode[t] := M_RUN;
      undefine target[t];
    end;
  end;

  -- register this cycle's report
  for t: tid_t do
    req[t].valid := false;
    undefine req[t].seq;
  end;
  if ek = 1 then
    req[et].valid := true;
    req[et].seq := es;
    reports := reports + 1;
  elsif ek = 2 then
    reports := reports + 1;
    for t: tid_t do
      if mode[t] != M_STOP & hardened[t] < P - 1 then
        req[t].valid := true;
        req[t].seq := hardened[t] + 1;
      end;
    end;
  end;

  -- hardening and store release
  for t: tid_t do
    hardened[t] := h_new[t];
    for s2: seq_t do
      if is_store(t, s2) & s2 <= h_new[t] then
        released[t][s2] := true;
      end;
    end;
    for s2: seq_t do
      if s2 <= h_new[t] then
        undefine group_first[t][s2];
        undefine flags_before[t][s2];
      end;
    end;
  end;

  -- rename hands out new registers to the next micro-ops
  for t: tid_t do
    if mode[t] = M_RUN then
      for k: 1..RW do
        if retired[t] + k <= P - 1 then
          s := retired[t] + k;
          if has_dst(t, s) & isundefined(new_reg[t][s]) then
            found := false;
            for p: preg_t do
              if !found & free[p] then
                found := true;
                free[p] := false;
                new_reg[t][s] := p;
                value[p] := code(t, s);
              end;
            end;
          end;
        end;
      end;
    end;
  end;
end;

ruleset rt: tid_t; n: width_t; ek: kind_t; et: tid_t; es: seq_t do
  rule "cycle"
    (n > 0 | rt = 0) & can_report(ek, et, es) & can_retire(rt, n, ek)
  ==>
  begin
    cycle(rt, n, ek, et, es);
  end;
end;

procedure reset();
begin
  undefine shadow;
  undefine walk;
  undefine value;
  undefine new_reg;
  undefine group_first;
  undefine flags_before;
  undefine target;
  shadow_n := 0;
  walk_n := 0;
  reports := 0;
  for t: tid_t do
    retired[t] := -1;
    hardened[t] := -1;
    for k: 1..D do
      delay[t][k] := -1;
    end;
    mode[t] := M_RUN;
    req[t].valid := false;
    fflags[t] := false;
    for s: seq_t do
      released[t][s] := false;
    end;
  end;
  for p: preg_t do
    free[p] := true;
    stopped[p] := false;
  end;
  for t: tid_t do
    for a: arch_t do
      cmap[t][a] := t * A + a;
      free[t * A + a] := false;
      value[t * A + a] := init_code(t, a);
    end;
  end;
end;

startstate "reset"
begin
  reset();
end;

-- every physical register has exactly one owner
function owners(p: preg_t): 0..16;
var c: 0..16;
begin
  c := 0;
  if free[p] then c := c + 1; end;
  if stopped[p] then c := c + 1; end;
  for t: tid_t do
    if mode[t] != M_STOP then
      for a: arch_t do
        if cmap[t][a] = p then c := c + 1; end;
      end;
    end;
    for s: seq_t do
      if !isundefined(new_reg[t][s]) then
        if new_reg[t][s] = p then c := c + 1; end;
      end;
    end;
  end;
  for i: 0..SQN-1 do
    if i < shadow_n then
      if !shadow[i].hole then
        if shadow[i].prev = p then c := c + 1; end;
      end;
    end;
  end;
  for i: 0..WBN-1 do
    if i < walk_n then
      if walk[i].prev = p then c := c + 1; end;
    end;
  end;
  return c;
end;

invariant "ownership"
  forall p: preg_t do owners(p) = 1 end;

-- committed map and flags of a running thread match the program up to R
function map_ok(t: tid_t): boolean;
begin
  for a: arch_t do
    if isundefined(value[cmap[t][a]]) then
      return false;
    end;
    if value[cmap[t][a]] != last_writer(t, a, retired[t]) then
      return false;
    end;
  end;
  return fflags[t] = ref_flags(t, retired[t]);
end;

invariant "data"
  forall t: tid_t do mode[t] != M_RUN | map_ok(t) end;

-- the window holds exactly one live entry per retired unhardened micro-op,
-- in program order. Hardened entries can wait for a pop slot.
function window_ok(t: tid_t): boolean;
var
  last: pt_t;
  c: 0..SQN;
begin
  last := -1;
  c := 0;
  for i: 0..SQN-1 do
    if i < shadow_n then
      if !shadow[i].hole then
        if shadow[i].tid = t then
          if shadow[i].seq <= last | shadow[i].seq > retired[t] then
            return false;
          end;
          last := shadow[i].seq;
          if shadow[i].seq > hardened[t] & shadow[i].seq <= retired[t] then
            c := c + 1;
          end;
        end;
      end;
    end;
  end;
  if mode[t] = M_RUN then
    for s: seq_t do
      if s > hardened[t] & s <= retired[t] & has_dst(t, s) then
        c := c - 1;
      end;
    end;
    return c = 0;
  end;
  return true;
end;

invariant "order"
  forall t: tid_t do hardened[t] <= retired[t] & window_ok(t) end;

invariant "store release"
  forall t: tid_t do forall s: seq_t do !released[t][s] | s <= hardened[t] end end;

-- a walking thread leaves nothing at or after X in the shared queue, so the
-- other thread only waits for its own entries to harden
invariant "healthy thread"
  forall t: tid_t do
    mode[t] != M_WALK |
    forall i: 0..SQN-1 do
      i >= shadow_n | shadow[i].hole | shadow[i].tid != t | shadow[i].seq < target[t]
    end
  end;

-- the walk drains at least as fast as holes pop, so a copy always fits
function holes(): 0..SQN;
var c: 0..SQN;
begin
  c := 0;
  for i: 0..SQN-1 do
    if i < shadow_n then
      if shadow[i].hole then
        c := c + 1;
      end;
    end;
  end;
  return c;
end;

invariant "walk buffer room"
  walk_n <= holes();

-- a finished run starts again, so that any other state in which no cycle
-- changes anything is reported as a deadlock
function finished(): boolean;
begin
  return walk_n = 0 &
    forall t: tid_t do
      !req[t].valid & (mode[t] = M_STOP | (mode[t] = M_RUN & hardened[t] = P - 1))
    end;
end;

rule "restart"
  finished()
==>
begin
  reset();
end;

-- reached cases
function mid_group(t: tid_t): boolean;
begin
  if !req[t].valid | mode[t] != M_RUN then
    return false;
  end;
  if req[t].seq > retired[t] then
    return false;
  end;
  return group_first[t][req[t].seq] < req[t].seq;
end;

function older_during_walk(t: tid_t): boolean;
begin
  if !req[t].valid | mode[t] != M_WALK then
    return false;
  end;
  return req[t].seq < target[t] & has_entries(t);
end;

cover "rollback into the middle of a retire group"
  exists t: tid_t do mid_group(t) end;

cover "older report while the walk still has entries"
  exists t: tid_t do older_during_walk(t) end;

cover "both threads walking"
  mode[0] = M_WALK & mode[1] = M_WALK;

cover "check-stop"
  exists t: tid_t do mode[t] = M_STOP end;

cover "other thread retired into the queue during a walk"
  exists i: 0..SQN-1 do
    i < shadow_n & !shadow[i].hole & mode[shadow[i].tid] = M_RUN & mode[1 - shadow[i].tid] = M_WALK &
    shadow[i].seq > hardened[shadow[i].tid]
  end;
