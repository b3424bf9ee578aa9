-- Credit and status messages

const
  COUNT_MOD: 16;
  COUNT_HALF: 8;
  CREDIT: 2;
  MAX_PKT: 2;
  BACKLOG: 2;
  BUDGET: 4;
  IN_FLIGHT: 2;
  LAG: 2;
  SESSIONS: 3;
  VOQS: 2;
  STATUS_SLOTS: 2;
  CREDIT_SLOTS: 2;
  SOURCE_RESETS: 2;
  EGRESS_RESETS: 1;
  APB_RESETS: 1;

  -- rule variants, 1 selects the current rule
  ECHO_PER_FLOW: 1;
  APB_KEEPS_SESSION: 1;
  NO_BEHIND_ADOPTION: 1;
  SOURCE_CHECKS_SESSION: 1;
  FORFEIT: 1;
  FORFEIT_REPEATS: 1;
  PROBE_HANDOVER: 1;
  SHAPER_CHARGE: 1;

type
  count_t: 0..COUNT_MOD-1;
  diff_t: -COUNT_MOD..COUNT_MOD;
  voq_t: scalarset(VOQS);
  session_t: scalarset(SESSIONS);
  size_t: 1..MAX_PKT;
  cells_t: 0..MAX_PKT;
  place_t: 0..1;
  idle_t: 0..VOQS*(CREDIT+MAX_PKT+COUNT_HALF);
  status_slot_t: scalarset(STATUS_SLOTS);
  credit_slot_t: scalarset(CREDIT_SLOTS);

  source_voq_t: record
    E: count_t;
    Q: count_t;
    C: count_t;
    packets: 0..2;
    size: array[place_t] of size_t;
    arrived: array[place_t] of cells_t;
    started: boolean;
    sent: cells_t;
    idle_start: boolean;
    changed: boolean;
  end;

  flow_t: record
    synced: boolean;
    session: session_t;
    R: count_t;
    G: count_t;
    armed: boolean;
    P: count_t;
    owe: boolean;
  end;

  status_t: record
    full: boolean;
    voq: voq_t;
    session: session_t;
    E: count_t;
    C: count_t;
  end;

  credit_t: record
    full: boolean;
    session: session_t;
    valid: array[voq_t] of boolean;
    G: array[voq_t] of count_t;
  end;

var
  source: array[voq_t] of source_voq_t;
  session: session_t;
  apb_cleared: boolean;
  source_quiet: boolean;
  flow: array[voq_t] of flow_t;
  last_adopted: session_t;
  egress_quiet: boolean;
  status_ch: array[status_slot_t] of status_t;
  credit_ch: array[credit_slot_t] of credit_t;
  source_resets: 0..SOURCE_RESETS;
  egress_resets: 0..EGRESS_RESETS;
  apb_resets: 0..APB_RESETS;
  calm: boolean;

-- Serial arithmetic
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

function older(a: count_t; b: count_t): count_t;
begin
  if newer(a, b) then return b; endif;
  return a;
end;

function smaller(a: diff_t; b: diff_t): diff_t;
begin
  if a < b then return a; endif;
  return b;
end;

-- Idle credit charged against the budget
function idle_sum(): idle_t;
var s: idle_t;
begin
  s := 0;
  for w: voq_t do
    if flow[w].synced & newer(flow[w].G, flow[w].R) then
      s := s + sdiff(flow[w].G, flow[w].R) + MAX_PKT;
    endif;
  endfor;
  return s;
end;

function status_count(): 0..STATUS_SLOTS;
var n: 0..STATUS_SLOTS;
begin
  n := 0;
  for s: status_slot_t do
    if status_ch[s].full then n := n + 1; endif;
  endfor;
  return n;
end;

function credit_count(): 0..CREDIT_SLOTS;
var n: 0..CREDIT_SLOTS;
begin
  n := 0;
  for s: credit_slot_t do
    if credit_ch[s].full then n := n + 1; endif;
  endfor;
  return n;
end;

function drained(): boolean;
begin
  for v: voq_t do
    if source[v].E != source[v].Q then return false; endif;
  endfor;
  return true;
end;

