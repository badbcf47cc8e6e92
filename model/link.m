-- Go-back-N link with resend rounds and failover

-- Sizes
const
  NumPackets: 3;       -- packets to the one destination, all in the table at once
  SeqSpace: 8;
  HalfWindow: 4;
  FirstSeq: 6;         -- so that the sequence numbers 6, 7, 0 cross the wrap
  DataCap: 2;          -- packets a port holds in flight
  AckCap: 2;           -- acknowledgments a port holds in flight
  SameLimit: 1;        -- resend rounds on the bound port
  OtherLimit: 1;       -- resend rounds on the other port
  MaxLosses: 3;        -- one more than the limits allow for
  RoundResend: true;   -- the oldest packet's timer resends every unacknowledged packet
  TimerRestart: true;  -- a resend restarts the packet's timer
  YoungerWaits: false; -- a younger packet joins a round only once its own timer ran out

type
  Index: 0..NumPackets-1;
  IndexCount: 0..NumPackets;
  Port: 0..1;
  Seq: 0..SeqSpace-1;
  Tries: 0..2;
  LossCount: 0..MaxLosses;
  DataIndex: 0..DataCap-1;
  DataCount: 0..DataCap;
  AckIndex: 0..AckCap-1;
  AckCount: 0..AckCap;

  Outcome: enum { UNSENT, PENDING, ACKED, FAILED };
  Phase: enum { SAME_PORT, OTHER_PORT };

  -- The tag is the table entry, one per packet. Fresh is a ghost: the copy of the
  -- entry's last send, or the ACK for it, that has not yet arrived.
  Packet: record
    seq: Seq;
    tag: Index;
    fresh: boolean;
  end;

  Ack: record
    seq: Seq;
    tag: Index;
    fresh: boolean;
  end;

  -- Expired belongs to younger packets that wait for a round; phase, tries, pending and
  -- sent_port belong to the per-entry timers only
  Entry: record
    outcome: Outcome;
    timing: boolean;
    expired: boolean;
    pending: boolean;
    phase: Phase;
    tries: Tries;
    sent_port: Port;
  end;

  Dest: record
    port: Port;
    phase: Phase;
    tries: Tries;
    down: boolean;
  end;

  DataChan: record
    count: DataCount;
    items: array [DataIndex] of Packet;
  end;

  AckChan: record
    count: AckCount;
    items: array [AckIndex] of Ack;
  end;

var
  dest: Dest;
  entries: array [Index] of Entry;
  next_tx: IndexCount;                  -- next entry of the round to go out
  timer_order: array [Index] of Index;  -- per-entry timers, earliest last send first
  timer_count: IndexCount;

  expected: Seq;
  delivered: array [Index] of boolean;
  delivered_count: IndexCount;

  data_chan: array [Port] of DataChan;
  ack_chan: array [Port] of AckChan;
  dead: array [Port] of boolean;        -- the port loses everything from now on
  losses: LossCount;

-- Helpers
function seq_of(i: Index): Seq;
begin
  return (FirstSeq + i) % SeqSpace;
end;

function behind(exp: Seq; seq: Seq): boolean;
begin
  return ((exp + SeqSpace - seq) % SeqSpace) >= 1 &
         ((exp + SeqSpace - seq) % SeqSpace) <= HalfWindow;
end;

-- Oldest unacknowledged entry, NumPackets when there is none
function oldest(): IndexCount;
var o: IndexCount;
begin
  o := NumPackets;
  for i: Index do
    if o = NumPackets & entries[i].outcome = PENDING then o := i; endif;
  endfor;
  return o;
end;

function first_unsent(): IndexCount;
var u: IndexCount;
begin
  u := NumPackets;
  for i: Index do
    if u = NumPackets & entries[i].outcome = UNSENT then u := i; endif;
  endfor;
  return u;
end;

-- The entry's last send, or its ACK, is still on the way
function in_flight(e: Index): boolean;
begin
  return (exists p: Port do exists k: DataIndex do
            k < data_chan[p].count & data_chan[p].items[k].tag = e & data_chan[p].items[k].fresh
          endexists endexists) |
         (exists p: Port do exists k: AckIndex do
            k < ack_chan[p].count & ack_chan[p].items[k].tag = e & ack_chan[p].items[k].fresh
          endexists endexists);
