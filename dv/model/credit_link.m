-- Link credit protocol between one output port and the next router's input port

const
  VC_COUNT : 1;
  MAX_PKT : 2;
  RSV_FLITS : 2;
  SHARED_FLITS : 2;
  SEQ_MOD : 4;
  WIRE_DEPTH : 4;
  CREDIT_DEPTH : 4;
  PKT_DEPTH : 4;
  SWITCH_DEPTH : 2;

  TOTAL_FLITS : VC_COUNT * RSV_FLITS + SHARED_FLITS;

type
  vc_t : 0 .. VC_COUNT - 1;
  pool_t : enum { RESERVED, SHARED };
  len_t : 1 .. MAX_PKT;
  idx_t : 0 .. MAX_PKT - 1;
  fill_t : 0 .. MAX_PKT;
  seq_t : 0 .. SEQ_MOD - 1;
  count_t : 0 .. TOTAL_FLITS;
  rsv_t : 0 .. RSV_FLITS;
  shared_t : 0 .. SHARED_FLITS;
  empty_t : array [vc_t] of boolean;

  flit_t : record
    vc : vc_t;
    pool : pool_t;
    head : boolean;
    tail : boolean;
    len : len_t;
    idx : idx_t;
    seq : seq_t;
  end;

  credit_t : record
    vc : vc_t;
    pool : pool_t;
    count : count_t;
    empty : empty_t;
  end;

  -- packet being sent on one VC
  tx_packet_t : record
    pool : pool_t;
    len : len_t;
    idx : idx_t;
    seq : seq_t;
  end;

  -- packet held in the input buffer
  rx_packet_t : record
    pool : pool_t;
    len : len_t;
    written : fill_t;
    read : fill_t;
    cut : boolean;
  end;

var
  -- physical link and the two ends' view of it
  wire_up : boolean;
  snd_up : boolean;
  rcv_up : boolean;

  -- flit channel, oldest first
  wire_count : 0 .. WIRE_DEPTH;
  wire : array [0 .. WIRE_DEPTH - 1] of flit_t;

  -- credit channel, oldest first
  credit_count : 0 .. CREDIT_DEPTH;
  credits : array [0 .. CREDIT_DEPTH - 1] of credit_t;

  -- sender (output port)
  snd_rsv : array [vc_t] of rsv_t;
  snd_shared : shared_t;
  snd_busy : array [vc_t] of boolean;
  snd_packet : array [vc_t] of tx_packet_t;
  snd_seq : array [vc_t] of seq_t;
  snd_drained : array [vc_t] of boolean;

  -- receiver (input port)
  rcv_alloc_rsv : array [vc_t] of rsv_t;
  rcv_alloc_shared : shared_t;
  rcv_count : array [vc_t] of 0 .. PKT_DEPTH;
  rcv_packets : array [vc_t] of array [0 .. PKT_DEPTH - 1] of rx_packet_t;
  rcv_switch : array [vc_t] of 0 .. SWITCH_DEPTH;
  rcv_pending_rsv : array [vc_t] of rsv_t;
  rcv_pending_shared : shared_t;
  rcv_in_sync : array [vc_t] of boolean;
  rcv_expect_seq : array [vc_t] of seq_t;
  rcv_sent_empty : empty_t;

-- helpers

function rx_open(v : vc_t) : boolean;
begin
  if rcv_count[v] = 0 then
    return false;
  end;
  return rcv_packets[v][rcv_count[v] - 1].written < rcv_packets[v][rcv_count[v] - 1].len
         & !rcv_packets[v][rcv_count[v] - 1].cut;
end;

function rx_empty(v : vc_t) : boolean;
begin
  return rcv_count[v] = 0 & rcv_switch[v] = 0;
end;

function empty_vector() : empty_t;
var e : empty_t;
begin
  for v : vc_t do
    e[v] := rx_empty(v);
  end;
  return e;
end;

procedure flush_wire();
begin
  for i : 0 .. WIRE_DEPTH - 1 do
    undefine wire[i];
  end;
  wire_count := 0;
end;

procedure flush_credits();
begin
  for i : 0 .. CREDIT_DEPTH - 1 do
    undefine credits[i];
  end;
  credit_count := 0;
end;

