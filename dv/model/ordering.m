-- Class 0 ordering pipeline of one router and the next router, cycle by cycle

const
  -- sizes
  BUF : 2;
  SW_DEPTH : 1;
  R_LIST : 2;
  R_POOL : 1;

  -- budgets of reconfiguration events in one run
  CHANGES : 2;
  REMAPS : 0;

  -- 0 leaves the order assertions out, to show a hang that a reorder would hide
  CHECK_ORDER : 1;

  -- traffic from input 1
  IN1_TRAFFIC : 1;

  -- 0: headers take the active bank, 1: each header brings its epoch from another router
  ALLOW_HDR_EPOCH : 0;

  -- enabled event kinds
  ALLOW_ENABLE : 1;
  ALLOW_LINK : 1;
  ALLOW_EPOCH : 1;
  -- open and close of the standby bank, which may rewrite its entry
  ALLOW_BANK_CMD : 0;

  -- 0: one ordered list per input VC, 1: lists per VC and target column
  LIST_DESIGN : 0;
  -- per-column lists only: 1 re-tags a re-routed packet with the current version
  RETAG : 0;
  -- 0: wait for the old VC to drain before the swap, 1: header fence
  REMAP_MODE : 1;
  -- header fence: 0 marks the first packet on the new VC, 1 marks until the old VC drains
  FENCE_MARK : 1;
  -- header fence: 0 waits for the old VC to be empty, 1 waits for a snapshot of it
  SNAPSHOT : 1;
  -- class 0 segment steps on 0: another route version, 1: another version or bank,
  -- 2: also a bank state change since the last decision, 3: as 2, but the bank step
  -- only at a bank-bound decision of the other bank than the segment is bound to,
  -- 4: as 3, but against the bank of the last decision, bank-free or not
  SEGMENT_RULE : 3;
  -- 2 adds a destination that both banks send to Y, for unmarked packets of input 0
  DESTS : 1;

  VMAX : CHANGES;
  EXTRA_MAX : 2 * BUF + CHANGES;
  PICKS : 1 + IN1_TRAFFIC;
  AGE_MOD : 8;
  DRAIN_LIMIT : 48;
  PORT_X : 0;
  PORT_Y : 1;