end;

procedure make_stale(e: Index);
begin
  for p: Port do
    for k: DataIndex do
      if k < data_chan[p].count & data_chan[p].items[k].tag = e then
        data_chan[p].items[k].fresh := false;
      endif;
    endfor;
    for k: AckIndex do
      if k < ack_chan[p].count & ack_chan[p].items[k].tag = e then
        ack_chan[p].items[k].fresh := false;
      endif;
    endfor;
  endfor;
end;

procedure remove_timer(e: Index);
var found: boolean;
begin
  found := false;
  for k: Index do
    if k < timer_count & timer_order[k] = e then found := true; endif;
    if found & k + 1 < timer_count then timer_order[k] := timer_order[k + 1]; endif;
  endfor;
  if found then
    timer_count := timer_count - 1;
    undefine timer_order[timer_count];
  endif;
end;

procedure clear_entry_fields(e: Index);
begin
  entries[e].timing := false;
  entries[e].expired := false;
  entries[e].pending := false;
  undefine entries[e].phase;
  undefine entries[e].tries;
  undefine entries[e].sent_port;
end;

-- Send one entry on the bound port; the caller checks for room
procedure transmit(e: Index);
var pkt: Packet;
var first: boolean;
begin
  first := entries[e].outcome = UNSENT;
  if first then
    entries[e].outcome := PENDING;
    if !RoundResend then
      entries[e].phase := SAME_PORT;
      entries[e].tries := 0;
    endif;
  endif;
  make_stale(e);
  pkt.seq := seq_of(e);
  pkt.tag := e;
  pkt.fresh := true;
  if !dead[dest.port] then
    data_chan[dest.port].items[data_chan[dest.port].count] := pkt;
    data_chan[dest.port].count := data_chan[dest.port].count + 1;
  endif;
  if first | TimerRestart then
    entries[e].timing := true;
  endif;
  entries[e].expired := false;
  if !RoundResend then
    entries[e].pending := false;
    entries[e].sent_port := dest.port;
    remove_timer(e);
    if entries[e].timing then
      timer_order[timer_count] := e;
      timer_count := timer_count + 1;
    endif;
  endif;
end;

procedure go_down();
begin
  dest.down := true;
  for i: Index do
    if entries[i].outcome != ACKED then
      entries[i].outcome := FAILED;
      clear_entry_fields(i);
    endif;
  endfor;
  undefine next_tx;
  undefine timer_order;
  timer_count := 0;
  undefine dest.phase;
  undefine dest.tries;
end;

-- Round decision on the oldest entry's timeout
procedure round_timeout(o: Index);
begin
  entries[o].timing := false;
  if dest.phase = SAME_PORT & dest.tries < SameLimit then
    dest.tries := dest.tries + 1;
    next_tx := o;
  elsif dest.phase = SAME_PORT then
    dest.port := 1 - dest.port;
    dest.phase := OTHER_PORT;
    dest.tries := 1;
    next_tx := o;
  elsif dest.tries < OtherLimit then
    dest.tries := dest.tries + 1;
    next_tx := o;
  else
    go_down();
  endif;
end;

-- Per-entry decision, as the earlier transmitter made it
procedure entry_timeout(e: Index);
begin
  entries[e].timing := false;
  remove_timer(e);
  if entries[e].sent_port != dest.port then
    -- Rebound under this entry by another entry's failover
    if entries[e].phase = OTHER_PORT & entries[e].tries >= OtherLimit then
      go_down();
    elsif entries[e].phase = OTHER_PORT then
      entries[e].tries := entries[e].tries + 1;
      entries[e].pending := true;
    else
      entries[e].phase := OTHER_PORT;
      entries[e].tries := 1;
      entries[e].pending := true;
    endif;
  elsif entries[e].phase = SAME_PORT & entries[e].tries < SameLimit then
    entries[e].tries := entries[e].tries + 1;
    entries[e].pending := true;
  elsif entries[e].phase = SAME_PORT then
    dest.port := 1 - dest.port;
    entries[e].phase := OTHER_PORT;
    entries[e].tries := 1;
    entries[e].pending := true;
  elsif entries[e].tries < OtherLimit then
    entries[e].tries := entries[e].tries + 1;
    entries[e].pending := true;
  else
    go_down();
  endif;