function in_use(ns: session_t): boolean;
begin
  if session = ns then return true; endif;
  if !isundefined(last_adopted) then
    if last_adopted = ns then return true; endif;
  endif;
  for v: voq_t do
    if flow[v].synced then
      if flow[v].session = ns then return true; endif;
    endif;
  endfor;
  for s: status_slot_t do
    if status_ch[s].full then
      if status_ch[s].session = ns then return true; endif;
    endif;
  endfor;
  for s: credit_slot_t do
    if credit_ch[s].full then
      if credit_ch[s].session = ns then return true; endif;
    endif;
  endfor;
  return false;
end;

-- Fabric delay is bounded, so no message in flight falls more than LAG units behind Q
function in_window(v: voq_t): boolean;
var next: count_t;
begin
  next := plus(source[v].Q, 1);
  for s: status_slot_t do
    if status_ch[s].full & status_ch[s].voq = v then
      if sdiff(status_ch[s].E, next) < -LAG | sdiff(status_ch[s].C, next) < -LAG then
        return false;
      endif;
    endif;
  endfor;
  for s: credit_slot_t do
    if credit_ch[s].full & credit_ch[s].valid[v] then
      if sdiff(credit_ch[s].G[v], next) < -LAG then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

-- The last enqueued packet has all its cells
function none_open(v: voq_t): boolean;
begin
  return source[v].packets = 0
         | source[v].arrived[source[v].packets - 1] = source[v].size[source[v].packets - 1];
end;

function complete_head(v: voq_t): boolean;
begin
  return source[v].arrived[0] = source[v].size[0];
end;

-- Shift one VOQ's counts so Q is zero, which loses nothing because rules compare only differences
procedure normalize(v: voq_t);
var base: count_t;
begin
  base := source[v].Q;
  source[v].E := plus(source[v].E, -base);
  source[v].Q := 0;
  source[v].C := plus(source[v].C, -base);
  if !isundefined(flow[v].R) then
    flow[v].R := plus(flow[v].R, -base);
    flow[v].G := plus(flow[v].G, -base);
  endif;
  if !isundefined(flow[v].P) then
    flow[v].P := plus(flow[v].P, -base);
  endif;
  for s: status_slot_t do
    if status_ch[s].full & status_ch[s].voq = v then
      status_ch[s].E := plus(status_ch[s].E, -base);
      status_ch[s].C := plus(status_ch[s].C, -base);
    endif;
  endfor;
  for s: credit_slot_t do
    if credit_ch[s].full & credit_ch[s].valid[v] then
      credit_ch[s].G[v] := plus(credit_ch[s].G[v], -base);
    endif;
  endfor;
end;

procedure normalize_all();
begin
  for v: voq_t do normalize(v); endfor;
end;

procedure clear_source_voq(v: voq_t);
begin
  source[v].E := 0;
  source[v].Q := 0;
  source[v].C := 0;
  source[v].packets := 0;
  undefine source[v].size;
  undefine source[v].arrived;
  source[v].started := false;
  undefine source[v].sent;
  source[v].idle_start := false;
  source[v].changed := false;
end;

procedure disarm(v: voq_t);
begin
  flow[v].armed := false;
  undefine flow[v].P;
end;

procedure clear_flow(v: voq_t);
begin
  flow[v].synced := false;
  undefine flow[v].session;
  undefine flow[v].R;
  undefine flow[v].G;
  disarm(v);
  flow[v].owe := false;
end;

procedure drop_status(s: status_slot_t);
begin
  status_ch[s].full := false;
  undefine status_ch[s].voq;
  undefine status_ch[s].session;
  undefine status_ch[s].E;
  undefine status_ch[s].C;
end;

procedure drop_credit(s: credit_slot_t);
begin
  credit_ch[s].full := false;
  undefine credit_ch[s].session;
  for v: voq_t do
    credit_ch[s].valid[v] := false;
  endfor;
  undefine credit_ch[s].G;
end;

