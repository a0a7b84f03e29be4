-- Qinling-PSW path and closing port

const
  SOURCES: 2;
  ENTRIES: 2;
  SECOND_ENTRIES: 1;
  DEPTH: 2;
  LIMIT: 1;
  PICKS: 2;

type
  source_t: 0..SOURCES-1;
  entry_t: 0..ENTRIES-1;
  class_t: enum {P, NP, CPL};
  tail_t: enum {T_OPEN, T_GOOD, T_MAL, T_NUL};
  entry_state_t: enum {E_FREE, E_RX, E_TAIL};
  takeback_t: enum {TB_NONE, TB_REQ, TB_DENIED};
  release_t: enum {R_NONE, R_DONE, R_ABANDONED};
  reply_t: enum {Y_NONE, Y_GRANT, Y_DENY};
  answer_t: enum {G_IDLE, G_WAIT};
  egress_t: enum {X_OPEN, X_CLOSING, X_CLOSED};
  phase_t: enum {K_SENDING, K_LOST};
  outcome_t: enum {O_NONE, O_FORWARDED, O_MALFORMED, O_CLOSED, O_ANSWERED};
  credit_t: 0..LIMIT;
  count_t: 0..DEPTH;
  slot_t: 0..DEPTH-1;
  pick_index_t: 0..PICKS-1;

  token_t: record
    entry: entry_t;
    wait: count_t;
  end;

  fifo_t: record
    count: count_t;
    slot: array [slot_t] of token_t;
  end;

  -- ingress entry, with the checker's view in queued, ahead and outcome
  ingress_entry_t: record
    state: entry_state_t;
    class: class_t;
    tail: tail_t;
    takeback: takeback_t;
    released: boolean;
    queued: boolean;
    ahead: array [entry_t] of boolean;
    outcome: outcome_t;
  end;

  pick_t: record
    source: source_t;
    entry: entry_t;
    class: class_t;
    phase: phase_t;
  end;

var
  ingress: array [source_t] of array [entry_t] of ingress_entry_t;
  queue: array [source_t] of array [class_t] of fifo_t;
  takeback_request: array [source_t] of array [entry_t] of boolean;
  takeback_reply: array [source_t] of array [entry_t] of reply_t;
  release: array [source_t] of array [entry_t] of release_t;
  answer: array [source_t] of array [entry_t] of answer_t;

  picks: record
    count: 0..PICKS;
    slot: array [pick_index_t] of pick_t;
  end;
  available: array [class_t] of credit_t;
  partner: array [class_t] of credit_t;
  egress: egress_t;

  closed: boolean;
  link_down_seen: boolean;
  trigger: boolean;
  port_enable: boolean;
  link_up: boolean;

  -- partner that never returns NP credits and a port that never closes
  np_stall: boolean;

  -- no trigger from here on, for the progress check
  calm: boolean;

-- checker helpers

procedure SetOutcome(s: source_t; k: entry_t; o: outcome_t);
begin
  assert ingress[s][k].state != E_FREE "outcome for a free entry";
  assert ingress[s][k].outcome = O_NONE "second outcome for one TLP";
  ingress[s][k].outcome := o;
end;

procedure Unqueue(s: source_t; k: entry_t);
begin
  ingress[s][k].queued := false;
  for j: entry_t do
    if j != k & ingress[s][j].state != E_FREE then
      ingress[s][j].ahead[k] := false;
    end;
  end;
end;

-- order check at pick, against the tokens still queued ahead
procedure CheckOrder(s: source_t; k: entry_t);
var c: class_t;
begin
  c := ingress[s][k].class;
  for j: entry_t do
    if j != k & ingress[s][k].ahead[j] then
      if ingress[s][j].class = P then
        error "TLP passes an earlier posted TLP of its path";
      elsif ingress[s][j].class = CPL & c = CPL then
        error "completion passes an earlier completion of its path";
      end;
    end;
  end;
end;

-- ingress side

