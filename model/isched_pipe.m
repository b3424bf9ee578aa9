-- afa_isched VOQ state pipeline

const
  COUNT_MOD: 16;
  COUNT_HALF: 8;
  CREDIT: 2;
  MAX_PKT: 2;
  BACKLOG: 2;
  VOQS: 2;
  POOL: 2;
  LAG: 2;
  DRAIN_CYCLES: 24;

  -- bypasses and lock timing, 1 selects the current pipeline
  PICK_BYPASS_WRITE: 1;
  PICK_BYPASS_WRITTEN: 1;
  CREDIT_BYPASS_WRITE: 1;
  CREDIT_BYPASS_WRITTEN: 1;
  LOCK_IN_COMPUTE: 1;

type
  count_t: 0..COUNT_MOD-1;
  diff_t: -COUNT_MOD..COUNT_MOD;
  voq_t: scalarset(VOQS);
  size_t: 1..MAX_PKT;
  cells_t: 0..MAX_PKT;
  place_t: 0..1;
  packet_count_t: 0..3;
  pool_t: scalarset(POOL);

  -- dequeue state, written only by the pick path
  dequeue_t: record
    Q: count_t;
    started: boolean;
    sent: cells_t;
    done: packet_count_t;
  end;

  -- arrival state, written only by enqueue events
  arrival_t: record
    E: count_t;
    packets: packet_count_t;
    size: array[place_t] of size_t;
    complete: array[place_t] of boolean;
    idle: array[place_t] of boolean;
  end;

  pick_op_t: record
    valid: boolean;
    voq: voq_t;
    dequeue: dequeue_t;
    C: count_t;
  end;

  pick_write_t: record
    valid: boolean;
    voq: voq_t;
    dequeue: dequeue_t;
  end;

  credit_op_t: record
    valid: boolean;
    voq: voq_t;
    G: count_t;
    C: count_t;
  end;

  credit_write_t: record
    valid: boolean;
    voq: voq_t;
    C: count_t;
  end;

  credit_msg_t: record
    full: boolean;
    voq: voq_t;
    G: count_t;
  end;

  lock_t: record
    held: boolean;
    voq: voq_t;
  end;

  proposal_t: record
    valid: boolean;
    voq: voq_t;
  end;

var
  -- tables
  dequeue_ram: array[voq_t] of dequeue_t;
  arrival_ram: array[voq_t] of arrival_t;
  credit_ram: array[voq_t] of count_t;
  lock: lock_t;

  -- pipeline registers
  pick_compute: pick_op_t;
  pick_write: pick_write_t;
  pick_written: pick_write_t;
  credit_compute: credit_op_t;
  credit_write: credit_write_t;
  credit_written: credit_write_t;

  -- reference state
  true_E: array[voq_t] of count_t;
  true_Q: array[voq_t] of count_t;
  true_C: array[voq_t] of count_t;
  true_lock: lock_t;
  true_done: array[voq_t] of packet_count_t;
  granted: array[voq_t] of count_t;
  pool: array[pool_t] of credit_msg_t;
  calm: boolean;
  calm_cycles: 0..DRAIN_CYCLES;

function sdiff(a: count_t; b: count_t): diff_t;
var d: diff_t;
begin
  d := (a - b + COUNT_MOD) % COUNT_MOD;
  if d >= COUNT_HALF then
    d := d - COUNT_MOD;
  endif;
  return d;
end;

function newer(a: count_t; b: count_t): boolean;
begin
  return sdiff(a, b) > 0;
end;

function plus(a: count_t; n: diff_t): count_t;
begin
  return (a + n + 2 * COUNT_MOD) % COUNT_MOD;
end;

function drained(): boolean;
begin
  for v: voq_t do
    if true_E[v] != true_Q[v] then return false; endif;
  endfor;
  return !pick_compute.valid & !pick_write.valid & !credit_compute.valid & !credit_write.valid;