end;

procedure remove_data(p: Port; i: DataIndex);
begin
  for j: DataIndex do
    if j >= i & j + 1 < data_chan[p].count then
      data_chan[p].items[j] := data_chan[p].items[j + 1];
    endif;
  endfor;
  data_chan[p].count := data_chan[p].count - 1;
  undefine data_chan[p].items[data_chan[p].count];
end;

procedure remove_ack(p: Port; i: AckIndex);
begin
  for j: AckIndex do
    if j >= i & j + 1 < ack_chan[p].count then
      ack_chan[p].items[j] := ack_chan[p].items[j + 1];
    endif;
  endfor;
  ack_chan[p].count := ack_chan[p].count - 1;
  undefine ack_chan[p].items[ack_chan[p].count];
end;

procedure send_ack(p: Port; pkt: Packet);
var ack: Ack;
begin
  ack.seq := pkt.seq;
  ack.tag := pkt.tag;
  ack.fresh := pkt.fresh;
  ack_chan[p].items[ack_chan[p].count] := ack;
  ack_chan[p].count := ack_chan[p].count + 1;
end;

procedure deliver(i: Index);
begin
  assert !delivered[i] "packet delivered twice";
  assert i = delivered_count "packet delivered out of order";
  delivered[i] := true;
  delivered_count := delivered_count + 1;
end;

-- Sender: next entry of the round, first sends included, in sequence order
rule "send in order"
  RoundResend & !dest.down & next_tx < NumPackets &
  (entries[next_tx].outcome = ACKED |
   (data_chan[dest.port].count < DataCap &
    !(YoungerWaits & entries[next_tx].outcome = PENDING & !entries[next_tx].expired &
      next_tx != oldest())))
==>
begin
  if entries[next_tx].outcome != ACKED then
    transmit(next_tx);
  endif;
  next_tx := next_tx + 1;
end;

-- Sender with per-entry timers: first sends in order, resends whenever ready
rule "send new"
  !RoundResend & !dest.down & first_unsent() < NumPackets &
  data_chan[dest.port].count < DataCap
==>
begin
  transmit(first_unsent());
end;

ruleset e: Index do
  rule "send resend"
    !RoundResend & !dest.down & entries[e].pending & data_chan[dest.port].count < DataCap
  ==>
  begin
    transmit(e);
  end;
endruleset;

-- Sender: timer of the oldest entry runs out, then a round, failover or down
rule "round timeout"
  RoundResend & !dest.down & oldest() < NumPackets &
  (entries[oldest()].expired |
   (entries[oldest()].timing & (!in_flight(oldest()) | losses < MaxLosses)))
==>
var o: Index;
begin
  o := oldest();
  -- A timeout with the copy or its ACK still on the way is a loss to the sender
  if entries[o].timing & in_flight(o) then
    losses := losses + 1;
    make_stale(o);
  endif;
  entries[o].expired := false;
  round_timeout(o);
end;

-- Sender: the timer of a younger packet runs out; it waits for the round to reach it
ruleset e: Index do
  rule "younger timeout"
    RoundResend & YoungerWaits & !dest.down & oldest() < NumPackets & e > oldest() &
    entries[e].timing & (!in_flight(e) | losses < MaxLosses)
  ==>
  begin
    if in_flight(e) then
      losses := losses + 1;
      make_stale(e);
    endif;
    entries[e].timing := false;
    entries[e].expired := true;
  end;
endruleset;

-- Sender with per-entry timers: the earliest timer runs out
rule "entry timeout"
  !RoundResend & !dest.down & timer_count > 0 &
  (!in_flight(timer_order[0]) | losses < MaxLosses)
==>
var e: Index;
begin
  e := timer_order[0];
  if in_flight(e) then
    losses := losses + 1;
    make_stale(e);
  endif;
  entry_timeout(e);
end;