procedure FreeEntry(s: source_t; k: entry_t);
begin
  alias e: ingress[s][k] do
    assert !e.queued "entry freed while its token is queued";
    assert answer[s][k] = G_IDLE "entry freed while the generator holds it";
    switch e.tail
    case T_GOOD:
      assert e.outcome != O_NONE "good TLP freed without an outcome";
      assert e.outcome != O_MALFORMED "good TLP logged as malformed";
    case T_MAL:
      assert e.outcome = O_MALFORMED "malformed TLP without its record";
    case T_NUL:
      assert e.outcome = O_NONE "nullified TLP with an outcome";
    else
      error "entry freed before its tail";
    endswitch;
    undefine e;
    e.state := E_FREE;
  end;
end;

-- ingress disposes of a TLP a reader abandoned before the tail
procedure DisposeAbandoned(s: source_t; k: entry_t);
begin
  if ingress[s][k].tail = T_GOOD then
    assert ingress[s][k].class != NP "request abandoned without an answer";
    SetOutcome(s, k, O_CLOSED);
  end;
  FreeEntry(s, k);
end;

procedure SendRelease(s: source_t; k: entry_t; r: release_t);
begin
  assert release[s][k] = R_NONE "second release in flight";
  release[s][k] := r;
end;

-- order queue

procedure Enqueue(s: source_t; k: entry_t; c: class_t);
var n: count_t;
begin
  alias q: queue[s][c] do
    assert q.count < DEPTH "token FIFO overflow";
    n := q.count;
    q.slot[n].entry := k;
    if c != P then
      q.slot[n].wait := queue[s][P].count;
    end;
    q.count := n + 1;
  end;
end;

-- every posted token that leaves, picked, drained or taken back, is a
-- departure for the barrier of the later tokens of its path
procedure Departure(s: source_t);
begin
  for d: class_t do
    if d != P then
      for i: slot_t do
        if i < queue[s][d].count then
          if queue[s][d].slot[i].wait > 0 then
            queue[s][d].slot[i].wait := queue[s][d].slot[i].wait - 1;
          end;
        end;
      end;
    end;
  end;
end;

procedure Pop(s: source_t; c: class_t);
begin
  alias q: queue[s][c] do
    for i: slot_t do
      if i + 1 < q.count then
        q.slot[i] := q.slot[i + 1];
      end;
    end;
    undefine q.slot[q.count - 1];
    q.count := q.count - 1;
  end;
  if c = P then
    Departure(s);
  end;
end;

-- egress side

procedure RestoreCredit(c: class_t);
begin
  assert available[c] < LIMIT "credit restored above its limit";
  available[c] := available[c] + 1;
end;

procedure RemovePick(i: pick_index_t);
begin
  for j: pick_index_t do
    if j >= i & j + 1 < picks.count then
      picks.slot[j] := picks.slot[j + 1];
    end;
  end;
  undefine picks.slot[picks.count - 1];
  picks.count := picks.count - 1;
end;

-- generator: UR or CA once the tail is good, then the entry goes back
procedure Answer(s: source_t; k: entry_t);
begin
  assert ingress[s][k].state = E_TAIL "generator holds a freed entry";
  if ingress[s][k].tail = T_GOOD then
    SetOutcome(s, k, O_ANSWERED);
  end;
  SendRelease(s, k, R_DONE);
end;

-- closed port: NP to the generator, P and CPL dropped
procedure Discard(s: source_t; k: entry_t; c: class_t);
begin
  assert ingress[s][k].state != E_FREE "egress holds a freed entry";
  if c = NP then
    assert answer[s][k] = G_IDLE "request handed to the generator twice";
    if ingress[s][k].tail = T_OPEN then
      answer[s][k] := G_WAIT;
    else
      Answer(s, k);
    end;
  else
    switch ingress[s][k].tail
    case T_OPEN:
      SendRelease(s, k, R_ABANDONED);
    case T_GOOD:
      SetOutcome(s, k, O_CLOSED);
      SendRelease(s, k, R_DONE);
    else
      SendRelease(s, k, R_DONE);
    endswitch;
  end;
end;

function Picked(c: class_t): 0..PICKS;
var n: 0..PICKS;
begin
  n := 0;
  for i: pick_index_t do
    if i < picks.count then
      if picks.slot[i].class = c then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function QueuesEmpty(): boolean;
begin
  return forall s: source_t do forall c: class_t do
    queue[s][c].count = 0 endforall endforall;
end;

-- start