end;

function pool_empty(): boolean;
begin
  for p: pool_t do
    if pool[p].full then return false; endif;
  endfor;
  return true;
end;

function last_place(v: voq_t): place_t;
begin
  return (arrival_ram[v].packets + 3) % 2;
end;

-- Shift one VOQ's counts so the reference Q is zero
procedure normalize(v: voq_t);
var base: count_t;
begin
  base := true_Q[v];
  true_E[v] := plus(true_E[v], -base);
  true_Q[v] := 0;
  true_C[v] := plus(true_C[v], -base);
  granted[v] := plus(granted[v], -base);
  dequeue_ram[v].Q := plus(dequeue_ram[v].Q, -base);
  arrival_ram[v].E := plus(arrival_ram[v].E, -base);
  credit_ram[v] := plus(credit_ram[v], -base);
  if pick_compute.valid & pick_compute.voq = v then
    pick_compute.dequeue.Q := plus(pick_compute.dequeue.Q, -base);
    pick_compute.C := plus(pick_compute.C, -base);
  endif;
  if pick_write.valid & pick_write.voq = v then
    pick_write.dequeue.Q := plus(pick_write.dequeue.Q, -base);
  endif;
  if pick_written.valid & pick_written.voq = v then
    pick_written.dequeue.Q := plus(pick_written.dequeue.Q, -base);
  endif;
  if credit_compute.valid & credit_compute.voq = v then
    credit_compute.G := plus(credit_compute.G, -base);
    credit_compute.C := plus(credit_compute.C, -base);
  endif;
  if credit_write.valid & credit_write.voq = v then
    credit_write.C := plus(credit_write.C, -base);
  endif;
  if credit_written.valid & credit_written.voq = v then
    credit_written.C := plus(credit_written.C, -base);
  endif;
  for p: pool_t do
    if pool[p].full & pool[p].voq = v then
      pool[p].G := plus(pool[p].G, -base);
    endif;
  endfor;
end;

-- Shift one VOQ's packet numbers so the reference count of finished packets is zero
procedure renumber(v: voq_t);
var k: packet_count_t;
var size: size_t;
var flag: boolean;
begin
  k := true_done[v];
  if k % 2 = 1 then
    size := arrival_ram[v].size[0];
    arrival_ram[v].size[0] := arrival_ram[v].size[1];
    arrival_ram[v].size[1] := size;
    flag := arrival_ram[v].complete[0];
    arrival_ram[v].complete[0] := arrival_ram[v].complete[1];
    arrival_ram[v].complete[1] := flag;
    flag := arrival_ram[v].idle[0];
    arrival_ram[v].idle[0] := arrival_ram[v].idle[1];
    arrival_ram[v].idle[1] := flag;
  endif;
  arrival_ram[v].packets := (arrival_ram[v].packets + 4 - k) % 4;
  dequeue_ram[v].done := (dequeue_ram[v].done + 4 - k) % 4;
  if pick_compute.valid & pick_compute.voq = v then
    pick_compute.dequeue.done := (pick_compute.dequeue.done + 4 - k) % 4;
  endif;
  if pick_write.valid & pick_write.voq = v then
    pick_write.dequeue.done := (pick_write.dequeue.done + 4 - k) % 4;
  endif;
  if pick_written.valid & pick_written.voq = v then
    pick_written.dequeue.done := (pick_written.dequeue.done + 4 - k) % 4;
  endif;
  true_done[v] := 0;
end;

procedure clear_pick_write(var w: pick_write_t);
begin
  w.valid := false;
  undefine w.voq;
  undefine w.dequeue;
end;

procedure clear_credit_write(var w: credit_write_t);
begin
  w.valid := false;
  undefine w.voq;
  undefine w.C;
end;

