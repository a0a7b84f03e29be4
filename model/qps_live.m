-- Qinling-PSW live context and line handoff

const
  ENTRIES: 2;
  LINES: 3;
  MAXLEN: 2;
  EGRESSES: 2;
  DEPTH: 2;

type
  entry_t: 0..ENTRIES-1;
  line_t: 0..LINES-1;
  pos_t: 0..MAXLEN-1;
  len_t: 1..MAXLEN;
  count_t: 0..MAXLEN;
  egress_id_t: 0..EGRESSES-1;
  holders_t: 0..EGRESSES;
  slot_t: 0..DEPTH-1;
  depth_t: 0..DEPTH;

  -- a nullified tail takes the same path as a malformed one here
  tlp_state_t: enum {S_OPEN, S_GOOD, S_MAL, S_BAD};
  entry_phase_t: enum {I_FREE, I_RX, I_HELD, I_FREEING};
  reply_t: enum {Y_NONE, Y_GRANT, Y_DENY};
  egress_phase_t: enum {X_IDLE, X_PICKED, X_BODY};

  -- receive input of one cycle
  rx_input_t: enum {RX_NONE, RX_HEADER_1_TO_0, RX_HEADER_1_TO_1,
                    RX_HEADER_2_TO_0, RX_HEADER_2_TO_1, RX_HEADER_1_TO_BOTH,
                    RX_LINE, RX_LAST_GOOD, RX_LAST_MAL, RX_MARK_BAD};

  -- egress input of one cycle: go, stall (scheduler, read port, bank or
  -- transmit ready) or close (unwind)
  action_t: enum {A_GO, A_STALL, A_CLOSE};

  line_list_t: array [pos_t] of line_t;

  live_t: record
    valid: boolean;
    entry: entry_t;
    n: count_t;
    idx: line_list_t;
    state: tlp_state_t;
  end;

  header_ram_t: record
    len: len_t;
    target: array [egress_id_t] of boolean;
  end;

  line_ram_t: record
    final: boolean;
    n: count_t;
    idx: line_list_t;
    state: tlp_state_t;
  end;

  -- owed counts the queues and readers that still hold the TLP
  ingress_entry_t: record
    phase: entry_phase_t;
    owed: holders_t;
    replies: holders_t;
    freed: count_t;
    next: count_t;
    reader: array [egress_id_t] of boolean;
  end;

  fifo_t: record
    count: depth_t;
    slot: array [slot_t] of entry_t;
  end;

  egress_t: record
    phase: egress_phase_t;
    entry: entry_t;
    len: len_t;
    shared: boolean;
    snoop: boolean;
    n: count_t;
    idx: line_list_t;
    state: tlp_state_t;
    issued: count_t;
    returning: boolean;
    freed: count_t;
  end;

  release_t: record
    valid: boolean;
    entry: entry_t;
    freed: count_t;
  end;

  takeback_request_t: record
    valid: boolean;
    entry: entry_t;
  end;

  owner_t: record
    used: boolean;
    entry: entry_t;
    pos: pos_t;
  end;

  -- every register of the ingress, queues and egresses, and the line
  -- owners kept by the checker
  machine_t: record
    rx_busy: boolean;
    rx_len: len_t;
    live: live_t;
    header_ram: array [entry_t] of header_ram_t;
    line_ram: array [entry_t] of line_ram_t;
    ingress: array [entry_t] of ingress_entry_t;
    line_free: array [line_t] of boolean;
    takeback_request: takeback_request_t;
    takeback_reply: array [egress_id_t] of array [entry_t] of reply_t;
    queue: array [egress_id_t] of fifo_t;
    egress: array [egress_id_t] of egress_t;
    release: array [egress_id_t] of release_t;
    owner: array [line_t] of owner_t;
  end;

var
  m: machine_t;

  -- no unwind and no bad mark from here on, for the progress check
  calm: boolean;

-- checker helpers

function Owns(l: line_t; e: entry_t; p: pos_t): boolean;
begin
  return m.owner[l].used & m.owner[l].entry = e & m.owner[l].pos = p;
end;

procedure FreeLine(l: line_t; e: entry_t; p: pos_t);
begin
  assert !m.line_free[l] "line freed twice";
  assert Owns(l, e, p) "line freed by a party that does not own it";
  m.line_free[l] := true;
  undefine m.owner[l];
  m.owner[l].used := false;