type
  port_t : 0 .. 1;
  in_t : 0 .. 1;
  vc_t : 0 .. 1;
  list_t : 0 .. 1;
  pick_t : 0 .. PICKS;
  event_t : enum { EV_NONE, EV_ENABLE_X, EV_ENABLE_Y, EV_LINK_X, EV_LINK_Y, EV_EPOCH, EV_OPEN,
                   EV_CLOSE, EV_CLOSE_NEW, EV_REMAP, EV_ABORT };
  ver_t : 0 .. VMAX;
  bank_t : 0 .. 1;
  dest_t : 0 .. DESTS - 1;
  -- arrivals at input 0: none, unmarked, first of the pair, second of the pair, unmarked
  -- to destination 1, and at input 1: none or unmarked to destination a1 - 1
  arrive0_t : 0 .. 2 + DESTS;
  arrive1_t : 0 .. DESTS;
  tag_t : 0 .. VMAX + EXTRA_MAX;
  age_t : 0 .. AGE_MOD - 1;
  mark_t : enum { PLAIN, FIRST, SECOND };
  where_t : enum { IN_ROUTER, TO_NEXT, GONE };
  remap_t : enum { REMAP_IDLE, REMAP_QUIESCE };

  upkt_t : record
    mark : mark_t;
    port : port_t;
    tag : tag_t;
    reroute : boolean;
    age : age_t;
    epoch : bank_t;
    dest : dest_t;
  end;

  ulist_t : record
    n : 0 .. BUF;
    e : array [0 .. BUF - 1] of upkt_t;
  end;

  arrival_t : record
    n : 0 .. BUF;
    e : array [0 .. BUF - 1] of mark_t;
    age : array [0 .. BUF - 1] of age_t;
    epoch : array [0 .. BUF - 1] of bank_t;
    dest : array [0 .. BUF - 1] of dest_t;
  end;

  sw_t : record
    n : 0 .. SW_DEPTH;
    e : array [0 .. SW_DEPTH - 1] of mark_t;
  end;

  rpkt_t : record
    mark : mark_t;
    fence : boolean;
    fence_vc : vc_t;
    snap : 0 .. R_LIST + R_POOL;
  end;

  rlist_t : record
    n : 0 .. R_LIST;
    e : array [0 .. R_LIST - 1] of rpkt_t;
  end;

  rpool_t : record
    n : 0 .. R_POOL;
    e : array [0 .. R_POOL - 1] of rpkt_t;
  end;

  wire_t : record
    valid : boolean;
    vc : vc_t;
    pkt : rpkt_t;
  end;

  state_t : record
    -- input ports
    arrivals : array [in_t] of arrival_t;
    lists : array [in_t] of array [list_t] of ulist_t;
    inflight : array [in_t] of 0 .. BUF + 2 * SW_DEPTH;
    launched : array [in_t] of tag_t;
    notice : array [in_t] of 0 .. 2;
    next_age : array [in_t] of age_t;

    -- A tag is the route version plus the segment steps that no version step caused.
    -- Two tags of an input are equal exactly when the design's segments are. The bank
    -- is that of the last decision, or with SEGMENT_RULE 3 the segment's binding.
    extra : array [in_t] of 0 .. EXTRA_MAX;
    last_bank : array [in_t] of bank_t;
    bank_moved : array [in_t] of boolean;

    -- switch toward each output
    sw : array [in_t] of array [port_t] of sw_t;

    -- usable mask, banks and route version
    enabled : array [port_t] of boolean;
    link : array [port_t] of boolean;
    epoch : bank_t;
    standby_open : boolean;
    entry : array [bank_t] of array [dest_t] of port_t;
    version : ver_t;
    changes_left : 0 .. CHANGES;

    -- output X toward the next router
    map_vc : vc_t;
    remap : remap_t;
    remaps_left : 0 .. REMAPS;
    fence_pending : boolean;
    fence_vc : vc_t;
    credit : array [vc_t] of 0 .. R_LIST;
    credit_wire : array [vc_t] of 0 .. 1;
    empty_wire : array [vc_t] of boolean;
    wire : wire_t;

    -- next router input and output
    rlist : array [vc_t] of rlist_t;
    rpool : array [vc_t] of rpool_t;

    -- arrivals and events have stopped and every output takes what it holds
    drain : boolean;
    drain_cycles : 0 .. DRAIN_LIMIT;

    -- pair of class 0 packets of input 0 whose order is checked
    marks : 0 .. 2;
    first_at : where_t;
    second_gone : boolean;
  end;

var
  s : state_t;

-- queues

procedure ulist_pop(var q : ulist_t);
begin
  for i : 0 .. BUF - 1 do
    if i + 1 < q.n then
      q.e[i] := q.e[i + 1];
    end;
  end;
  undefine q.e[q.n - 1];
  q.n := q.n - 1;
end;

procedure ulist_push(var q : ulist_t; p : upkt_t);
begin
  assert q.n < BUF "input list overflow";
  q.e[q.n] := p;
  q.n := q.n + 1;
end;

procedure arrival_pop(var q : arrival_t);
begin
  for i : 0 .. BUF - 1 do
    if i + 1 < q.n then
      q.e[i] := q.e[i + 1];
      q.age[i] := q.age[i + 1];
      if ALLOW_HDR_EPOCH = 1 then
        q.epoch[i] := q.epoch[i + 1];
      end;
      q.dest[i] := q.dest[i + 1];
    end;
  end;
  undefine q.e[q.n - 1];
  undefine q.age[q.n - 1];
  undefine q.epoch[q.n - 1];
  undefine q.dest[q.n - 1];
  q.n := q.n - 1;
end;

procedure sw_pop(var q : sw_t);
begin
  for i : 0 .. SW_DEPTH - 1 do
    if i + 1 < q.n then
      q.e[i] := q.e[i + 1];
    end;
  end;
  undefine q.e[q.n - 1];
  q.n := q.n - 1;
end;

procedure rlist_pop(var q : rlist_t);
begin
  for i : 0 .. R_LIST - 1 do
    if i + 1 < q.n then
      q.e[i] := q.e[i + 1];
    end;
  end;
  undefine q.e[q.n - 1];
  q.n := q.n - 1;
end;

procedure rpool_pop(var q : rpool_t);
begin
  for i : 0 .. R_POOL - 1 do
    if i + 1 < q.n then
      q.e[i] := q.e[i + 1];
    end;
  end;
  undefine q.e[q.n - 1];
  q.n := q.n - 1;
end;

