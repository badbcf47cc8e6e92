-- Acknowledgment, retry and resynchronization protocol

-- Sizes
const
  NumMsgs: 3;        -- messages the sender's application offers, in order
  Window: 2;         -- packets outstanding to the destination
  Slots: 2;          -- outstanding table entries per port
  SeqSpace: 4;       -- 2-bit sequence numbers
  HalfWindow: 2;
  IncSpace: 8;       -- incarnations compared modulo 8 over half the space
  HalfInc: 4;
  DataCap: 2;        -- packets a data channel holds at once
  AckCap: 1;         -- acknowledgments an ACK channel holds at once
  SameLimit: 1;      -- retries on the bound port
  OtherLimit: 1;     -- retries on the other port
  MaxIncChanges: 2;  -- hub resets and destination resets together
  QuietEnable: true; -- the receiving hub waits out the sender's retries before enabling

type
  Msg: 0..NumMsgs-1;
  MsgCount: 0..NumMsgs;
  Port: 0..1;
  Slot: 0..Slots-1;
  Seq: 0..SeqSpace-1;
  Inc: 0..IncSpace-1;
  Tries: 0..2;
  DataIndex: 0..DataCap-1;
  DataCount: 0..DataCap;
  AckIndex: 0..AckCap-1;
  AckCount: 0..AckCap;
  Epoch: 0..MaxIncChanges;

  Status: enum { ACK_OK, ACK_DENIED, ACK_RESYNC };
  Outcome: enum { UNSENT, PENDING, ACKED, FAILED, ABANDONED };
  Phase: enum { SAME_PORT, OTHER_PORT };

  -- Data packet, sender to receiver
  Packet: record
    inc: Inc;
    seq: Seq;
    sync: boolean;
    tag_port: Port;
    tag_slot: Slot;
    msg: Msg;        -- ghost, for the checks only
    epoch: Epoch;    -- ghost, receiver resets before the packet was sent
  end;

  -- Acknowledgment, receiver to sender
  Ack: record
    inc: Inc;
    seq: Seq;
    status: Status;
    tag_port: Port;
    tag_slot: Slot;
  end;

  Entry: record
    valid: boolean;
    msg: Msg;
    seq: Seq;
    sync: boolean;
    phase: Phase;
    tries: Tries;
    epoch: Epoch;
  end;

  -- Sender state for the one destination
  Dest: record
    inc: Inc;
    next_seq: Seq;
    port: Port;
    down: boolean;
    need_sync: boolean;       -- next new packet carries the sync flag
    sync_outstanding: boolean; -- sync packet not yet acknowledged OK
  end;

  -- Receiver state for the one source
  Source: record
    synced: boolean;
    inc: Inc;
    expected: Seq;
    denied: boolean;          -- error state after a denial
    enabled: boolean;         -- the receiving hub answers on the fabric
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
  tables: array [Port] of array [Slot] of Entry;
  next_msg: MsgCount;
  outcome: array [Msg] of Outcome;
  forbidden: array [Msg] of boolean;   -- the receiver's access check refuses this message

  source: Source;
  delivered: array [Msg] of boolean;
  last_delivered: MsgCount;            -- NumMsgs while nothing is delivered
  inc_changes: 0..MaxIncChanges;
  epoch: Epoch;

  data_chan: array [Port] of DataChan;
  ack_chan: array [Port] of AckChan;

-- Helpers
function newer(a: Inc; b: Inc): boolean;
begin
  return ((a + IncSpace - b) % IncSpace) >= 1 & ((a + IncSpace - b) % IncSpace) < HalfInc;
end;

function behind(expected: Seq; seq: Seq): boolean;
begin
  return ((expected + SeqSpace - seq) % SeqSpace) >= 1 &
         ((expected + SeqSpace - seq) % SeqSpace) <= HalfWindow;
end;