end;

function Targets(e: entry_t): holders_t;
var n: holders_t;
begin
  n := 0;
  for x: egress_id_t do
    if m.header_ram[e].target[x] then
      n := n + 1;
    end;
  end;
  return n;
end;

-- ingress disposes of the entry once nobody else holds it
procedure TryDispose(e: entry_t);
begin
  alias i: m.ingress[e] do
    if i.phase = I_HELD & i.owed = 0 & i.replies = 0 then
      i.phase := I_FREEING;
      i.next := i.freed;
    end;
  end;
end;

procedure SendRelease(y: egress_id_t; e: entry_t; f: count_t);
begin
  assert m.ingress[e].reader[y] "release by an egress that does not hold the entry";
  m.ingress[e].reader[y] := false;
  m.release[y].valid := true;
  m.release[y].entry := e;
  m.release[y].freed := f;
end;

procedure PopHead(y: egress_id_t);
begin
  alias q: m.queue[y] do
    if q.count = 2 then
      q.slot[0] := q.slot[1];
    end;
    undefine q.slot[q.count - 1];
    q.count := q.count - 1;
  end;
end;

-- inputs that the partner and the egresses can give in this cycle

function RxValid(rx: rx_input_t): boolean;
var free_entry: boolean; free_line: boolean;
begin
  free_entry := exists d: entry_t do m.ingress[d].phase = I_FREE endexists;
  free_line := exists l: line_t do m.line_free[l] endexists;
  switch rx
  case RX_NONE:
    return true;
  case RX_HEADER_1_TO_0, RX_HEADER_1_TO_1, RX_HEADER_2_TO_0, RX_HEADER_2_TO_1,
       RX_HEADER_1_TO_BOTH:
    -- no new token before every take-back answer is in
    return !m.rx_busy & free_entry & !m.takeback_request.valid
           & forall d: entry_t do
               m.ingress[d].phase = I_FREE | m.ingress[d].replies = 0
             endforall;
  case RX_LINE:
    return m.rx_busy & free_line & m.live.n + 1 < m.rx_len;
  case RX_LAST_GOOD, RX_LAST_MAL:
    return m.rx_busy & free_line & m.live.n + 1 = m.rx_len;
  else
    return m.rx_busy & !calm;
  endswitch;
end;

-- go is offered only where it differs from a stall
function ActionValid(x: egress_id_t; a: action_t): boolean;
begin
  alias g: m.egress[x] do
    switch a
    case A_STALL:
      return true;
    case A_CLOSE:
      return g.phase != X_IDLE & !calm;
    else
      switch g.phase
      case X_IDLE:
        return m.queue[x].count > 0;
      case X_PICKED:
        return true;
      else
        return (g.state != S_OPEN & g.state != S_GOOD)
          | (g.issued < g.len & g.issued < g.n)
          | (g.state = S_GOOD & g.freed + (g.returning ? 1 : 0) = g.len);
      endswitch;
    endswitch;
  end;
end;

-- one clock cycle