-- order bookkeeping of the marked pair

procedure pair_reset(var n : state_t);
begin
  if n.marks = 2 & n.first_at = GONE & n.second_gone then
    n.marks := 0;
    undefine n.first_at;
    n.second_gone := false;
  elsif n.marks = 1 & n.first_at = GONE then
    n.marks := 0;
    undefine n.first_at;
  end;
end;

procedure pair_dropped(var n : state_t; m : mark_t);
begin
  if m = FIRST then
    n.first_at := GONE;
  elsif m = SECOND then
    n.second_gone := true;
  end;
  pair_reset(n);
end;

procedure pair_leaves_router(var n : state_t; m : mark_t; o : port_t);
begin
  if m = FIRST then
    n.first_at := (o = PORT_X) ? TO_NEXT : GONE;
  elsif m = SECOND then
    assert CHECK_ORDER = 0 | n.first_at != IN_ROUTER "class 0 order broken at the router";
    if o = PORT_Y then
      n.second_gone := true;
    end;
  end;
  pair_reset(n);
end;

procedure pair_leaves_next(var n : state_t; m : mark_t);
begin
  if m = FIRST then
    n.first_at := GONE;
  elsif m = SECOND then
    assert CHECK_ORDER = 0 | n.first_at != TO_NEXT "class 0 order broken at the next router";
    n.second_gone := true;
  end;
  pair_reset(n);
end;

-- route decision

function usable(o : port_t) : boolean;
begin
  return s.enabled[o] & s.link[o];
end;

function any_usable() : boolean;
begin
  return usable(PORT_X) | usable(PORT_Y);
end;

-- Destination 0 names X in bank 0 and Y in bank 1 until a bank is rewritten.
function route_port(b : bank_t; d : dest_t) : port_t;
begin
  if usable(PORT_X) & usable(PORT_Y) then
    return s.entry[b][d];
  elsif usable(PORT_X) then
    return PORT_X;
  else
    return PORT_Y;
  end;
end;

-- A header from another router keeps its epoch unless that bank is open, and one from
-- an endpoint takes the active bank.
function route_bank(p : upkt_t) : bank_t;
begin
  if ALLOW_HDR_EPOCH = 0 then
    return s.epoch;
  elsif s.standby_open & p.epoch != s.epoch then
    return s.epoch;
  else
    return p.epoch;
  end;
end;

-- The bank check: the other bank, unless it is open, gives the decision the same
-- output. A header from an endpoint gets no check.
function bank_free(b : bank_t; d : dest_t) : boolean;
begin
  return ALLOW_HDR_EPOCH = 1 & !s.standby_open & route_port(1 - b, d) = route_port(b, d);
end;

-- Without header epochs the bank moves only at a commit, which steps the version too,
-- so the bank is kept only with them.
procedure segment_step(var n : state_t; i : in_t; b : bank_t; free : boolean);
  var step : boolean;
begin
  step := false;

  -- bank state change
  if SEGMENT_RULE >= 2 & n.bank_moved[i] then
    step := true;
    n.bank_moved[i] := false;
    if SEGMENT_RULE = 3 then
      undefine n.last_bank[i];
    end;
  end;

  -- bank of the decision
  if ALLOW_HDR_EPOCH = 1 & SEGMENT_RULE >= 1 then
    if SEGMENT_RULE <= 2 | !free then
      if !isundefined(n.last_bank[i]) then
        if n.last_bank[i] != b then
          step := true;
        end;
      end;
      n.last_bank[i] := b;
    elsif SEGMENT_RULE = 4 then
      n.last_bank[i] := b;
    end;
  end;

  if step then
    n.extra[i] := n.extra[i] + 1;
  end;
end;

function list_total(i : in_t) : 0 .. 2 * BUF;
begin
  return s.lists[i][0].n + s.lists[i][1].n;
end;

function list_total_of(var n : state_t; i : in_t) : 0 .. 2 * BUF;
begin
  return n.lists[i][0].n + n.lists[i][1].n;
end;

-- per-column lists: an older packet of the VC with another tag holds the head
function older_other_tag(i : in_t; p : upkt_t) : boolean;
begin
  for l : list_t do
    for k : 0 .. BUF - 1 do
      if k < s.lists[i][l].n then
        if s.lists[i][l].e[k].tag != p.tag
           & s.lists[i][l].e[k].age != p.age
           & (p.age + AGE_MOD - s.lists[i][l].e[k].age) % AGE_MOD < AGE_MOD / 2 then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