startstate
begin
  for v: voq_t do
    clear_source_voq(v);
    clear_flow(v);
  endfor;
  for ns: session_t do
    session := ns;
  endfor;
  apb_cleared := false;
  source_quiet := false;
  undefine last_adopted;
  egress_quiet := false;
  for s: status_slot_t do drop_status(s); endfor;
  for s: credit_slot_t do drop_credit(s); endfor;
  source_resets := 0;
  egress_resets := 0;
  apb_resets := 0;
  calm := false;
end;

-- Source adapter

ruleset v: voq_t; sz: size_t do
  rule "enqueue first cell"
    !calm
    & (source[v].packets = 0
       | (source[v].packets = 1 & source[v].arrived[0] = source[v].size[0]))
    & sdiff(source[v].E, source[v].Q) + sz <= BACKLOG
  ==>
  var p: place_t;
  begin
    p := source[v].packets;
    if source[v].E = source[v].Q then
      source[v].idle_start := true;
    endif;
    source[v].size[p] := sz;
    source[v].arrived[p] := 1;
    source[v].packets := source[v].packets + 1;
    source[v].E := plus(source[v].E, 1);
    source[v].changed := true;
    normalize(v);
  end;
end;

ruleset v: voq_t do
  rule "enqueue next cell"
    source[v].packets > 0
    & source[v].arrived[source[v].packets - 1] < source[v].size[source[v].packets - 1]
  ==>
  var p: place_t;
  begin
    p := source[v].packets - 1;
    source[v].arrived[p] := source[v].arrived[p] + 1;
    source[v].E := plus(source[v].E, 1);
    source[v].changed := true;
    normalize(v);
  end;

  rule "start head packet"
    source[v].packets > 0 & !source[v].started
    & ((complete_head(v) & sdiff(source[v].C, source[v].Q) >= source[v].size[0])
       | (!complete_head(v) & sdiff(source[v].C, source[v].Q) >= MAX_PKT)
       | (source[v].idle_start & sdiff(source[v].C, source[v].Q) > 0))
  ==>
  begin
    source[v].started := true;
    source[v].sent := 0;
  end;

  rule "dequeue cell"
    source[v].started & source[v].sent < source[v].arrived[0]
    & in_window(v)
  ==>
  begin
    source[v].sent := source[v].sent + 1;
    source[v].Q := plus(source[v].Q, 1);
    if source[v].sent = source[v].size[0] then
      source[v].started := false;
      undefine source[v].sent;
      source[v].idle_start := false;
      if source[v].packets = 2 then
        source[v].size[0] := source[v].size[1];
        source[v].arrived[0] := source[v].arrived[1];
      else
        undefine source[v].size[0];
        undefine source[v].arrived[0];
      endif;
      undefine source[v].size[1];
      undefine source[v].arrived[1];
      source[v].packets := source[v].packets - 1;
    endif;
    normalize(v);
  end;

  -- A dormant VOQ sends its status again every IDLE_FORFEIT periods
  rule "send status"
    !source_quiet
    & (source[v].changed | newer(source[v].E, source[v].C)
       | (FORFEIT = 1 & FORFEIT_REPEATS = 1 & none_open(v)))
    & status_count() < STATUS_SLOTS
  ==>
  var placed: boolean;
  begin
    placed := false;
    for s: status_slot_t do
      if !placed & !status_ch[s].full then
        status_ch[s].full := true;
        status_ch[s].voq := v;
        status_ch[s].session := session;
        status_ch[s].E := source[v].E;
        status_ch[s].C := source[v].C;
        placed := true;
      endif;
    endfor;
    source[v].changed := false;
  end;
end;

-- A dormant VOQ gives back the credit beyond its backlog by advancing E and Q to C
ruleset v: voq_t do
  rule "forfeit idle credit"
    FORFEIT = 1 & none_open(v) & newer(source[v].C, source[v].E)
  ==>
  var d: diff_t;
  begin
    d := sdiff(source[v].C, source[v].E);
    source[v].E := plus(source[v].E, d);
    source[v].Q := plus(source[v].Q, d);
    source[v].changed := true;
    normalize(v);
  end;
end;