ruleset rx: rx_input_t; a0: action_t; a1: action_t do
  rule "cycle"
    RxValid(rx) & ActionValid(0, a0) & ActionValid(1, a1)
  ==>
  var
    old: machine_t;
    act: array [egress_id_t] of action_t;
    picked: array [egress_id_t] of boolean;
    port_taken: boolean;
    e: entry_t;
    l: line_t;
    found: boolean;
    len: len_t;
    tail_state: tlp_state_t;
  begin
    old := m;
    undefine tail_state;
    act[0] := a0;
    act[1] := a1;

    -- take releases
    for y: egress_id_t do
      if old.release[y].valid then
        e := old.release[y].entry;
        alias i: m.ingress[e] do
          if (i.phase != I_RX & i.phase != I_HELD) | i.owed = 0 then
            error "release not expected";
          end;
          if Targets(e) > 1 then
            assert old.release[y].freed = 0 "reader of a shared TLP freed a line";
          else
            i.freed := old.release[y].freed;
          end;
          i.owed := i.owed - 1;
        end;
        undefine m.release[y];
        m.release[y].valid := false;
      end;
    end;

    -- take take-back replies
    for y: egress_id_t do
      for d: entry_t do
        if old.takeback_reply[y][d] != Y_NONE then
          alias i: m.ingress[d] do
            if i.phase != I_HELD | i.replies = 0 then
              error "take-back reply not expected";
            end;
            i.replies := i.replies - 1;
            if old.takeback_reply[y][d] = Y_GRANT then
              assert i.owed > 0 "take-back granted for a released TLP";
              i.owed := i.owed - 1;
            end;
          end;
          m.takeback_reply[y][d] := Y_NONE;
        end;
      end;
    end;
    for d: entry_t do
      TryDispose(d);
    end;

    -- run the egresses
    port_taken := false;
    for y: egress_id_t do
      picked[y] := false;
      alias o: old.egress[y] do
      alias g: m.egress[y] do
        if o.phase != X_IDLE then
          assert old.ingress[o.entry].phase = I_RX | old.ingress[o.entry].phase = I_HELD
            "egress holds an entry the ingress does not lend";
          assert old.ingress[o.entry].reader[y] "egress holds a stale entry";
        end;

        -- copy the live context until the state is final
        if o.phase = X_BODY & o.snoop & o.state = S_OPEN then
          if !old.live.valid | old.live.entry != o.entry then
            error "live context lost before its state was final";
          end;
          g.n := old.live.n;
          g.idx := old.live.idx;
          g.state := old.live.state;
        end;

        -- read data returns, and a private TLP frees the line in order
        if o.phase = X_BODY & o.returning then
          if !o.shared then
            FreeLine(o.idx[o.freed], o.entry, o.freed);
          end;
          g.freed := o.freed + 1;
          g.returning := false;
        end;

        if o.phase != X_IDLE & act[y] = A_CLOSE then
          -- unwind, abandoned if the tail was not seen
          SendRelease(y, o.entry, o.phase = X_BODY & !o.shared ? g.freed : 0);
          undefine g;
          g.phase := X_IDLE;
        elsif act[y] = A_GO then
          switch o.phase
          case X_IDLE:
            if old.queue[y].count > 0 then
              e := old.queue[y].slot[0];
              assert old.ingress[e].phase = I_RX | old.ingress[e].phase = I_HELD
                "token names an entry that is not lent";
              assert !old.ingress[e].reader[y] "entry picked twice";
              m.ingress[e].reader[y] := true;
              picked[y] := true;
              g.phase := X_PICKED;
              g.entry := e;
            end;
          case X_PICKED:
            -- one header and line RAM read port per ingress
            if !port_taken then
              port_taken := true;
              e := o.entry;
              g.phase := X_BODY;
              g.len := old.header_ram[e].len;
              g.shared := old.header_ram[e].target[0] & old.header_ram[e].target[1];
              g.issued := 0;
              g.freed := 0;
              g.returning := false;
              -- without a recorded tail the TLP is the one in the live
              -- context, and the read data is ignored
              if old.line_ram[e].final then
                g.snoop := false;
                g.n := old.line_ram[e].n;
                g.idx := old.line_ram[e].idx;
                g.state := old.line_ram[e].state;
              else
                if !old.live.valid | old.live.entry != e then
                  error "open TLP is not in the live context";
                end;
                g.snoop := true;
                g.n := old.live.n;
                g.idx := old.live.idx;
                g.state := old.live.state;
              end;
            end;
          case X_BODY:
            if o.state != S_OPEN & o.state != S_GOOD then
              -- nullified eop without data, release at once
              SendRelease(y, o.entry, o.shared ? 0 : g.freed);
              undefine g;
              g.phase := X_IDLE;
            elsif o.issued < o.len & o.issued < o.n then
              l := o.idx[o.issued];
              assert Owns(l, o.entry, o.issued) "read of a line the TLP does not own";
              g.issued := o.issued + 1;
              g.returning := true;
            elsif o.state = S_GOOD & g.freed = o.len & !g.returning then
              -- eop accepted
              SendRelease(y, o.entry, o.shared ? 0 : o.len);
              undefine g;
              g.phase := X_IDLE;
            end;
          endswitch;
        end;
      end;
      end;
    end;

    -- pop picked heads
    for y: egress_id_t do
      if picked[y] then
        PopHead(y);
      end;
    end;

    -- answer a take-back request in every target queue, after this
    -- cycle's picks, by removing the token (the newest of its FIFO)
    if old.takeback_request.valid then
      e := old.takeback_request.entry;
      for y: egress_id_t do
        if old.header_ram[e].target[y] then
          found := false;
          for s: slot_t do
            if s < m.queue[y].count then
              if m.queue[y].slot[s] = e then
                found := true;
              end;
            end;
          end;
          assert m.takeback_reply[y][e] = Y_NONE "second take-back reply";
          if found then
            alias q: m.queue[y] do
              assert q.slot[q.count - 1] = e "taken-back token is not the newest";
              undefine q.slot[q.count - 1];
              q.count := q.count - 1;
            end;
            m.takeback_reply[y][e] := Y_GRANT;
          else
            m.takeback_reply[y][e] := Y_DENY;
          end;
        end;
      end;
      undefine m.takeback_request;
      m.takeback_request.valid := false;
    end;

    -- receive
    switch rx
    case RX_HEADER_1_TO_0, RX_HEADER_1_TO_1, RX_HEADER_2_TO_0, RX_HEADER_2_TO_1,
         RX_HEADER_1_TO_BOTH:
      len := (rx = RX_HEADER_2_TO_0 | rx = RX_HEADER_2_TO_1) ? 2 : 1;
      found := false;
      for d: entry_t do
        if !found & old.ingress[d].phase = I_FREE then
          e := d;
          found := true;
        end;
      end;
      -- clear the final flag of the reused entry with the header write
      undefine m.line_ram[e];
      m.line_ram[e].final := false;
      m.header_ram[e].len := len;
      m.header_ram[e].target[0] := rx != RX_HEADER_1_TO_1 & rx != RX_HEADER_2_TO_1;
      m.header_ram[e].target[1] := rx != RX_HEADER_1_TO_0 & rx != RX_HEADER_2_TO_0;
      m.ingress[e].phase := I_RX;
      m.ingress[e].owed := Targets(e);
      m.ingress[e].replies := 0;
      m.ingress[e].freed := 0;
      for y: egress_id_t do
        m.ingress[e].reader[y] := false;
      end;
      m.rx_busy := true;
      m.rx_len := len;
      undefine m.live;
      m.live.valid := true;
      m.live.entry := e;
      m.live.n := 0;
      m.live.state := S_OPEN;
      for y: egress_id_t do
        if m.header_ram[e].target[y] then
          alias q: m.queue[y] do
            assert q.count < DEPTH "token FIFO overflow";
            q.slot[q.count] := e;
            q.count := q.count + 1;
          end;
        end;
      end;

    case RX_LINE, RX_LAST_GOOD, RX_LAST_MAL:
      found := false;
      for k: line_t do
        if !found & old.line_free[k] then
          l := k;
          found := true;
        end;
      end;
      e := old.live.entry;
      assert !m.owner[l].used "line written while owned";
      m.line_free[l] := false;
      m.owner[l].used := true;
      m.owner[l].entry := e;
      m.owner[l].pos := old.live.n;
      m.live.idx[old.live.n] := l;
      m.live.n := old.live.n + 1;
      if rx = RX_LAST_GOOD then
        tail_state := S_GOOD;
      elsif rx = RX_LAST_MAL then
        tail_state := S_MAL;
      end;

    case RX_MARK_BAD:
      tail_state := S_BAD;

    else
    endswitch;

    -- tail: the line RAM is written and the state becomes final
    if !isundefined(tail_state) then
      e := old.live.entry;
      m.live.state := tail_state;
      m.line_ram[e].final := true;
      m.line_ram[e].n := m.live.n;
      m.line_ram[e].idx := m.live.idx;
      m.line_ram[e].state := tail_state;
      m.rx_busy := false;
      undefine m.rx_len;
      m.ingress[e].phase := I_HELD;
      if tail_state != S_GOOD & m.ingress[e].owed > 0 then
        assert !m.takeback_request.valid "take-back request lost";
        m.takeback_request.valid := true;
        m.takeback_request.entry := e;
        m.ingress[e].replies := Targets(e);
      end;
      TryDispose(e);
    end;

    -- free the rest of one entry, a line per cycle, then the entry
    found := false;
    for d: entry_t do
      if !found & old.ingress[d].phase = I_FREEING then
        found := true;
        if old.ingress[d].next < old.line_ram[d].n then
          FreeLine(old.line_ram[d].idx[old.ingress[d].next], d, old.ingress[d].next);
          m.ingress[d].next := old.ingress[d].next + 1;
        else
          for k: line_t do
            assert !m.owner[k].used | m.owner[k].entry != d "entry freed with a line";
          end;
          for y: egress_id_t do
            assert m.egress[y].phase = X_IDLE | m.egress[y].entry != d
              "entry freed while an egress holds it";
            assert !m.release[y].valid | m.release[y].entry != d
              "entry freed with a release in flight";
            assert m.takeback_reply[y][d] = Y_NONE
              "entry freed with a take-back reply in flight";
            for s: slot_t do
              assert s >= m.queue[y].count | m.queue[y].slot[s] != d
                "entry freed while a token names it";
            end;
          end;
          undefine m.ingress[d];
          m.ingress[d].phase := I_FREE;
          undefine m.header_ram[d];
          undefine m.line_ram[d];
        end;
      end;
    end;
  end;