function fence_open(i : in_t; l : list_t; p : upkt_t) : boolean;
begin
  if s.inflight[i] > 0 then
    if s.launched[i] != p.tag then
      return false;
    end;
  end;
  if LIST_DESIGN = 1 then
    return !older_other_tag(i, p);
  end;
  return true;
end;

-- next router

function r_present(v : vc_t) : 0 .. R_LIST + R_POOL;
begin
  return s.rlist[v].n + s.rpool[v].n;
end;

function n_present(var n : state_t; v : vc_t) : 0 .. R_LIST + R_POOL;
begin
  return n.rlist[v].n + n.rpool[v].n;
end;

function r_fence_open(p : rpkt_t) : boolean;
begin
  if !p.fence then
    return true;
  elsif SNAPSHOT = 1 then
    return p.snap = 0;
  else
    return r_present(p.fence_vc) = 0;
  end;
end;

-- A segment that moves on with the route version starts unbound. The next decision
-- sees the new version, so the binding can be dropped in the cycle of the event.
procedure version_step(var n : state_t);
begin
  n.version := s.version + 1;
  n.changes_left := s.changes_left - 1;
  if SEGMENT_RULE = 3 then
    for i : in_t do
      undefine n.last_bank[i];
    end;
  end;
end;

-- one clock cycle