-- The next session differs from every session still held anywhere, unless SESSION was cleared
ruleset ns: session_t do
  rule "source reset"
    !calm & source_resets < SOURCE_RESETS & (apb_cleared | !in_use(ns))
  ==>
  begin
    for v: voq_t do clear_source_voq(v); endfor;
    session := ns;
    apb_cleared := false;
    source_quiet := status_count() > 0;
    source_resets := source_resets + 1;
    normalize_all();
  end;
end;

rule "APB reset"
  !calm & apb_resets < APB_RESETS
==>
begin
  if APB_KEEPS_SESSION = 0 then
    apb_cleared := true;
  endif;
  apb_resets := apb_resets + 1;
end;

rule "source quiet ends"
  source_quiet & status_count() = 0
==>
begin
  source_quiet := false;
end;

-- Credit cell at the source
ruleset s: credit_slot_t do
  rule "deliver credit"
    credit_ch[s].full
  ==>
  begin
    for v: voq_t do
      if credit_ch[s].valid[v] then
        if (SOURCE_CHECKS_SESSION = 0 | credit_ch[s].session = session)
           & newer(credit_ch[s].G[v], source[v].C) then
          assert sdiff(credit_ch[s].G[v], source[v].E) <= CREDIT "unexpected credit beyond the backlog";
          source[v].C := credit_ch[s].G[v];
          source[v].changed := true;
        endif;
      endif;
    endfor;
    drop_credit(s);
    normalize_all();
  end;

  rule "lose credit"
    !calm & credit_ch[s].full
  ==>
  begin
    drop_credit(s);
  end;
end;

-- Egress adapter

-- Status cell at the egress. A late status arrives after the round trip of the awaited credit,
-- which the model lets any status do.
ruleset s: status_slot_t; late: boolean do
  rule "deliver status"
    status_ch[s].full
  ==>
  var v: voq_t;
  var paid: count_t;
  var charge: diff_t;
  begin
    v := status_ch[s].voq;
    if egress_resets = 0 & flow[v].synced & status_ch[s].session = flow[v].session then
      assert !newer(status_ch[s].C, flow[v].G) "unexpected status with C ahead of G";
    endif;
    if !flow[v].synced
       | status_ch[s].session != flow[v].session
       | newer(status_ch[s].C, flow[v].G)
       | (NO_BEHIND_ADOPTION = 0 & sdiff(flow[v].G, status_ch[s].C) > IN_FLIGHT) then
      flow[v].synced := true;
      flow[v].session := status_ch[s].session;
      flow[v].R := status_ch[s].E;
      flow[v].G := status_ch[s].C;
      disarm(v);
      flow[v].owe := false;
      last_adopted := status_ch[s].session;
    else
      -- The shaper pays for the idle credit that the request has grown into, which must be
      -- the advance of the older of R and G
      paid := older(flow[v].R, flow[v].G);
      charge := 0;
      if SHAPER_CHARGE = 1 & newer(status_ch[s].E, flow[v].R) & newer(flow[v].G, flow[v].R) then
        charge := smaller(sdiff(status_ch[s].E, flow[v].R), sdiff(flow[v].G, flow[v].R));
      endif;
      if newer(status_ch[s].E, flow[v].R) then
        flow[v].R := status_ch[s].E;
      endif;
      assert plus(paid, charge) = older(flow[v].R, flow[v].G)
        "status charge differs from the advance of the older of R and G";

      -- A probe still missing a round trip after it was sent is resent as the current G. A
      -- probe that is shown hands over to G while G is still missing.
      if flow[v].armed & newer(flow[v].P, status_ch[s].C) then
        if late then
          flow[v].owe := true;
          flow[v].P := flow[v].G;
        endif;
      elsif flow[v].armed then
        if PROBE_HANDOVER = 1 & newer(flow[v].G, status_ch[s].C) then
          flow[v].P := flow[v].G;
        else
          disarm(v);
        endif;
      endif;
    endif;
    drop_status(s);
    normalize(v);
  end;

  rule "lose status"
    !calm & status_ch[s].full
  ==>
  begin
    drop_status(s);
  end;
end;