endruleset;

-- reset

startstate "reset"
begin
  undefine m;
  calm := false;
  m.rx_busy := false;
  m.live.valid := false;
  for e: entry_t do
    m.ingress[e].phase := I_FREE;
  end;
  for l: line_t do
    m.line_free[l] := true;
    m.owner[l].used := false;
  end;
  m.takeback_request.valid := false;
  for x: egress_id_t do
    m.queue[x].count := 0;
    m.egress[x].phase := X_IDLE;
    m.release[x].valid := false;
    for e: entry_t do
      m.takeback_reply[x][e] := Y_NONE;
    end;
  end;
end;

-- properties

invariant "free list matches the line owners"
  forall l: line_t do m.line_free[l] = !m.owner[l].used endforall;

invariant "every held line belongs to a live entry"
  forall l: line_t do
    !m.owner[l].used | m.ingress[m.owner[l].entry].phase != I_FREE
  endforall;

invariant "one line per position of a TLP"
  forall l: line_t do forall k: line_t do
    l = k | !m.owner[l].used | !m.owner[k].used
    | m.owner[l].entry != m.owner[k].entry | m.owner[l].pos != m.owner[k].pos
  endforall endforall;

invariant "a reader and the freeing ingress never share an entry"
  forall x: egress_id_t do
    m.egress[x].phase = X_IDLE | m.ingress[m.egress[x].entry].phase != I_FREEING
  endforall;