-- Pick path compute stage
procedure pick_stage(var next_write: pick_write_t);
var v: voq_t;
var d: dequeue_t;
var a: arrival_t;
var c: count_t;
var h: place_t;
var avail: diff_t;
var room: diff_t;
var may_start: boolean;
var ok: boolean;
var first: boolean;
var lock_free: boolean;
begin
  clear_pick_write(next_write);
  if pick_compute.valid then
    v := pick_compute.voq;
    d := pick_compute.dequeue;
    -- Arrival data only grow, so reading them here instead of a cycle earlier hides no hazard
    a := arrival_ram[v];
    c := pick_compute.C;

    -- Forward dequeue state not yet in the read data
    if PICK_BYPASS_WRITTEN = 1 & pick_written.valid & pick_written.voq = v then
      d := pick_written.dequeue;
    endif;
    if PICK_BYPASS_WRITE = 1 & pick_write.valid & pick_write.voq = v then
      d := pick_write.dequeue;
    endif;

    -- Check cell, start rule and stream lock
    h := d.done % 2;
    avail := sdiff(a.E, d.Q);
    room := sdiff(c, d.Q);
    ok := avail > 0 & (a.packets != d.done | d.started);
    may_start := false;
    if ok & !d.started then
      if a.complete[h] then
        may_start := room >= a.size[h];
      else
        may_start := room >= MAX_PKT;
      endif;
      if a.idle[h] & room > 0 then
        may_start := true;
      endif;
    endif;
    lock_free := !lock.held | lock.voq = v;
    ok := ok & (d.started | may_start) & lock_free;

    if ok then
      -- Reference checks on the committed pick
      first := !d.started;
      assert d.Q = true_Q[v] & d.done = true_done[v] "second pick of a cell already taken";
      assert newer(true_E[v], true_Q[v]) "pick of a cell not yet enqueued";
      assert !true_lock.held | true_lock.voq = v "cells of two packets interleave in a stream";
      if first then
        assert (a.complete[h] & sdiff(true_C[v], true_Q[v]) >= a.size[h])
             | sdiff(true_C[v], true_Q[v]) >= MAX_PKT
             | (a.idle[h] & sdiff(true_C[v], true_Q[v]) > 0)
             "pick without credit";
      endif;

      true_Q[v] := plus(true_Q[v], 1);
      d.Q := plus(d.Q, 1);
      d.sent := d.sent + 1;
      d.started := true;
      next_write.valid := true;
      next_write.voq := v;
      true_lock.held := true;
      true_lock.voq := v;
      if a.complete[h] & d.sent = a.size[h] then
        d.started := false;
        d.sent := 0;
        d.done := (d.done + 1) % 4;
        true_done[v] := (true_done[v] + 1) % 4;
        -- clear the finished slot, which nothing reads again, to keep the state space small
        arrival_ram[v].size[h] := 1;
        arrival_ram[v].idle[h] := false;
        true_lock.held := false;
        undefine true_lock.voq;
      endif;
      next_write.dequeue := d;

      if LOCK_IN_COMPUTE = 1 then
        lock.held := d.started;
        if d.started then lock.voq := v; else undefine lock.voq; endif;
      endif;
    endif;
  endif;
end;

-- Credit path compute stage
procedure credit_stage(var next_write: credit_write_t);
var v: voq_t;
var c: count_t;
begin
  clear_credit_write(next_write);
  if credit_compute.valid then
    v := credit_compute.voq;
    c := credit_compute.C;
    if CREDIT_BYPASS_WRITTEN = 1 & credit_written.valid & credit_written.voq = v then
      c := credit_written.C;
    endif;
    if CREDIT_BYPASS_WRITE = 1 & credit_write.valid & credit_write.voq = v then
      c := credit_write.C;
    endif;
    if newer(credit_compute.G, c) then
      assert !newer(true_C[v], credit_compute.G) "credit count moved backwards";
      true_C[v] := credit_compute.G;
      next_write.valid := true;
      next_write.voq := v;
      next_write.C := credit_compute.G;
    endif;
  endif;