ruleset v: voq_t do
  rule "grant"
    flow[v].synced & newer(flow[v].R, flow[v].G)
  ==>
  var g: count_t;
  var before: count_t;
  var paid: count_t;
  var charge: diff_t;
  begin
    before := flow[v].G;

    -- The shaper pays for the part of the credit that covers the request, which must be the
    -- advance of the older of R and G
    paid := older(flow[v].R, flow[v].G);
    charge := CREDIT;
    if SHAPER_CHARGE = 1 then
      charge := smaller(sdiff(flow[v].R, flow[v].G), CREDIT);
    endif;
    g := plus(flow[v].G, CREDIT);
    flow[v].G := g;
    if newer(g, flow[v].R) & idle_sum() > BUDGET then
      flow[v].G := flow[v].R;
    endif;
    assert idle_sum() <= BUDGET | !newer(flow[v].G, flow[v].R) "grant passed the idle budget";
    assert plus(paid, charge) = older(flow[v].R, flow[v].G)
      "grant charge differs from the advance of the older of R and G";
    flow[v].owe := true;
    if !flow[v].armed then
      flow[v].armed := true;
      flow[v].P := flow[v].G;
    endif;
  end;
end;

-- Pack the owed credits of one session into a cell
ruleset cs: session_t do
  rule "send credit"
    !egress_quiet
    & credit_count() < CREDIT_SLOTS
    & exists v: voq_t do
        flow[v].owe & (ECHO_PER_FLOW = 0 | flow[v].session = cs)
      endexists
    & (ECHO_PER_FLOW = 1 | (!isundefined(last_adopted) & cs = last_adopted))
  ==>
  var placed: boolean;
  begin
    placed := false;
    for s: credit_slot_t do
      if !placed & !credit_ch[s].full then
        credit_ch[s].full := true;
        credit_ch[s].session := cs;
        for v: voq_t do
          if flow[v].owe & (ECHO_PER_FLOW = 0 | flow[v].session = cs) then
            credit_ch[s].valid[v] := true;
            credit_ch[s].G[v] := flow[v].G;
            flow[v].owe := false;
          endif;
        endfor;
        placed := true;
      endif;
    endfor;
  end;
end;

rule "egress reset"
  !calm & egress_resets < EGRESS_RESETS
==>
begin
  for v: voq_t do clear_flow(v); endfor;
  undefine last_adopted;
  egress_quiet := credit_count() > 0;
  egress_resets := egress_resets + 1;
  normalize_all();
end;

rule "egress quiet ends"
  egress_quiet & credit_count() = 0
==>
begin
  egress_quiet := false;
end;

-- Environment

rule "losses and resets stop"
  !calm
==>
begin
  calm := true;
end;

rule "rest"
  calm & drained() & status_count() = 0 & credit_count() = 0
==>
begin
end;

-- Properties

invariant "credit within backlog plus one credit"
  forall v: voq_t do
    sdiff(source[v].C, source[v].Q) <= sdiff(source[v].E, source[v].Q) + CREDIT
  endforall;

invariant "overdraft below one maximum packet"
  forall v: voq_t do
    sdiff(source[v].Q, source[v].C) < MAX_PKT
  endforall;

-- The shaper never pays for units the source has not enqueued
invariant "shaper paid only for enqueued units"
  egress_resets > 0
  | forall v: voq_t do
      !flow[v].synced | flow[v].session != session
      | !newer(older(flow[v].R, flow[v].G), source[v].E)
    endforall;

invariant "idle credit within budget"
  egress_resets > 0 | idle_sum() <= BUDGET;

-- The egress never counts less credit than the source holds or will receive
invariant "egress G covers the source"
  egress_resets > 0
  | forall v: voq_t do
      !flow[v].synced | flow[v].session != session
      | (!newer(source[v].C, flow[v].G)
         & forall s: credit_slot_t do
             !credit_ch[s].full | !credit_ch[s].valid[v] | credit_ch[s].session != session
             | !newer(credit_ch[s].G[v], flow[v].G)
           endforall)
    endforall;

-- Once losses and resets stop, every backlog can drain
liveness "backlog drains"
  !calm | drained();

-- Once losses and resets stop, the idle credit of drained VOQs can return to the budget
liveness "idle credit returns"
  !calm | (drained() & idle_sum() = 0);