rule "unwinds stop"
  !calm
==>
begin
  calm := true;
end;

liveness "every entry and line is freed without an unwind"
  !calm | forall e: entry_t do m.ingress[e].phase = I_FREE endforall
  & forall l: line_t do m.line_free[l] endforall;

cover "take-back denied by a pick"
  exists x: egress_id_t do exists e: entry_t do
    m.takeback_reply[x][e] = Y_DENY endexists endexists;

cover "take-back granted"
  exists x: egress_id_t do exists e: entry_t do
    m.takeback_reply[x][e] = Y_GRANT endexists endexists;

cover "reader copies the live context of an open TLP"
  exists x: egress_id_t do
    m.egress[x].phase = X_BODY & m.egress[x].snoop & m.egress[x].state = S_OPEN
  endexists;

cover "reader takes the line RAM"
  exists x: egress_id_t do m.egress[x].phase = X_BODY & !m.egress[x].snoop endexists;

cover "release before the tail after a line was freed"
  exists x: egress_id_t do
    m.release[x].valid & m.release[x].freed > 0
    & m.ingress[m.release[x].entry].phase = I_RX
  endexists;

cover "line freed by the reader rewritten in the same TLP"
  m.live.valid & m.live.n = 2 & m.live.idx[0] = m.live.idx[1];

cover "two readers of one TLP"
  m.egress[0].phase != X_IDLE & m.egress[1].phase != X_IDLE
  & m.egress[0].entry = m.egress[1].entry;

cover "entry received while the other is freed"
  exists e: entry_t do exists d: entry_t do
    m.ingress[e].phase = I_RX & m.ingress[d].phase = I_FREEING endexists endexists;