procedure clock(a0 : arrive0_t; e0 : bank_t; a1 : arrive1_t; e1 : bank_t; ev : event_t;
                wd : dest_t; px : pick_t; py : pick_t; pr : 0 .. 2)
  var n : state_t;
  var m : mark_t;
  var o : port_t;
  var p : upkt_t;
  var r : rpkt_t;
  var v : vc_t;
  var b : bank_t;
  var low : tag_t;
  var launched : boolean;
  var taken : boolean;
  var drained : array [vc_t] of boolean;
  begin
    n := s;

    -- departure notices from the last cycle
    for i : in_t do
      n.inflight[i] := s.inflight[i] - s.notice[i];
      n.notice[i] := 0;
    end;

    -- output Y
    if py != 0 then
      m := s.sw[py - 1][PORT_Y].e[0];
      sw_pop(n.sw[py - 1][PORT_Y]);
      n.notice[py - 1] := n.notice[py - 1] + 1;
      if !s.link[PORT_Y] then
        pair_dropped(n, m);
      else
        pair_leaves_router(n, m, PORT_Y);
      end;
    end;

    -- output X, whose class 0 level uses VC map_vc on the link
    n.wire.valid := false;
    undefine n.wire.vc;
    undefine n.wire.pkt;
    if px != 0 then
      m := s.sw[px - 1][PORT_X].e[0];
      v := s.map_vc;
      if !s.link[PORT_X] then
        sw_pop(n.sw[px - 1][PORT_X]);
        n.notice[px - 1] := n.notice[px - 1] + 1;
        pair_dropped(n, m);
      elsif s.remap = REMAP_IDLE & s.credit[v] > 0 then
        sw_pop(n.sw[px - 1][PORT_X]);
        n.notice[px - 1] := n.notice[px - 1] + 1;
        n.credit[v] := n.credit[v] - 1;
        r.mark := m;
        r.fence := REMAP_MODE = 1 & s.fence_pending;
        if r.fence then
          r.fence_vc := s.fence_vc;
          if FENCE_MARK = 0 then
            n.fence_pending := false;
            undefine n.fence_vc;
          end;
        else
          undefine r.fence_vc;
        end;
        undefine r.snap;
        n.wire.valid := true;
        n.wire.vc := v;
        n.wire.pkt := r;
        pair_leaves_router(n, m, PORT_X);
      end;
    end;

    -- read scheduler: one list head per input per cycle
    for i : in_t do
      launched := false;
      for l : list_t do
        if !launched & s.lists[i][l].n > 0 then
          p := s.lists[i][l].e[0];
          if !p.reroute then
            if !usable(p.port) then
              n.lists[i][l].e[0].reroute := true;
            elsif fence_open(i, l, p) & s.sw[i][p.port].n < SW_DEPTH then
              launched := true;
              ulist_pop(n.lists[i][l]);
              n.sw[i][p.port].e[n.sw[i][p.port].n] := p.mark;
              n.sw[i][p.port].n := n.sw[i][p.port].n + 1;
              n.inflight[i] := n.inflight[i] + 1;
              n.launched[i] := p.tag;
            end;
          end;
        end;
      end;
    end;

    -- route stage: a re-route of a list head goes ahead of a new header
    for i : in_t do
      taken := false;
      for l : list_t do
        if !taken & s.lists[i][l].n > 0 then
          if s.lists[i][l].e[0].reroute then
            taken := true;
            p := s.lists[i][l].e[0];
            b := route_bank(p);
            if !any_usable() then
              ulist_pop(n.lists[i][l]);
              pair_dropped(n, p.mark);
            elsif LIST_DESIGN = 0 then
              segment_step(n, i, b, bank_free(b, p.dest));
              n.lists[i][l].e[0].port := route_port(b, p.dest);
              n.lists[i][l].e[0].tag := s.version + n.extra[i];
              n.lists[i][l].e[0].reroute := false;
            else
              ulist_pop(n.lists[i][l]);
              p.port := route_port(b, p.dest);
              if RETAG = 1 then
                segment_step(n, i, b, bank_free(b, p.dest));
                p.tag := s.version + n.extra[i];
              end;
              p.reroute := false;
              ulist_push(n.lists[i][p.port], p);
            end;
          end;
        end;
      end;
      if !taken & s.arrivals[i].n > 0 then
        p.mark := s.arrivals[i].e[0];
        p.age := s.arrivals[i].age[0];
        if ALLOW_HDR_EPOCH = 1 then
          p.epoch := s.arrivals[i].epoch[0];
        else
          undefine p.epoch;
        end;
        p.dest := s.arrivals[i].dest[0];
        arrival_pop(n.arrivals[i]);
        if !any_usable() then
          pair_dropped(n, p.mark);
        else
          b := route_bank(p);
          segment_step(n, i, b, bank_free(b, p.dest));
          p.port := route_port(b, p.dest);
          p.tag := s.version + n.extra[i];
          p.reroute := false;
          if LIST_DESIGN = 0 then
            ulist_push(n.lists[i][0], p);
          else
            ulist_push(n.lists[i][p.port], p);
          end;
        end;
      end;
    end;

    -- arrivals
    if a0 != 0 then
      -- the first of the pair may have been dropped in this cycle
      m := (a0 = 2) ? FIRST : ((a0 = 3 & n.marks = 1) ? SECOND : PLAIN);
      n.arrivals[0].e[n.arrivals[0].n] := m;
      n.arrivals[0].age[n.arrivals[0].n] := s.next_age[0];
      if ALLOW_HDR_EPOCH = 1 then
        n.arrivals[0].epoch[n.arrivals[0].n] := e0;
      end;
      n.arrivals[0].dest[n.arrivals[0].n] := (a0 = 4) ? 1 : 0;
      n.arrivals[0].n := n.arrivals[0].n + 1;
      if m = FIRST then
        n.marks := 1;
        n.first_at := IN_ROUTER;
      elsif m = SECOND then
        n.marks := 2;
      end;
    end;
    if a1 != 0 then
      n.arrivals[1].e[n.arrivals[1].n] := PLAIN;
      n.arrivals[1].age[n.arrivals[1].n] := s.next_age[1];
      if ALLOW_HDR_EPOCH = 1 then
        n.arrivals[1].epoch[n.arrivals[1].n] := e1;
      end;
      n.arrivals[1].dest[n.arrivals[1].n] := a1 - 1;
      n.arrivals[1].n := n.arrivals[1].n + 1;
    end;
    if LIST_DESIGN = 1 then
      for i : in_t do
        if (i = 0 & a0 != 0) | (i = 1 & a1 != 0) then
          n.next_age[i] := (s.next_age[i] + 1) % AGE_MOD;
        end;
      end;
    end;

    -- next router output, then its departure notices update the snapshots
    if pr != 0 then
      v := pr - 1;
      r := s.rpool[v].e[0];
      rpool_pop(n.rpool[v]);
      pair_leaves_next(n, r.mark);
      if SNAPSHOT = 1 then
        for w : vc_t do
          for j : 0 .. R_LIST - 1 do
            if j < n.rlist[w].n then
              if n.rlist[w].e[j].fence then
                if n.rlist[w].e[j].fence_vc = v & n.rlist[w].e[j].snap > 0 then
                  n.rlist[w].e[j].snap := n.rlist[w].e[j].snap - 1;
                end;
              end;
            end;
          end;
        end;
      end;
    end;

    -- next router read scheduler, one credit back per packet read
    for w : vc_t do
      n.credit_wire[w] := 0;
      if s.rlist[w].n > 0 then
        r := s.rlist[w].e[0];
        if r_fence_open(r) & s.rpool[w].n < R_POOL then
          rlist_pop(n.rlist[w]);
          n.rpool[w].e[n.rpool[w].n] := r;
          n.rpool[w].n := n.rpool[w].n + 1;
          if s.link[PORT_X] then
            n.credit_wire[w] := 1;
          end;
        end;
      end;
    end;

    -- link into the next router
    if s.wire.valid then
      r := s.wire.pkt;
      if !s.link[PORT_X] then
        pair_dropped(n, r.mark);
      else
        v := s.wire.vc;
        assert n.rlist[v].n < R_LIST "credit overflow at the next router";
        if r.fence & SNAPSHOT = 1 then
          r.snap := n_present(n, r.fence_vc);
        end;
        n.rlist[v].e[n.rlist[v].n] := r;
        n.rlist[v].n := n.rlist[v].n + 1;
      end;
    end;

    -- credits and the VC-empty vector arrive in one slot
    for w : vc_t do
      drained[w] := false;
      if s.link[PORT_X] then
        n.credit[w] := n.credit[w] + s.credit_wire[w];
        drained[w] := n.credit[w] = R_LIST & s.empty_wire[w];
      end;
    end;
    for w : vc_t do
      n.empty_wire[w] := n_present(n, w) = 0;
    end;

    -- remap completion
    if REMAP_MODE = 0 & s.remap = REMAP_QUIESCE & drained[s.map_vc] then
      n.map_vc := 1 - s.map_vc;
      n.remap := REMAP_IDLE;
    end;
    if REMAP_MODE = 1 & FENCE_MARK = 1 & n.fence_pending then
      if drained[n.fence_vc] then
        n.fence_pending := false;
        undefine n.fence_vc;
      end;
    end;

    -- reconfiguration events
    switch ev
    case EV_ENABLE_X, EV_ENABLE_Y:
      o := (ev = EV_ENABLE_X) ? PORT_X : PORT_Y;
      n.enabled[o] := !s.enabled[o];
      version_step(n);
    case EV_LINK_X, EV_LINK_Y:
      o := (ev = EV_LINK_X) ? PORT_X : PORT_Y;
      n.link[o] := !s.link[o];
      version_step(n);
      if o = PORT_X then
        if s.link[PORT_X] then
          for w : vc_t do
            n.credit[w] := 0;
            n.credit_wire[w] := 0;
          end;
          if n.wire.valid then
            pair_dropped(n, n.wire.pkt.mark);
            n.wire.valid := false;
            undefine n.wire.vc;
            undefine n.wire.pkt;
          end;
        else
          -- advertisement: space held in the list counts as used
          for w : vc_t do
            n.credit[w] := R_LIST - n.rlist[w].n;
            n.credit_wire[w] := 0;
          end;
        end;
      end;
    case EV_EPOCH:
      n.epoch := 1 - s.epoch;
      version_step(n);
    case EV_OPEN, EV_CLOSE, EV_CLOSE_NEW:
      n.standby_open := ev = EV_OPEN;
      if ev = EV_CLOSE_NEW then
        n.entry[1 - s.epoch][wd] := 1 - s.entry[1 - s.epoch][wd];
      end;
      n.changes_left := s.changes_left - 1;
      if SEGMENT_RULE >= 2 then
        for i : in_t do
          n.bank_moved[i] := true;
        end;
      end;
    case EV_REMAP:
      n.remaps_left := s.remaps_left - 1;
      if REMAP_MODE = 0 then
        n.remap := REMAP_QUIESCE;
      else
        n.fence_vc := n.map_vc;
        n.fence_pending := true;
        n.map_vc := 1 - n.map_vc;
      end;
    case EV_ABORT:
      n.remap := REMAP_IDLE;
    end;

    for i : in_t do
      if n.inflight[i] = 0 then
        undefine n.launched[i];
      end;
    end;

    -- Tags are compared only for equality, so each input's live tags and its extra
    -- steps move down together. That keeps the steps bounded under free epochs.
    for i : in_t do
      low := n.extra[i];
      if n.inflight[i] > 0 & n.launched[i] < low then
        low := n.launched[i];
      end;
      for l : list_t do
        for k : 0 .. BUF - 1 do
          if k < n.lists[i][l].n then
            if n.lists[i][l].e[k].tag < low then
              low := n.lists[i][l].e[k].tag;
            end;
          end;
        end;
      end;
      if low > 0 then
        n.extra[i] := n.extra[i] - low;
        if n.inflight[i] > 0 then
          n.launched[i] := n.launched[i] - low;
        end;
        for l : list_t do
          for k : 0 .. BUF - 1 do
            if k < n.lists[i][l].n then
              n.lists[i][l].e[k].tag := n.lists[i][l].e[k].tag - low;
            end;
          end;
        end;
      end;
      if n.inflight[i] = 0 & list_total_of(n, i) = 0 then
        undefine n.last_bank[i];
        n.bank_moved[i] := false;
      end;
    end;

    s := n;
  end;