ruleset stall: boolean do
  startstate "reset"
  begin
    for s: source_t do
      for k: entry_t do
        undefine ingress[s][k];
        ingress[s][k].state := E_FREE;
        takeback_request[s][k] := false;
        takeback_reply[s][k] := Y_NONE;
        release[s][k] := R_NONE;
        answer[s][k] := G_IDLE;
      end;
      for c: class_t do
        undefine queue[s][c];
        queue[s][c].count := 0;
      end;
    end;
    undefine picks;
    picks.count := 0;
    for c: class_t do
      available[c] := LIMIT;
      partner[c] := 0;
    end;
    egress := X_OPEN;
    closed := false;
    undefine link_down_seen;
    trigger := false;
    port_enable := true;
    link_up := true;
    np_stall := stall;
    calm := stall;
  end;
endruleset;

-- ingress rules

ruleset s: source_t; k: entry_t; c: class_t do
  -- one TLP at a time per port, and no token of a class whose take-back
  -- is not yet answered
  rule "ingress writes a header and enqueues"
    ingress[s][k].state = E_FREE
    & (s = 0 | k < SECOND_ENTRIES & c = P)
    & forall j: entry_t do
        ingress[s][j].state != E_RX
        & (ingress[s][j].state = E_FREE | ingress[s][j].class != c
           | ingress[s][j].takeback != TB_REQ)
      endforall
  ==>
  begin
    alias e: ingress[s][k] do
      e.class := c;

      -- the second source stores and forwards good posted writes
      if s = 0 then
        e.state := E_RX;
        e.tail := T_OPEN;
      else
        e.state := E_TAIL;
        e.tail := T_GOOD;
      end;
      e.takeback := TB_NONE;
      e.released := false;
      e.outcome := O_NONE;
      for j: entry_t do
        e.ahead[j] := j != k & ingress[s][j].state != E_FREE & ingress[s][j].queued
                      & (ingress[s][j].class = P | ingress[s][j].class = c & c = CPL);
      end;
      e.queued := true;
    end;
    Enqueue(s, k, c);
  end;
endruleset;

ruleset s: source_t; k: entry_t; t: tail_t do
  rule "ingress receives the tail"
    t != T_OPEN & ingress[s][k].state = E_RX
  ==>
  begin
    alias e: ingress[s][k] do
      e.state := E_TAIL;
      e.tail := t;
      if t = T_MAL then
        SetOutcome(s, k, O_MALFORMED);
      end;
      if e.released then
        DisposeAbandoned(s, k);
      elsif t != T_GOOD then
        assert !takeback_request[s][k] "second take-back request";
        takeback_request[s][k] := true;
        e.takeback := TB_REQ;
      end;
    end;
  end;
endruleset;

ruleset s: source_t; k: entry_t do
  rule "ingress receives a release"
    release[s][k] != R_NONE
  ==>
  var r: release_t;
  begin
    r := release[s][k];
    release[s][k] := R_NONE;
    alias e: ingress[s][k] do
      switch e.state
      case E_FREE:
        error "release of a free entry";
      case E_RX:
        if r != R_ABANDONED then
          error "release before the tail that is not abandoned";
        end;
        e.released := true;
      case E_TAIL:
        if e.released then
          error "second release of one entry";
        end;
        if e.tail = T_GOOD then
          if r = R_ABANDONED then
            DisposeAbandoned(s, k);
          else
            FreeEntry(s, k);
          end;
        else
          switch e.takeback
          case TB_REQ:
            e.released := true;
          case TB_DENIED:
            FreeEntry(s, k);
          else
            error "release of a bad TLP without a take-back";
          endswitch;
        end;
      endswitch;
    end;
  end;

  rule "ingress receives a take-back reply"
    takeback_reply[s][k] != Y_NONE
  ==>
  var y: reply_t;
  begin
    y := takeback_reply[s][k];
    takeback_reply[s][k] := Y_NONE;
    alias e: ingress[s][k] do
      if e.state != E_TAIL | e.takeback != TB_REQ then
        error "take-back reply not expected";
      end;
      if y = Y_GRANT then
        if e.released then
          error "take-back granted for a TLP a reader released";
        end;
        FreeEntry(s, k);
      else
        if e.released then
          FreeEntry(s, k);
        else
          e.takeback := TB_DENIED;
        end;
      end;
    end;
  end;