-- a message sent while the physical link is down is lost
procedure send_credit(v : vc_t; p : pool_t; n : count_t);
begin
  if wire_up then
    assert credit_count < CREDIT_DEPTH "model credit channel depth";
    credits[credit_count].vc := v;
    credits[credit_count].pool := p;
    credits[credit_count].count := n;
    credits[credit_count].empty := empty_vector();
    credit_count := credit_count + 1;
  end;
  rcv_sent_empty := empty_vector();
end;

procedure send_flit(v : vc_t; head : boolean);
var f : flit_t;
begin
  f.vc := v;
  f.pool := snd_packet[v].pool;
  f.head := head;
  f.tail := snd_packet[v].idx = snd_packet[v].len - 1;
  f.idx := snd_packet[v].idx;
  f.seq := snd_packet[v].seq;
  if head then
    f.len := snd_packet[v].len;
  else
    undefine f.len;
  end;
  if wire_up then
    assert wire_count < WIRE_DEPTH "model wire depth";
    wire[wire_count] := f;
    wire_count := wire_count + 1;
  end;
  if f.tail then
    snd_busy[v] := false;
    undefine snd_packet[v];
  else
    snd_packet[v].idx := snd_packet[v].idx + 1;
  end;
end;

-- sender

ruleset v : vc_t; n : len_t do
  rule "sender starts a packet"
    snd_up & !snd_busy[v] & (snd_rsv[v] >= n | snd_shared >= n)
  ==>
  begin
    if snd_rsv[v] >= n then
      snd_packet[v].pool := RESERVED;
      snd_rsv[v] := snd_rsv[v] - n;
    else
      snd_packet[v].pool := SHARED;
      snd_shared := snd_shared - n;
    end;
    snd_packet[v].len := n;
    snd_packet[v].idx := 0;
    snd_packet[v].seq := snd_seq[v];
    snd_seq[v] := (snd_seq[v] + 1) % SEQ_MOD;
    snd_busy[v] := true;
    snd_drained[v] := false;
    send_flit(v, true);
  end;
end;

ruleset v : vc_t do
  rule "sender sends a body flit"
    snd_up & snd_busy[v]
  ==>
  begin
    send_flit(v, false);
  end;
end;

rule "sender takes a credit message"
  credit_count > 0 & (snd_up | !wire_up)
==>
var m : credit_t;
begin
  m := credits[0];
  for i : 0 .. CREDIT_DEPTH - 2 do
    credits[i] := credits[i + 1];
  end;
  undefine credits[CREDIT_DEPTH - 1];
  credit_count := credit_count - 1;

  -- a down sender ignores every credit message
  if snd_up then
    if m.pool = RESERVED then
      assert snd_rsv[m.vc] + m.count <= RSV_FLITS "reserved credit counter overflow";
      snd_rsv[m.vc] := snd_rsv[m.vc] + m.count;
    else
      assert snd_shared + m.count <= SHARED_FLITS "shared credit counter overflow";
      snd_shared := snd_shared + m.count;
    end;

    -- shared credits belong to the port, so a VC is drained only with all of them home
    for v : vc_t do
      if !snd_busy[v] & snd_rsv[v] = RSV_FLITS & snd_shared = SHARED_FLITS
         & m.empty[v] then
        snd_drained[v] := true;
      end;
    end;
  end;
end;

-- receiver

rule "receiver takes a flit"
  wire_count > 0 & rcv_up