function drained_all() : boolean;
begin
  for i : in_t do
    if s.arrivals[i].n != 0 | list_total(i) != 0 then
      return false;
    end;
    for o : port_t do
      if s.sw[i][o].n != 0 then
        return false;
      end;
    end;
  end;
  for w : vc_t do
    if s.rlist[w].n != 0 | s.rpool[w].n != 0 then
      return false;
    end;
  end;
  return !s.wire.valid;
end;

-- Environment choices of one cycle: arrivals, one event, output picks. Without bank
-- commands every decision for destination 1 is bank-free, and under SEGMENT_RULE 3 its
-- epoch then changes nothing, so we keep it at 0 to save states.
function choices_ok(a0 : arrive0_t; e0 : bank_t; a1 : arrive1_t; e1 : bank_t;
                    px : pick_t; py : pick_t; pr : 0 .. 2) : boolean;
begin
  return (px = 0 | s.sw[px - 1][PORT_X].n > 0)
         & (py = 0 | s.sw[py - 1][PORT_Y].n > 0)
         & (pr = 0 | s.rpool[pr - 1].n > 0)
         & (a0 = 0 | s.arrivals[0].n + s.lists[0][0].n + s.lists[0][1].n < BUF)
         & (a0 != 2 | s.marks = 0)
         & (a0 != 3 | s.marks = 1)
         & (a0 != 4 | e0 = 0 | ALLOW_BANK_CMD = 1 | SEGMENT_RULE != 3)
         & (a1 = 0 | s.arrivals[1].n + s.lists[1][0].n + s.lists[1][1].n < BUF)
         & (a0 != 0 | e0 = 0)
         & (a1 != 0 | e1 = 0);