end;

-- One clock: compute, write, then capture the new reads
procedure clock(pick: proposal_t; credit: credit_msg_t);
var next_pick_write: pick_write_t;
var next_credit_write: credit_write_t;
var last_pick_write: pick_write_t;
var last_credit_write: credit_write_t;
begin
  pick_stage(next_pick_write);
  credit_stage(next_credit_write);

  -- Read this cycle, before this cycle's writes land
  if pick.valid then
    pick_compute.valid := true;
    pick_compute.voq := pick.voq;
    pick_compute.dequeue := dequeue_ram[pick.voq];
    pick_compute.C := credit_ram[pick.voq];
  else
    pick_compute.valid := false;
    undefine pick_compute.voq;
    undefine pick_compute.dequeue;
    undefine pick_compute.C;
  endif;
  if credit.full then
    credit_compute.valid := true;
    credit_compute.voq := credit.voq;
    credit_compute.G := credit.G;
    credit_compute.C := credit_ram[credit.voq];
  else
    credit_compute.valid := false;
    undefine credit_compute.voq;
    undefine credit_compute.G;
    undefine credit_compute.C;
  endif;

  -- Write stage
  last_pick_write := pick_write;
  last_credit_write := credit_write;
  if pick_write.valid then
    dequeue_ram[pick_write.voq] := pick_write.dequeue;
    if LOCK_IN_COMPUTE = 0 then
      lock.held := pick_write.dequeue.started;
      if pick_write.dequeue.started then
        lock.voq := pick_write.voq;
      else
        undefine lock.voq;
      endif;
    endif;
  endif;
  if credit_write.valid then
    credit_ram[credit_write.voq] := credit_write.C;
  endif;

  pick_written := last_pick_write;
  credit_written := last_credit_write;
  pick_write := next_pick_write;
  credit_write := next_credit_write;

  for v: voq_t do
    normalize(v);
    renumber(v);
  endfor;
end;

startstate
begin
  for v: voq_t do
    dequeue_ram[v].Q := 0;
    dequeue_ram[v].started := false;
    dequeue_ram[v].sent := 0;
    dequeue_ram[v].done := 0;
    arrival_ram[v].E := 0;
    arrival_ram[v].packets := 0;
    for p: place_t do
      arrival_ram[v].size[p] := 1;
      arrival_ram[v].complete[p] := true;
      arrival_ram[v].idle[p] := false;
    endfor;
    credit_ram[v] := 0;
    true_E[v] := 0;
    true_Q[v] := 0;
    true_C[v] := 0;
    granted[v] := 0;
    true_done[v] := 0;
  endfor;
  lock.held := false;
  undefine lock.voq;
  true_lock.held := false;
  undefine true_lock.voq;
  pick_compute.valid := false;
  undefine pick_compute.voq;
  undefine pick_compute.dequeue;
  undefine pick_compute.C;
  clear_pick_write(pick_write);
  clear_pick_write(pick_written);
  credit_compute.valid := false;
  undefine credit_compute.voq;
  undefine credit_compute.G;
  undefine credit_compute.C;
  clear_credit_write(credit_write);
  clear_credit_write(credit_written);
  for p: pool_t do
    pool[p].full := false;
    undefine pool[p].voq;
    undefine pool[p].G;
  endfor;
  calm := false;
  calm_cycles := 0;
end;

function take(p: pool_t): credit_msg_t;
begin
  return pool[p];
end;

procedure release(p: pool_t);
begin
  pool[p].full := false;
  undefine pool[p].voq;
  undefine pool[p].G;
end;