==>
var f : flit_t;
var v : vc_t;
var last : 0 .. PKT_DEPTH - 1;
begin
  f := wire[0];
  for i : 0 .. WIRE_DEPTH - 2 do
    wire[i] := wire[i + 1];
  end;
  undefine wire[WIRE_DEPTH - 1];
  wire_count := wire_count - 1;
  v := f.vc;

  if f.head then
    assert !rx_open(v) "header on a VC whose packet is still open";
    assert f.idx = 0 "header flit with a nonzero index";
    if f.pool = RESERVED then
      assert rcv_alloc_rsv[v] + f.len <= RSV_FLITS "reserved pool overflow at the header";
      rcv_alloc_rsv[v] := rcv_alloc_rsv[v] + f.len;
    else
      assert rcv_alloc_shared + f.len <= SHARED_FLITS "shared pool overflow at the header";
      rcv_alloc_shared := rcv_alloc_shared + f.len;
    end;
    assert rcv_count[v] < PKT_DEPTH "model packet list depth";
    if rcv_in_sync[v] then
      assert f.seq = rcv_expect_seq[v] "packet lost or duplicated while the link stayed up";
    end;
    rcv_in_sync[v] := true;
    rcv_expect_seq[v] := (f.seq + 1) % SEQ_MOD;
    rcv_packets[v][rcv_count[v]].pool := f.pool;
    rcv_packets[v][rcv_count[v]].len := f.len;
    rcv_packets[v][rcv_count[v]].written := 1;
    rcv_packets[v][rcv_count[v]].read := 0;
    rcv_packets[v][rcv_count[v]].cut := false;
    rcv_count[v] := rcv_count[v] + 1;
  else
    assert rx_open(v) "body flit on a VC with no open packet";
    last := rcv_count[v] - 1;
    assert f.idx = rcv_packets[v][last].written "flit lost or duplicated inside a packet";
    assert f.pool = rcv_packets[v][last].pool "pool bit changed inside a packet";
    assert f.seq = (rcv_expect_seq[v] + SEQ_MOD - 1) % SEQ_MOD "body flit of another packet";
    rcv_packets[v][last].written := rcv_packets[v][last].written + 1;
  end;

  last := rcv_count[v] - 1;
  assert f.tail = (rcv_packets[v][last].written = rcv_packets[v][last].len) "tail bit disagrees with the header length";
end;

-- one flit slot is read, a filler when the packet was cut short
ruleset v : vc_t do
  rule "receiver reads a flit"
    rcv_count[v] > 0 & rcv_switch[v] < SWITCH_DEPTH
    & (rcv_packets[v][0].read < rcv_packets[v][0].written
       | (rcv_packets[v][0].cut & rcv_packets[v][0].read < rcv_packets[v][0].len))
  ==>
  var p : pool_t;
  begin
    p := rcv_packets[v][0].pool;
    rcv_packets[v][0].read := rcv_packets[v][0].read + 1;
    if p = RESERVED then
      rcv_alloc_rsv[v] := rcv_alloc_rsv[v] - 1;
      if rcv_up then
        rcv_pending_rsv[v] := rcv_pending_rsv[v] + 1;
      end;
    else
      rcv_alloc_shared := rcv_alloc_shared - 1;
      if rcv_up then
        rcv_pending_shared := rcv_pending_shared + 1;
      end;
    end;

    if rcv_packets[v][0].read = rcv_packets[v][0].len then
      for i : 0 .. PKT_DEPTH - 2 do
        rcv_packets[v][i] := rcv_packets[v][i + 1];
      end;
      undefine rcv_packets[v][PKT_DEPTH - 1];
      rcv_count[v] := rcv_count[v] - 1;
      rcv_switch[v] := rcv_switch[v] + 1;
    end;
  end;

  -- departure notice from the output, which frees the VC-empty bit
  rule "packet leaves the receiving router"
    rcv_switch[v] > 0
  ==>
  begin
    rcv_switch[v] := rcv_switch[v] - 1;
  end;

  rule "receiver returns reserved credits"
    rcv_up & rcv_pending_rsv[v] > 0 & credit_count < CREDIT_DEPTH
  ==>
  begin
    send_credit(v, RESERVED, rcv_pending_rsv[v]);
    rcv_pending_rsv[v] := 0;
  end;

end;

-- the VC field of a shared message carries no meaning
rule "receiver returns shared credits"
  rcv_up & rcv_pending_shared > 0 & credit_count < CREDIT_DEPTH
==>
begin
  send_credit(0, SHARED, rcv_pending_shared);
  rcv_pending_shared := 0;
end;

rule "receiver sends a changed VC-empty vector"
  rcv_up & credit_count < CREDIT_DEPTH & rcv_sent_empty != empty_vector()
==>
begin
  send_credit(0, SHARED, 0);
end;

-- link events

rule "link fails"
  wire_up
==>
begin
  wire_up := false;
end;

rule "sender sees link down"
  !wire_up & snd_up
==>
begin
  snd_up := false;
  for v : vc_t do
    snd_rsv[v] := 0;
    snd_busy[v] := false;
    undefine snd_packet[v];
    snd_drained[v] := false;
  end;
  snd_shared := 0;
end;