function outstanding(): 0..Slots * 2;
var n: 0..Slots * 2;
begin
  n := 0;
  for p: Port do
    for s: Slot do
      if tables[p][s].valid then n := n + 1; endif;
    endfor;
  endfor;
  return n;
end;

function free_slot(p: Port): boolean;
begin
  return exists s: Slot do !tables[p][s].valid endexists;
end;

procedure clear_entry(p: Port; s: Slot);
begin
  undefine tables[p][s];
  tables[p][s].valid := false;
end;

procedure send_data(p: Port; s: Slot);
var pkt: Packet;
begin
  -- A full channel loses the packet, as a drop would
  if data_chan[p].count < DataCap then
    pkt.inc := dest.inc;
    pkt.seq := tables[p][s].seq;
    pkt.sync := tables[p][s].sync;
    pkt.tag_port := p;
    pkt.tag_slot := s;
    pkt.msg := tables[p][s].msg;
    pkt.epoch := tables[p][s].epoch;
    data_chan[p].items[data_chan[p].count] := pkt;
    data_chan[p].count := data_chan[p].count + 1;
  endif;
end;

procedure send_ack(p: Port; pkt: Packet; status: Status);
var ack: Ack;
begin
  ack.inc := pkt.inc;
  ack.seq := pkt.seq;
  ack.status := status;
  ack.tag_port := pkt.tag_port;
  ack.tag_slot := pkt.tag_slot;
  ack_chan[p].items[ack_chan[p].count] := ack;
  ack_chan[p].count := ack_chan[p].count + 1;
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

-- Destination down: fail every outstanding and queued packet
procedure go_down();
begin
  dest.down := true;
  dest.sync_outstanding := false;
  for p: Port do
    for s: Slot do
      if tables[p][s].valid then
        outcome[tables[p][s].msg] := FAILED;
        clear_entry(p, s);
      endif;
    endfor;
  endfor;
end;

procedure deliver(m: Msg);
begin
  assert !delivered[m] "message delivered twice";
  assert last_delivered = NumMsgs | m > last_delivered "message delivered out of order";
  assert !forbidden[m] "denied message delivered";
  delivered[m] := true;
  last_delivered := m;
end;

-- Sender: take the next message into the outstanding table
rule "send new"
  next_msg < NumMsgs & !dest.down & !dest.sync_outstanding & outstanding() < Window &
  free_slot(dest.port)
==>
var s: Slot;
begin
  s := 0;
  for i: Slot do
    if !tables[dest.port][i].valid then s := i; endif;
  endfor;
  tables[dest.port][s].valid := true;
  tables[dest.port][s].msg := next_msg;
  tables[dest.port][s].seq := dest.next_seq;
  tables[dest.port][s].sync := dest.need_sync;
  tables[dest.port][s].phase := SAME_PORT;
  tables[dest.port][s].tries := 0;
  tables[dest.port][s].epoch := epoch;
  if dest.need_sync then
    dest.need_sync := false;
    dest.sync_outstanding := true;
  endif;
  dest.next_seq := (dest.next_seq + 1) % SeqSpace;
  outcome[next_msg] := PENDING;
  next_msg := next_msg + 1;
  send_data(dest.port, s);
end;

-- Sender: a message offered while the destination is down fails at once
rule "fail while down"
  next_msg < NumMsgs & dest.down
==>
begin
  outcome[next_msg] := FAILED;
  next_msg := next_msg + 1;
end;

-- Sender: timeout of one entry, then retry, failover or down
procedure move_entry(p: Port; s: Slot; q: Port; tries: Tries);
var t: Slot;
begin
  assert free_slot(q) "no slot for a moved entry";
  t := 0;
  for i: Slot do
    if !tables[q][i].valid then t := i; endif;
  endfor;
  tables[q][t] := tables[p][s];
  tables[q][t].phase := OTHER_PORT;
  tables[q][t].tries := tries;
  clear_entry(p, s);
  send_data(q, t);
end;