-- Clock with any pick proposal and any credit arrival
ruleset pv: voq_t do
  ruleset cs: pool_t do
    rule "clock, pick and credit"
      !calm & pool[cs].full
    ==>
    var m: credit_msg_t;
    var n: proposal_t;
    begin
      m := take(cs);
      release(cs);
      n.valid := true;
      n.voq := pv;
      clock(n, m);
    end;
  end;

  rule "clock, pick"
    !calm
  ==>
  var m: credit_msg_t;
  var n: proposal_t;
  begin
    m.full := false;
    n.valid := true;
    n.voq := pv;
    clock(n, m);
  end;
end;

ruleset cs: pool_t do
  rule "clock, credit"
    !calm & pool[cs].full
  ==>
  var m: credit_msg_t;
  var n: proposal_t;
  begin
    m := take(cs);
    release(cs);
    n.valid := false;
    clock(n, m);
  end;
end;

rule "clock"
  !calm
  & (pick_compute.valid | pick_write.valid | pick_written.valid
    | credit_compute.valid | credit_write.valid | credit_written.valid)
==>
var m: credit_msg_t;
var n: proposal_t;
begin
  m.full := false;
  n.valid := false;
  clock(n, m);
end;

-- Enqueue events write the arrival table directly from the event
ruleset v: voq_t; sz: size_t do
  rule "enqueue first cell"
    !calm
    & arrival_ram[v].complete[last_place(v)]
    & (arrival_ram[v].packets + 4 - true_done[v]) % 4 < 2
    & sdiff(true_E[v], true_Q[v]) + sz <= BACKLOG
    -- fabric delay is bounded, so a credit in flight falls at most a few units behind Q
    & forall p: pool_t do
        !pool[p].full | pool[p].voq != v | sdiff(pool[p].G, true_Q[v]) >= -LAG
      endforall
  ==>
  var p: place_t;
  begin
    p := arrival_ram[v].packets % 2;
    -- idle if the read of Q, which may be older than the true Q, shows nothing queued
    arrival_ram[v].idle[p] := arrival_ram[v].E = dequeue_ram[v].Q;
    arrival_ram[v].size[p] := sz;
    arrival_ram[v].complete[p] := sz = 1;
    arrival_ram[v].packets := (arrival_ram[v].packets + 1) % 4;
    arrival_ram[v].E := plus(arrival_ram[v].E, 1);
    true_E[v] := plus(true_E[v], 1);
    normalize(v);
  end;
end;

ruleset v: voq_t do
  rule "enqueue last cell"
    !calm & !arrival_ram[v].complete[last_place(v)]
  ==>
  begin
    arrival_ram[v].complete[last_place(v)] := true;
    arrival_ram[v].E := plus(arrival_ram[v].E, 1);
    true_E[v] := plus(true_E[v], 1);
    normalize(v);
  end;

  -- The egress grants against the backlog and may resend or lose a credit
  rule "grant"
    !calm & newer(true_E[v], granted[v])
    & exists p: pool_t do !pool[p].full endexists
  ==>
  var placed: boolean;
  begin
    granted[v] := plus(granted[v], CREDIT);
    placed := false;
    for p: pool_t do
      if !placed & !pool[p].full then
        pool[p].full := true;
        pool[p].voq := v;
        pool[p].G := granted[v];
        placed := true;
      endif;
    endfor;
  end;

  rule "resend"
    !calm & newer(granted[v], true_C[v])
    & exists p: pool_t do !pool[p].full endexists
  ==>
  var placed: boolean;
  begin
    placed := false;
    for p: pool_t do
      if !placed & !pool[p].full then
        pool[p].full := true;
        pool[p].voq := v;
        pool[p].G := granted[v];
        placed := true;
      endif;
    endfor;
  end;
end;

ruleset p: pool_t do
  rule "lose credit"
    !calm & pool[p].full
  ==>
  begin
    pool[p].full := false;
    undefine pool[p].voq;
    undefine pool[p].G;
  end;
end;

rule "losses and arrivals stop"
  !calm
==>
begin
  calm := true;
  calm_cycles := 0;
end;

-- Drain schedule