endruleset;

-- order queue rules

ruleset s: source_t; k: entry_t do
  rule "queue answers a take-back request"
    takeback_request[s][k]
  ==>
  var c: class_t; n: count_t;
  begin
    takeback_request[s][k] := false;
    assert ingress[s][k].state = E_TAIL "take-back request not expected";
    assert takeback_reply[s][k] = Y_NONE "second take-back reply";
    c := ingress[s][k].class;
    n := queue[s][c].count;
    if ingress[s][k].queued then
      -- still queued, so it is the newest token of its FIFO
      assert queue[s][c].slot[n - 1].entry = k "taken-back token is not the newest";
      undefine queue[s][c].slot[n - 1];
      queue[s][c].count := n - 1;
      if c = P then
        Departure(s);
      end;
      Unqueue(s, k);
      takeback_reply[s][k] := Y_GRANT;
    else
      takeback_reply[s][k] := Y_DENY;
    end;
  end;
endruleset;

-- egress rules

ruleset s: source_t; c: class_t do
  -- start only while the partner credits of the current link are valid
  rule "egress picks a head"
    egress = X_OPEN & link_up & picks.count < PICKS & queue[s][c].count > 0
    & (c = P | queue[s][c].slot[0].wait = 0)
    & available[c] > 0
  ==>
  var k: entry_t;
  begin
    k := queue[s][c].slot[0].entry;
    assert ingress[s][k].state != E_FREE "picked token names a free entry";
    assert ingress[s][k].queued "picked token is stale";
    CheckOrder(s, k);
    Unqueue(s, k);
    Pop(s, c);
    available[c] := available[c] - 1;
    picks.slot[picks.count].source := s;
    picks.slot[picks.count].entry := k;
    picks.slot[picks.count].class := c;
    picks.slot[picks.count].phase := K_SENDING;
    picks.count := picks.count + 1;
  end;
endruleset;

ruleset i: pick_index_t do
  rule "egress ends a TLP at its eop handshake"
    egress = X_OPEN & i < picks.count
    & picks.slot[i].phase = K_SENDING
    & (forall j: pick_index_t do j >= i | picks.slot[j].phase = K_LOST endforall)
    & ingress[picks.slot[i].source][picks.slot[i].entry].tail != T_OPEN
  ==>
  var s: source_t; k: entry_t; c: class_t;
  begin
    s := picks.slot[i].source;
    k := picks.slot[i].entry;
    c := picks.slot[i].class;
    if ingress[s][k].tail = T_GOOD then
      if link_up then
        assert partner[c] < LIMIT "partner receives a TLP beyond its credits";
        partner[c] := partner[c] + 1;
        SetOutcome(s, k, O_FORWARDED);
        SendRelease(s, k, R_DONE);
        RemovePick(i);
      else
        picks.slot[i].phase := K_LOST;
      end;
    else
      RestoreCredit(c);
      SendRelease(s, k, R_DONE);
      RemovePick(i);
    end;
  end;

  rule "closing egress unwinds a picked TLP"
    egress = X_CLOSING & i = 0 & picks.count > 0
  ==>
  begin
    RestoreCredit(picks.slot[i].class);
    Discard(picks.slot[i].source, picks.slot[i].entry, picks.slot[i].class);
    RemovePick(i);
  end;
endruleset;

-- drain in a fixed order, one token at a time
function Rank(s: source_t; c: class_t): 0..5;
begin
  switch c
  case P:
    return s * 3;
  case NP:
    return s * 3 + 1;
  else
    return s * 3 + 2;
  endswitch;
end;

function FirstToDrain(s: source_t; c: class_t): boolean;
begin
  return queue[s][c].count > 0
    & forall t: source_t do forall d: class_t do
        Rank(t, d) >= Rank(s, c) | queue[t][d].count = 0
      endforall endforall;
end;

ruleset s: source_t; c: class_t do
  rule "closed egress drains a token"
    egress != X_OPEN & picks.count = 0 & FirstToDrain(s, c)
  ==>
  var k: entry_t;
  begin
    k := queue[s][c].slot[0].entry;
    assert ingress[s][k].queued "drained token is stale";
    Unqueue(s, k);
    Discard(s, k, c);
    Pop(s, c);
  end;