ruleset p: Port; s: Slot do
  rule "timeout"
    tables[p][s].valid
  ==>
  begin
    if p != dest.port then
      -- The destination failed over under this entry, so it follows to the bound port
      if tables[p][s].phase = OTHER_PORT & tables[p][s].tries >= OtherLimit then
        go_down();
      elsif tables[p][s].phase = OTHER_PORT then
        move_entry(p, s, dest.port, tables[p][s].tries + 1);
      else
        move_entry(p, s, dest.port, 1);
      endif;
    elsif tables[p][s].phase = SAME_PORT & tables[p][s].tries < SameLimit then
      tables[p][s].tries := tables[p][s].tries + 1;
      send_data(p, s);
    elsif tables[p][s].phase = SAME_PORT then
      dest.port := 1 - p;
      move_entry(p, s, dest.port, 1);
    elsif tables[p][s].tries < OtherLimit then
      tables[p][s].tries := tables[p][s].tries + 1;
      send_data(p, s);
    else
      go_down();
    endif;
  end;
endruleset;

-- Sender: acknowledgment arrives; a copy left behind is a duplicate
ruleset p: Port; i: AckIndex; keep: boolean do
  rule "receive ack"
    i < ack_chan[p].count
  ==>
  var ack: Ack;
  var matched: boolean;
  begin
    ack := ack_chan[p].items[i];
    if !keep then
      remove_ack(p, i);
    endif;
    matched := tables[ack.tag_port][ack.tag_slot].valid &
               tables[ack.tag_port][ack.tag_slot].seq = ack.seq &
               ack.inc = dest.inc;
    if matched then
      switch ack.status
      case ACK_OK:
        if tables[ack.tag_port][ack.tag_slot].sync then
          assert dest.sync_outstanding "OK for a sync packet that is not outstanding";
          dest.sync_outstanding := false;
        endif;
        outcome[tables[ack.tag_port][ack.tag_slot].msg] := ACKED;
        clear_entry(ack.tag_port, ack.tag_slot);
      case ACK_DENIED:
        go_down();
      case ACK_RESYNC:
        if tables[ack.tag_port][ack.tag_slot].sync then
          error "RESYNC for a sync packet of the current incarnation";
        endif;
        -- Only a reset of the receiving hub can lose the stream, never a lost packet
        assert epoch > 0 "RESYNC without a reset of the receiver";
        go_down();
      endswitch;
    endif;
  end;
endruleset;

-- Receiver: data packet arrives; a copy left behind is a duplicate
ruleset p: Port; i: DataIndex; keep: boolean do
  rule "receive data"
    i < data_chan[p].count
  ==>
  var pkt: Packet;
  begin
    pkt := data_chan[p].items[i];
    if !keep then
      remove_data(p, i);
    endif;

    -- A disabled hub answers nothing. Acceptance needs room for the acknowledgment,
    -- otherwise the packet is dropped without ACK.
    if source.enabled & ack_chan[p].count < AckCap then
      if pkt.sync & (!source.synced | newer(pkt.inc, source.inc)) then
        -- Start the stream at this packet
        source.synced := true;
        source.inc := pkt.inc;
        source.expected := pkt.seq;
        source.denied := false;
      endif;

      if !source.synced then
        send_ack(p, pkt, ACK_RESYNC);
      elsif pkt.inc != source.inc then
        send_ack(p, pkt, ACK_RESYNC);
      elsif source.denied then
        send_ack(p, pkt, ACK_DENIED);
      elsif pkt.seq = source.expected then
        source.expected := (source.expected + 1) % SeqSpace;
        if forbidden[pkt.msg] then
          source.denied := true;
          send_ack(p, pkt, ACK_DENIED);
        else
          deliver(pkt.msg);
          send_ack(p, pkt, ACK_OK);
        endif;
      elsif behind(source.expected, pkt.seq) then
        send_ack(p, pkt, ACK_OK);
      endif;
    endif;
  end;
endruleset;