-- flits still in the link layer are lost, the open packet is finished with fillers
rule "receiver sees link down"
  !wire_up & rcv_up
==>
begin
  rcv_up := false;
  flush_wire();
  for v : vc_t do
    if rx_open(v) then
      rcv_packets[v][rcv_count[v] - 1].cut := true;
    end;
    rcv_pending_rsv[v] := 0;
    rcv_in_sync[v] := false;
    undefine rcv_expect_seq[v];
  end;
  rcv_pending_shared := 0;
  undefine rcv_sent_empty;
end;

-- the link trains only after both ends have seen it down
rule "link trains"
  !wire_up & !snd_up & !rcv_up
==>
begin
  wire_up := true;
  flush_wire();
  flush_credits();
end;

rule "sender sees link up"
  wire_up & !snd_up
==>
begin
  snd_up := true;
end;

-- space allocated to a packet and not yet written counts as used
rule "receiver sees link up"
  wire_up & !rcv_up
==>
begin
  rcv_up := true;
  for v : vc_t do
    send_credit(v, RESERVED, RSV_FLITS - rcv_alloc_rsv[v]);
  end;
  send_credit(0, SHARED, SHARED_FLITS - rcv_alloc_shared);
end;

startstate
begin
  wire_up := true;
  snd_up := true;
  rcv_up := true;
  flush_wire();
  flush_credits();
  for v : vc_t do
    snd_rsv[v] := RSV_FLITS;
    snd_busy[v] := false;
    undefine snd_packet[v];
    snd_seq[v] := 0;
    snd_drained[v] := true;
    rcv_alloc_rsv[v] := 0;
    rcv_count[v] := 0;
    for i : 0 .. PKT_DEPTH - 1 do
      undefine rcv_packets[v][i];
    end;
    rcv_switch[v] := 0;
    rcv_pending_rsv[v] := 0;
    rcv_in_sync[v] := true;
    rcv_expect_seq[v] := 0;
  end;
  snd_shared := SHARED_FLITS;
  rcv_alloc_shared := 0;
  rcv_pending_shared := 0;
  rcv_sent_empty := empty_vector();
end;

-- properties

function header_flits_in_flight(v : vc_t; p : pool_t) : count_t;
var n : count_t;
begin
  n := 0;
  for i : 0 .. WIRE_DEPTH - 1 do
    if i < wire_count then
      if wire[i].head & wire[i].vc = v & wire[i].pool = p then
        n := n + wire[i].len;
      end;
    end;
  end;
  return n;
end;

function credits_in_flight(v : vc_t; p : pool_t) : count_t;
var n : count_t;
begin
  n := 0;
  for i : 0 .. CREDIT_DEPTH - 1 do
    if i < credit_count then
      if credits[i].pool = p & (p = SHARED | credits[i].vc = v) then
        n := n + credits[i].count;
      end;
    end;
  end;
  return n;
end;

function shared_headers_in_flight() : count_t;
var n : count_t;
begin
  n := 0;
  for v : vc_t do
    n := n + header_flits_in_flight(v, SHARED);
  end;
  return n;
end;

-- a packet counts in flight by its whole length until its header is allocated
invariant "reserved credit conservation"
  (wire_up & snd_up & rcv_up) ->
  forall v : vc_t do
    snd_rsv[v] + rcv_alloc_rsv[v] + header_flits_in_flight(v, RESERVED)
    + credits_in_flight(v, RESERVED) + rcv_pending_rsv[v] = RSV_FLITS
  end;

invariant "shared credit conservation"
  (wire_up & snd_up & rcv_up) ->
  snd_shared + rcv_alloc_shared + shared_headers_in_flight()
  + credits_in_flight(0, SHARED) + rcv_pending_shared = SHARED_FLITS;

invariant "drained VC holds nothing downstream"
  forall v : vc_t do
    snd_drained[v] -> (rcv_count[v] = 0 & rcv_switch[v] = 0 & forall i : 0 .. WIRE_DEPTH - 1 do
                          i < wire_count -> wire[i].vc != v end)
  end;

liveness "link can return to idle with every credit home"
  wire_up & snd_up & rcv_up & wire_count = 0 & credit_count = 0
  & snd_shared = SHARED_FLITS
  & forall v : vc_t do
      !snd_busy[v] & snd_rsv[v] = RSV_FLITS & rx_empty(v)
    end;