-- Truth says the scheduler may pick the VOQ now
function pickable(v: voq_t): boolean;
var room: diff_t;
begin
  if true_E[v] = true_Q[v] then return false; endif;
  if true_lock.held then return true_lock.voq = v; endif;
  if arrival_ram[v].packets = 0 then return false; endif;
  room := sdiff(true_C[v], true_Q[v]);
  return (arrival_ram[v].complete[0] & room >= arrival_ram[v].size[0])
       | room >= MAX_PKT
       | (arrival_ram[v].idle[0] & room > 0);
end;

function any_pickable(): boolean;
begin
  for v: voq_t do
    if pickable(v) then return true; endif;
  endfor;
  return false;
end;

-- Remaining cells arrive and the egress grants or resends, one of each per VOQ a cycle
procedure drain_environment();
var placed: boolean;
begin
  for v: voq_t do
    if !arrival_ram[v].complete[last_place(v)] then
      arrival_ram[v].complete[last_place(v)] := true;
      arrival_ram[v].E := plus(arrival_ram[v].E, 1);
      true_E[v] := plus(true_E[v], 1);
    endif;
    placed := false;
    if newer(true_E[v], granted[v]) then
      for p: pool_t do
        if !placed & !pool[p].full then
          granted[v] := plus(granted[v], CREDIT);
          pool[p].full := true;
          pool[p].voq := v;
          pool[p].G := granted[v];
          placed := true;
        endif;
      endfor;
    elsif newer(granted[v], true_C[v]) & !exists p: pool_t do pool[p].full & pool[p].voq = v endexists then
      for p: pool_t do
        if !placed & !pool[p].full then
          pool[p].full := true;
          pool[p].voq := v;
          pool[p].G := granted[v];
          placed := true;
        endif;
      endfor;
    endif;
  endfor;
end;

procedure drain_clock(n: proposal_t; m: credit_msg_t);
begin
  clock(n, m);
  drain_environment();
  for v: voq_t do normalize(v); endfor;
  assert calm_cycles < DRAIN_CYCLES "backlog not drained in time";
  calm_cycles := calm_cycles + 1;
end;

ruleset pv: voq_t do
  ruleset cs: pool_t do
    rule "drain, pick and credit"
      calm & !drained() & pickable(pv) & pool[cs].full
    ==>
    var m: credit_msg_t;
    var n: proposal_t;
    begin
      m := take(cs);
      release(cs);
      n.valid := true;
      n.voq := pv;
      drain_clock(n, m);
    end;
  end;

  rule "drain, pick"
    calm & !drained() & pickable(pv) & pool_empty()
  ==>
  var m: credit_msg_t;
  var n: proposal_t;
  begin
    m.full := false;
    n.valid := true;
    n.voq := pv;
    drain_clock(n, m);
  end;
end;

ruleset cs: pool_t do
  rule "drain, credit"
    calm & !drained() & !any_pickable() & pool[cs].full
  ==>
  var m: credit_msg_t;
  var n: proposal_t;
  begin
    m := take(cs);
    release(cs);
    n.valid := false;
    drain_clock(n, m);
  end;
end;

rule "drain"
  calm & !drained() & !any_pickable() & pool_empty()
==>
var m: credit_msg_t;
var n: proposal_t;
begin
  m.full := false;
  n.valid := false;
  drain_clock(n, m);
end;

rule "rest"
  calm & drained()
==>
begin
end;

invariant "overdraft below one maximum packet"
  forall v: voq_t do
    sdiff(true_Q[v], true_C[v]) < MAX_PKT
  endforall;

invariant "credit within backlog plus one credit"
  forall v: voq_t do
    sdiff(true_C[v], true_Q[v]) <= sdiff(true_E[v], true_Q[v]) + CREDIT
  endforall;

invariant "credit table never ahead of accepted credit"
  forall v: voq_t do
    !newer(credit_ram[v], true_C[v])
  endforall;