end;

ruleset a0 : arrive0_t; e0 : 0 .. ALLOW_HDR_EPOCH; a1 : 0 .. IN1_TRAFFIC * DESTS;
        e1 : 0 .. ALLOW_HDR_EPOCH * IN1_TRAFFIC; px : pick_t; py : pick_t; pr : 0 .. 2 do
  rule "clock"
    !s.drain & choices_ok(a0, e0, a1, e1, px, py, pr)
  ==>
  begin
    clock(a0, e0, a1, e1, EV_NONE, 0, px, py, pr);
  end;

  ruleset o : port_t do
    rule "clock with a port enable change"
      !s.drain & ALLOW_ENABLE = 1 & s.changes_left > 0 & choices_ok(a0, e0, a1, e1, px, py, pr)
    ==>
    begin
      clock(a0, e0, a1, e1, (o = PORT_X) ? EV_ENABLE_X : EV_ENABLE_Y, 0, px, py, pr);
    end;

    rule "clock with a link change"
      !s.drain & ALLOW_LINK = 1 & s.changes_left > 0 & choices_ok(a0, e0, a1, e1, px, py, pr)
    ==>
    begin
      clock(a0, e0, a1, e1, (o = PORT_X) ? EV_LINK_X : EV_LINK_Y, 0, px, py, pr);
    end;
  end;

  rule "clock with an epoch commit"
    !s.drain & ALLOW_EPOCH = 1 & s.changes_left > 0 & !s.standby_open
    & choices_ok(a0, e0, a1, e1, px, py, pr)
  ==>
  begin
    clock(a0, e0, a1, e1, EV_EPOCH, 0, px, py, pr);
  end;

  rule "clock with a bank open"
    !s.drain & ALLOW_BANK_CMD = 1 & s.changes_left > 0 & !s.standby_open
    & choices_ok(a0, e0, a1, e1, px, py, pr)
  ==>
  begin
    clock(a0, e0, a1, e1, EV_OPEN, 0, px, py, pr);
  end;

  -- a close that rewrites the entry of destination rewrite - 1
  ruleset rewrite : 0 .. DESTS do
    rule "clock with a bank close"
      !s.drain & s.changes_left > 0 & s.standby_open & choices_ok(a0, e0, a1, e1, px, py, pr)
    ==>
    begin
      clock(a0, e0, a1, e1, (rewrite = 0) ? EV_CLOSE : EV_CLOSE_NEW,
            (rewrite = 0) ? 0 : rewrite - 1, px, py, pr);
    end;
  end;

  rule "clock with a remap request"
    !s.drain & s.remaps_left > 0 & s.remap = REMAP_IDLE & choices_ok(a0, e0, a1, e1, px, py, pr)
  ==>
  begin
    clock(a0, e0, a1, e1, EV_REMAP, 0, px, py, pr);
  end;

  rule "clock with a remap abort"
    !s.drain & REMAP_MODE = 0 & s.remap = REMAP_QUIESCE & choices_ok(a0, e0, a1, e1, px, py, pr)
  ==>
  begin
    clock(a0, e0, a1, e1, EV_ABORT, 0, px, py, pr);
  end;