-- Lossy ports: drop any packet; channels are unordered
ruleset p: Port; i: DataIndex do
  rule "drop data"
    i < data_chan[p].count
  ==>
  begin
    remove_data(p, i);
  end;
endruleset;

ruleset p: Port; i: AckIndex do
  rule "drop ack"
    i < ack_chan[p].count
  ==>
  begin
    remove_ack(p, i);
  end;
endruleset;

-- Software resets a destination that is down
rule "reset destination"
  dest.down & inc_changes < MaxIncChanges
==>
begin
  inc_changes := inc_changes + 1;
  dest.inc := (dest.inc + 1) % IncSpace;
  dest.down := false;
  dest.need_sync := true;
  dest.sync_outstanding := false;
end;

-- Reset of the sending hub: the table is lost, a newer incarnation base is set
rule "reset sender"
  inc_changes < MaxIncChanges
==>
begin
  inc_changes := inc_changes + 1;
  for p: Port do
    for s: Slot do
      if tables[p][s].valid then
        outcome[tables[p][s].msg] := ABANDONED;
        clear_entry(p, s);
      endif;
    endfor;
  endfor;
  dest.inc := (dest.inc + 1) % IncSpace;
  dest.next_seq := 0;
  dest.port := 0;
  dest.down := false;
  dest.need_sync := true;
  dest.sync_outstanding := false;
end;

-- Reset of the receiving hub: the source entry is unsynchronized
rule "reset receiver"
  inc_changes < MaxIncChanges & source.synced
==>
begin
  inc_changes := inc_changes + 1;
  epoch := epoch + 1;
  undefine source;
  source.synced := false;
  source.denied := false;
  source.enabled := false;
end;

-- Software enables the receiving hub only after every packet sent before its reset
-- has been acknowledged, failed or lost (the quiet period)
rule "enable receiver"
  !source.enabled &
  (QuietEnable ->
    (forall p: Port do forall s: Slot do
       tables[p][s].valid -> tables[p][s].epoch = epoch
     endforall endforall) &
    (forall p: Port do forall i: DataIndex do
       i < data_chan[p].count -> data_chan[p].items[i].epoch = epoch
     endforall endforall))
==>
begin
  source.enabled := true;
end;

rule "finished"
  next_msg = NumMsgs & outstanding() = 0
==>
begin
end;

ruleset deny: 0..NumMsgs do
  startstate
  begin
    undefine dest;
    dest.inc := 0;
    dest.next_seq := 0;
    dest.port := 0;
    dest.down := false;
    dest.need_sync := true;
    dest.sync_outstanding := false;
    for p: Port do
      for s: Slot do
        clear_entry(p, s);
      endfor;
      undefine data_chan[p];
      data_chan[p].count := 0;
      undefine ack_chan[p];
      ack_chan[p].count := 0;
    endfor;
    next_msg := 0;
    for m: Msg do
      outcome[m] := UNSENT;
      forbidden[m] := (m = deny);
      delivered[m] := false;
    endfor;
    undefine source;
    source.synced := false;
    source.denied := false;
    source.enabled := true;
    last_delivered := NumMsgs;
    inc_changes := 0;
    epoch := 0;
  end;
endruleset;

-- An acknowledged message was delivered, so DENIED and RESYNC never turn into success
invariant "acknowledged means delivered"
  forall m: Msg do outcome[m] = ACKED -> delivered[m] endforall;

invariant "denied message never acknowledged"
  forall m: Msg do forbidden[m] -> outcome[m] != ACKED endforall;

-- Sync hold: only the sync packet is outstanding until it is acknowledged OK
invariant "sync hold"
  dest.sync_outstanding ->
    forall p: Port do forall s: Slot do
      tables[p][s].valid -> tables[p][s].sync
    endforall endforall;

invariant "window"
  outstanding() <= Window;

-- Progress: from every state all messages can be resolved
liveness "all messages resolved"
  next_msg = NumMsgs & outstanding() = 0 &
  forall m: Msg do outcome[m] != PENDING endforall;