endruleset;

-- the close is a level, because a trigger can follow a reopen before the
-- egress has seen it
rule "egress sees the port closed"
  egress = X_OPEN & closed
==>
begin
  egress := X_CLOSING;
end;

rule "egress has drained"
  egress = X_CLOSING & picks.count = 0 & QueuesEmpty()
==>
begin
  egress := X_CLOSED;
end;

-- generator

ruleset s: source_t; k: entry_t do
  rule "generator answers a request"
    answer[s][k] = G_WAIT & ingress[s][k].tail != T_OPEN
  ==>
  begin
    answer[s][k] := G_IDLE;
    Answer(s, k);
  end;
endruleset;

-- link partner and DLL

ruleset c: class_t do
  rule "partner returns a credit"
    link_up & partner[c] > 0 & !(np_stall & c = NP)
  ==>
  begin
    partner[c] := partner[c] - 1;
    RestoreCredit(c);
  end;
endruleset;

procedure LinkDown();
begin
  link_up := false;
  for c: class_t do
    partner[c] := 0;
  end;
  if closed then
    link_down_seen := true;
  end;
end;

rule "link goes down"
  link_up & !calm
==>
begin
  LinkDown();
  if !closed then
    trigger := true;
  end;
end;

rule "DLL takes a disabled link down"
  link_up & !port_enable
==>
begin
  LinkDown();
end;

-- the link retrains slower than containment reacts to its loss
rule "link comes up"
  !link_up & port_enable & !trigger
==>
begin
  link_up := true;
end;

-- containment

procedure Close();
begin
  trigger := false;
  closed := true;
  port_enable := false;
  link_down_seen := !link_up;
end;

rule "containment trigger"
  !closed & !trigger & !calm
==>
begin
  Close();
end;

rule "containment sees the link-down trigger"
  !closed & trigger
==>
begin
  Close();
end;

-- reopen only after the link was seen down, so that no credit of the old
-- link can come back after the counters restart
rule "containment reopens the port"
  closed & link_down_seen & egress = X_CLOSED & picks.count = 0 & QueuesEmpty()
==>
begin
  closed := false;
  egress := X_OPEN;
  for c: class_t do
    available[c] := LIMIT;
  end;
  undefine link_down_seen;
  port_enable := true;
end;

-- properties

invariant "credits held, in flight and at the partner stay within the limit"
  forall c: class_t do available[c] + partner[c] + Picked(c) <= LIMIT endforall;

rule "triggers stop"
  !calm
==>
begin
  calm := true;
end;

liveness "every TLP reaches an outcome without a trigger"
  !calm | np_stall | forall s: source_t do forall k: entry_t do
    ingress[s][k].state = E_FREE endforall endforall;

liveness "posted traffic passes stalled requests"
  !np_stall | forall s: source_t do forall k: entry_t do
    ingress[s][k].state = E_FREE | ingress[s][k].class != P endforall endforall;

cover "take-back granted"
  exists s: source_t do exists k: entry_t do
    takeback_reply[s][k] = Y_GRANT endexists endexists;

cover "take-back denied"
  exists s: source_t do exists k: entry_t do
    takeback_reply[s][k] = Y_DENY endexists endexists;

cover "take-back granted behind a waiting head"
  exists k: entry_t do
    takeback_reply[0][k] = Y_GRANT & queue[0][ingress[0][k].class].count > 0
  endexists;

cover "reader releases before the tail"
  exists k: entry_t do ingress[0][k].state = E_RX & ingress[0][k].released endexists;

cover "generator waits for a bad tail"
  exists k: entry_t do
    answer[0][k] = G_WAIT & ingress[0][k].tail != T_OPEN & ingress[0][k].tail != T_GOOD
  endexists;

cover "eop taken by a down link"
  picks.count > 0 & picks.slot[0].phase = K_LOST;

cover "closing egress holds a picked TLP"
  egress = X_CLOSING & picks.count > 0;

cover "token arrives at a drained port"
  egress = X_CLOSED & !QueuesEmpty();

cover "posted write starts while a request waits for NP credit"
  np_stall & available[NP] = 0 & queue[0][NP].count > 0
  & queue[0][NP].slot[0].wait = 0 & Picked(P) > 0;