end;

-- progress: once traffic and events stop, the routers must empty within the limit
rule "stop traffic and events"
  !s.drain
==>
begin
  s.drain := true;
  s.drain_cycles := 0;
end;

rule "clock while draining"
  s.drain & !drained_all()
==>
var px : pick_t;
var py : pick_t;
var pr : 0 .. 2;
begin
  assert s.drain_cycles < DRAIN_LIMIT "the routers do not drain";
  px := (s.sw[0][PORT_X].n > 0) ? 1 : ((IN1_TRAFFIC = 1 & s.sw[1][PORT_X].n > 0) ? 2 : 0);
  py := (s.sw[0][PORT_Y].n > 0) ? 1 : ((IN1_TRAFFIC = 1 & s.sw[1][PORT_Y].n > 0) ? 2 : 0);
  pr := (s.rpool[0].n > 0) ? 1 : ((s.rpool[1].n > 0) ? 2 : 0);
  clock(0, 0, 0, 0, EV_NONE, 0, px, py, pr);
  s.drain_cycles := s.drain_cycles + 1;
end;

startstate
begin
  for i : in_t do
    s.arrivals[i].n := 0;
    undefine s.arrivals[i].e;
    undefine s.arrivals[i].age;
    undefine s.arrivals[i].epoch;
    undefine s.arrivals[i].dest;
    for l : list_t do
      s.lists[i][l].n := 0;
      undefine s.lists[i][l].e;
    end;
    s.inflight[i] := 0;
    undefine s.launched[i];
    s.notice[i] := 0;
    s.next_age[i] := 0;
    s.extra[i] := 0;
    undefine s.last_bank[i];
    s.bank_moved[i] := false;
    for o : port_t do
      s.sw[i][o].n := 0;
      undefine s.sw[i][o].e;
    end;
  end;
  for o : port_t do
    s.enabled[o] := true;
    s.link[o] := true;
  end;
  s.epoch := 0;
  s.standby_open := false;
  s.entry[0][0] := PORT_X;
  s.entry[1][0] := PORT_Y;
  if DESTS = 2 then
    s.entry[0][DESTS - 1] := PORT_Y;
    s.entry[1][DESTS - 1] := PORT_Y;
  end;
  s.version := 0;
  s.changes_left := CHANGES;
  s.map_vc := 0;
  s.remap := REMAP_IDLE;
  s.remaps_left := REMAPS;
  s.fence_pending := false;
  undefine s.fence_vc;
  for w : vc_t do
    s.credit[w] := R_LIST;
    s.credit_wire[w] := 0;
    s.empty_wire[w] := true;
    s.rlist[w].n := 0;
    undefine s.rlist[w].e;
    s.rpool[w].n := 0;
    undefine s.rpool[w].e;
  end;
  s.wire.valid := false;
  undefine s.wire.vc;
  undefine s.wire.pkt;
  s.marks := 0;
  undefine s.first_at;
  s.second_gone := false;
  s.drain := false;
  s.drain_cycles := 0;
end;