-- Sender: an ACK arrives; a copy left behind is a duplicate
ruleset p: Port; keep: boolean do
  rule "receive ack"
    ack_chan[p].count > 0
  ==>
  var ack: Ack;
  var o: IndexCount;
  begin
    ack := ack_chan[p].items[0];
    if keep then
      ack_chan[p].items[0].fresh := false;
    else
      remove_ack(p, 0);
    endif;
    o := oldest();
    -- A stale ACK finds its entry acknowledged or failed
    if entries[ack.tag].outcome = PENDING & seq_of(ack.tag) = ack.seq then
      entries[ack.tag].outcome := ACKED;
      if !RoundResend then
        remove_timer(ack.tag);
      endif;
      clear_entry_fields(ack.tag);
      make_stale(ack.tag);
      if RoundResend & ack.tag = o then
        dest.phase := SAME_PORT;
        dest.tries := 0;
      endif;
    endif;
  end;
endruleset;

-- Receiver: go-back-N on the packet at the head of a port
ruleset p: Port; keep: boolean do
  rule "receive data"
    data_chan[p].count > 0 & ack_chan[p].count < AckCap
  ==>
  var pkt: Packet;
  begin
    pkt := data_chan[p].items[0];
    if keep then
      data_chan[p].items[0].fresh := false;
    else
      remove_data(p, 0);
    endif;

    if pkt.seq = expected then
      deliver(pkt.tag);
      expected := (expected + 1) % SeqSpace;
      send_ack(p, pkt);
    elsif behind(expected, pkt.seq) then
      send_ack(p, pkt);
    endif;
  end;
endruleset;

-- Lossy ports; losing a copy or ACK that is still awaited counts
ruleset p: Port; i: DataIndex do
  rule "drop data"
    i < data_chan[p].count & (!data_chan[p].items[i].fresh | losses < MaxLosses)
  ==>
  begin
    if data_chan[p].items[i].fresh then
      losses := losses + 1;
    endif;
    remove_data(p, i);
  end;
endruleset;

ruleset p: Port; i: AckIndex do
  rule "drop ack"
    i < ack_chan[p].count & (!ack_chan[p].items[i].fresh | losses < MaxLosses)
  ==>
  begin
    if ack_chan[p].items[i].fresh then
      losses := losses + 1;
    endif;
    remove_ack(p, i);
  end;
endruleset;

-- One port fails for good. It takes the first send and every same-port resend of a
-- round, so it counts as that many losses.
ruleset p: Port do
  rule "port fails"
    !dead[0] & !dead[1] & losses + SameLimit + 1 <= MaxLosses
  ==>
  begin
    losses := losses + SameLimit + 1;
    dead[p] := true;
    undefine data_chan[p];
    data_chan[p].count := 0;
    undefine ack_chan[p];
    ack_chan[p].count := 0;
  end;
endruleset;

rule "finished"
  forall i: Index do entries[i].outcome = ACKED | entries[i].outcome = FAILED endforall
==>
begin
end;

startstate
begin
  dest.port := 0;
  dest.phase := SAME_PORT;
  dest.tries := 0;
  dest.down := false;
  for i: Index do
    entries[i].outcome := UNSENT;
    clear_entry_fields(i);
    delivered[i] := false;
  endfor;
  if RoundResend then
    next_tx := 0;
  else
    undefine next_tx;
    undefine dest.phase;
    undefine dest.tries;
  endif;
  undefine timer_order;
  timer_count := 0;
  expected := FirstSeq;
  delivered_count := 0;
  for p: Port do
    undefine data_chan[p];
    data_chan[p].count := 0;
    undefine ack_chan[p];
    ack_chan[p].count := 0;
    dead[p] := false;
  endfor;
  losses := 0;
end;

invariant "acknowledged means delivered"
  forall i: Index do entries[i].outcome = ACKED -> delivered[i] endforall;

-- Each failed round needs a loss, so the limits allow SameLimit + OtherLimit losses
invariant "no destination down within the loss budget"
  dest.down -> losses > SameLimit + OtherLimit;

liveness "every packet acknowledged or failed"
  forall i: Index do entries[i].outcome = ACKED | entries[i].outcome = FAILED endforall;
