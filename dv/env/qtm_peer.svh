// Remote node on the fabric

typedef class qtm_scoreboard;

// Cycles the hub may take to act on an ACK DENIED or ACK RESYNC it has taken. The specification gives
// no figure, so a packet of the failed incarnation that starts within this many cycles of the ACK's
// last beat counts as scheduled before the failure.
localparam int unsigned DownAllowance = 50;

// A packet of ours waiting for its ACK
class qtm_peer_entry;
  qtm_packet pkt;
  longint sent_cycle;
  int tries;
  bit ports_used[NumPorts];
  bit probe;

  // Sends that the test spoiled (lost, corrupted, delayed or sent behind a spoiled packet), and
  // sends that it lost outright
  int spoiled;
  int lost;
  bit last_spoiled;
  bit given_up;
endclass

typedef enum int {
  RSP_NORMAL,
  RSP_ERROR,
  RSP_LONG,
  RSP_LATE
} rsp_mode_e;

class qtm_peer;
  int index;
  bit [NodeWidth-1:0] node;
  int home_port;
  qtm_env_cfg cfg;
  qtm_fabric fabric;
  qtm_scoreboard sb;
  qtm_coverage cov;

  // Remote memory the hub reads and writes
  byte unsigned mem[bit [FabAddrWidth-1:0]];

  // Receive side, packets from the hub
  bit rx_synced;
  bit [IncWidth-1:0] rx_inc;
  bit [SeqWidth-1:0] rx_expected;
  bit wire_seen;
  bit [IncWidth-1:0] wire_inc;
  bit [SeqWidth-1:0] wire_max;
  bit wire_sync_acked;
  bit [SeqWidth-1:0] wire_sync_seq;
  qtm_packet wire_first[bit [IncWidth+SeqWidth-1:0]];
  int wire_ordinal[bit [IncWidth+SeqWidth-1:0]];
  int next_ordinal;
  int next_rsp_ordinal;
  int delivered;
  int duplicates;
  int out_of_window;
  int resyncs_sent;
  bit allow_resync;

  // Transmit side, packets to the hub
  bit [IncWidth-1:0] tx_inc;
  bit [SeqWidth-1:0] tx_next_seq;
  bit tx_need_sync = 1;
  qtm_packet pending[$];
  qtm_peer_entry outstanding[$];
  bit retired[bit [IncWidth+SeqWidth-1:0]];
  qtm_beats delayed[$];
  longint delayed_until[$];
  int acked_ok;
  int resyncs_seen;
  int denied_seen;
  bit allow_denied;
  int drop_hub_acks;
  int corrupted;
  int downs;
  int late_acks;
  int acks_by_status[4];
  bit blackhole;
  int hold_port = -1;
  rsp_mode_e rsp_modes[$];
  qtm_packet late_rsp[$];
  longint late_until[$];
  int unsigned late_delay = 6000;
  longint hold_until;
  qtm_packet held[$];
  int held_port[$];
  int drop_sync;
  int drop_rsp_acks;

  // Copies of each ACK we send, queued together so that a source with back_to_back set sends them
  // on consecutive beats
  int unsigned ack_copies = 1;

  // Hold each ACK of ours back for ack_delay cycles from the cycle the packet reached us; held ACKs
  // then go ahead of everything queued, in the order they were held
  int unsigned ack_delay;
  qtm_beats acks_held[$];
  longint acks_held_until[$];

  // With hold_acks set, the ACKs we owe the hub are kept here, by the packet they answer and their
  // status, instead of being sent, so that a test can send them itself
  bit hold_acks;
  qtm_packet held_acks[$];
  ack_status_e held_ack_status[$];

  // With keep_copies set, every copy of the hub's packets that reached us, and the cycle of its last beat
  bit keep_copies;
  qtm_packet copies[$];
  longint copy_done[$];
  int errors;
  int next_tag;

  // Copies of the hub's packets and our ACKs of them that a test loses, by sequence number
  int lose_copy[bit [SeqWidth-1:0]];
  int lose_ack[bit [SeqWidth-1:0]];

  // Every start of a hub packet to us, and when our ACK OK of each packet reached the hub
  qtm_packet starts[$];
  longint last_start[bit [IncWidth+SeqWidth-1:0]];
  longint ack_reached[bit [IncWidth+SeqWidth-1:0]];
  bit check_resend_order;
  int overtakes;

  // Packets we gave up on with their sends and spoiled sends, and packets lost on every send
  qtm_packet gave_up[$];
  int gave_up_spoiled[$];
  int gave_up_sends[$];
  qtm_peer_entry doomed[$];

  // Failure points of the hub's stream to us. No packet of incarnation fail_inc or older may start
  // after fail_at, and no copy of a READ_RSP still unacknowledged at fail_from may start after fail_at.
  longint fail_at[$];
  longint fail_from[$];
  bit [IncWidth-1:0] fail_inc[$];
  bit fail_by_ack[$];
  bit [IncWidth+SeqWidth-1:0] fail_key[$];
  string fail_cause[$];
  int resets_taken;
  int late_starts;

  // First start of each hub packet to us, the request each READ_RSP answers, and the cycle the hub
  // took the first ACK of each packet
  qtm_packet first_hdr[bit [IncWidth+SeqWidth-1:0]];
  qtm_read_req rsp_req[bit [IncWidth+SeqWidth-1:0]];
  longint ack_taken[bit [IncWidth+SeqWidth-1:0]];

  function new(int index, bit [NodeWidth-1:0] node, qtm_env_cfg cfg, qtm_fabric fabric, qtm_coverage cov);
    this.index = index;
    this.node = node;
    this.home_port = node[0];
    this.cfg = cfg;
    this.fabric = fabric;
    this.cov = cov;
    tx_inc = 8'h80 + 8'(index * 16);
  endfunction

  function void report(string text);
    $error("peer %02h: %s", node, text);
    errors++;
  endfunction

  function byte unsigned peek(bit [FabAddrWidth-1:0] addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'(addr[7:0] * 8'd7 + addr[15:8] + node);
  endfunction

  // Forget everything, as a reset of the remote node does
  function void reset_state();
    rx_synced = 0;
    tx_inc++;
    tx_next_seq = 0;
    tx_need_sync = 1;
    outstanding.delete();
    delayed.delete();
    delayed_until.delete();
  endfunction

  // Queue a WRITE to the hub
  function void queue_write(int unsigned window, int unsigned offset, byte unsigned data[$]);
    qtm_packet pkt = new();
    pkt.dst = cfg.hub_node;
    pkt.src = node;
    pkt.ptype = PKT_WRITE;
    pkt.len = LenWidth'(data.size());
    pkt.addr = {WindowWidth'(window), OffsetWidth'(offset)};
    pkt.payload = data;
    pending.push_back(pkt);
  endfunction

  // Queue an INTERRUPT or READ_REQ to the hub
  function void queue_other(pkt_type_e ptype, int unsigned window, int unsigned offset, int unsigned len);
    qtm_packet pkt = new();
    pkt.dst = cfg.hub_node;
    pkt.src = node;
    pkt.ptype = ptype;
    pkt.len = LenWidth'(len);
    pkt.addr = {WindowWidth'(window), OffsetWidth'(offset)};
    if (ptype == PKT_INTERRUPT) for (int i = 0; i < len; i++) pkt.payload.push_back(8'($urandom()));
    pending.push_back(pkt);
  endfunction

  // Send the pending packets that the window allows
  function void launch();
    while (pending.size() != 0 && outstanding.size() < cfg.peer_window) begin
      qtm_peer_entry entry = new();
      if (outstanding.size() != 0 && outstanding[0].pkt.sync) break;
      entry.pkt = pending.pop_front();
      entry.pkt.inc = tx_inc;
      entry.pkt.seq = tx_next_seq++;
      entry.pkt.sync = tx_need_sync;
      entry.pkt.tag = 6'(next_tag++);
      entry.pkt.seal();
      tx_need_sync = 0;
      outstanding.push_back(entry);
      if (entry.pkt.ptype inside {PKT_WRITE, PKT_READ_REQ} && sb != null) sb.peer_sent(index, entry.pkt);
      transmit(entry, pick_port());
    end
  endfunction

  // Send the next pending packet on both ports, the second copy delay cycles after the first
  function void launch_pair(int delay);
    qtm_peer_entry entry = new();
    byte unsigned bytes[$];
    qtm_beats first = new();
    qtm_beats second = new();
    entry.pkt = pending.pop_front();
    entry.pkt.inc = tx_inc;
    entry.pkt.seq = tx_next_seq++;
    entry.pkt.sync = tx_need_sync;
    entry.pkt.tag = 6'(next_tag++);
    entry.pkt.seal();
    tx_need_sync = 0;
    entry.sent_cycle = cycle;
    entry.tries = 1;
    entry.ports_used[0] = 1;
    entry.ports_used[1] = 1;
    outstanding.push_back(entry);
    if (entry.pkt.ptype == PKT_WRITE && sb != null) sb.peer_sent(index, entry.pkt);
    entry.pkt.wire_bytes(bytes);
    first.from_bytes(bytes);
    first.pkt = entry.pkt;
    first.peer = index;
    second.from_bytes(bytes);
    second.pkt = entry.pkt;
    second.peer = index;
    second.delay = delay;
    fabric.to_hub(0, first, 0);
    fabric.to_hub(1, second, 0);
    $display("[%0d] peer %02h: %s on both ports, %0d cycles apart", cycle, node, entry.pkt.describe(), delay);
  endfunction

  // A copy of an outstanding packet that reaches the hub late, at the given cycle
  function void send_copy_later(int port, longint at_cycle);
    byte unsigned bytes[$];
    qtm_beats beats = new();
    outstanding[0].pkt.wire_bytes(bytes);
    beats.from_bytes(bytes);
    beats.pkt = outstanding[0].pkt;
    beats.peer = index;
    beats.port = port;
    outstanding[0].ports_used[port] = 1;
    delayed.push_back(beats);
    delayed_until.push_back(at_cycle);
  endfunction

  // Send a packet that the hub must never accept
  function void send_probe(int kind);
    qtm_packet pkt = new();
    qtm_beats beats = new();
    byte unsigned bytes[$];
    pkt.dst = cfg.hub_node;
    pkt.src = node;
    pkt.ptype = PKT_WRITE;
    pkt.inc = tx_inc;
    pkt.seq = kind == 0 ? tx_next_seq + 16'd20000 : tx_next_seq + 16'd40;
    pkt.tag = 6'h3f;
    pkt.len = 4;
    pkt.addr = {WindowWidth'(cfg.in_window[index]), OffsetWidth'(cfg.in_span + 16'h100)};
    repeat (4) pkt.payload.push_back(8'hee);
    pkt.seal();
    pkt.wire_bytes(bytes);
    beats.from_bytes(bytes);
    beats.pkt = pkt;
    beats.peer = index;
    beats.note = "probe";
    if (sb != null) sb.probe_sent(index, pkt);
    fabric.to_hub(pick_port(), beats, 0);
  endfunction

  // A copy of the next packet with one bit flipped; the hub must drop it and count a CRC error
  function void send_corrupt(int port, int unsigned len, int unsigned bit_position);
    qtm_packet pkt = new();
    qtm_beats beats = new();
    byte unsigned bytes[$];
    pkt.dst = cfg.hub_node;
    pkt.src = node;
    pkt.ptype = PKT_WRITE;
    pkt.inc = tx_inc;
    pkt.seq = tx_next_seq;
    pkt.sync = tx_need_sync;
    pkt.tag = 6'h3e;
    pkt.len = LenWidth'(len);
    pkt.addr = {WindowWidth'(cfg.in_window[index]), OffsetWidth'(cfg.in_span + 16'h200)};
    for (int i = 0; i < len; i++) pkt.payload.push_back(8'($urandom()));
    pkt.seal();
    pkt.wire_bytes(bytes);
    bit_position = bit_position % (bytes.size() * 8);
    bytes[bit_position/8] ^= 8'(1 << (bit_position % 8));
    beats.from_bytes(bytes);
    beats.peer = index;
    beats.note = "corrupt";
    corrupted++;
    if (cov != null) cov.sample_fault(FAULT_CORRUPT, port);
    fabric.to_hub(port, beats, 0);
  endfunction

  // Send the next pending packet once, laid out on the given keep masks; its ACK and any resend are
  // handled as for every other packet
  function void launch_shaped(int port, bit [FabKeepWidth-1:0] shape[$]);
    qtm_peer_entry entry = new();
    byte unsigned bytes[$];
    qtm_beats beats = new();
    entry.pkt = pending.pop_front();
    entry.pkt.inc = tx_inc;
    entry.pkt.seq = tx_next_seq++;
    entry.pkt.sync = tx_need_sync;
    entry.pkt.tag = 6'(next_tag++);
    entry.pkt.seal();
    tx_need_sync = 0;
    entry.sent_cycle = cycle;
    entry.tries = 1;
    entry.ports_used[port] = 1;
    outstanding.push_back(entry);
    if (entry.pkt.ptype inside {PKT_WRITE, PKT_READ_REQ} && sb != null) sb.peer_sent(index, entry.pkt);
    entry.pkt.wire_bytes(bytes);
    if (!beats.from_shape(bytes, shape)) report($sformatf("keep shape does not hold the %0d bytes of %s", bytes.size(),
                                                          entry.pkt.describe()));
    beats.pkt = entry.pkt;
    beats.peer = index;
    fabric.to_hub(port, beats, 0);
  endfunction

  // A WRITE numbered as the next packet of our stream, laid out on the given keep masks and not kept
  // outstanding, for packets the hub must drop; returns the packet as sealed
  function qtm_packet send_shaped(int port, int unsigned window, int unsigned offset, byte unsigned data[$],
                                  bit [FabKeepWidth-1:0] shape[$]);
    qtm_packet pkt = new();
    qtm_beats beats = new();
    byte unsigned bytes[$];
    pkt.dst = cfg.hub_node;
    pkt.src = node;
    pkt.ptype = PKT_WRITE;
    pkt.inc = tx_inc;
    pkt.seq = tx_next_seq;
    pkt.sync = tx_need_sync;
    pkt.tag = 6'h3d;
    pkt.len = LenWidth'(data.size());
    pkt.addr = {WindowWidth'(window), OffsetWidth'(offset)};
    pkt.payload = data;
    pkt.seal();
    pkt.wire_bytes(bytes);
    if (!beats.from_shape(bytes, shape)) report($sformatf("keep shape does not hold the %0d bytes of %s", bytes.size(),
                                                          pkt.describe()));
    beats.peer = index;
    beats.note = "shaped";
    fabric.to_hub(port, beats, 0);
    return pkt;
  endfunction

  function int pick_port();
    if ($urandom_range(99) < cfg.other_port_percent) return 1 - home_port;
    return home_port;
  endfunction

  // Put one transmission on the wire, with the fault knobs
  function void transmit(qtm_peer_entry entry, int port);
    byte unsigned bytes[$];
    qtm_beats beats = new();
    int roll = $urandom_range(99);
    entry.sent_cycle = cycle;
    entry.tries++;
    entry.ports_used[port] = 1;
    entry.pkt.wire_bytes(bytes);
    if (roll < cfg.fault_drop_percent) begin
      note_spoiled(entry, 1, 1);
      if (cov != null) cov.sample_fault(FAULT_DROP, port);
      return;
    end
    roll -= cfg.fault_drop_percent;
    if (roll < cfg.fault_corrupt_percent) begin
      int position = $urandom_range(bytes.size() - 1);
      note_spoiled(entry, 1, 1);
      bytes[position] ^= 8'(1 << $urandom_range(7));
      corrupted++;
      $display("[%0d] peer %02h: corrupted copy of %s on port %0d, byte %0d", cycle, node, entry.pkt.describe(), port,
               position);
      if (cov != null) cov.sample_fault(FAULT_CORRUPT, port);
    end else begin
      roll -= cfg.fault_corrupt_percent;
      if (roll < cfg.fault_dup_percent) begin
        qtm_beats copy = new();
        copy.from_bytes(bytes);
        copy.pkt = entry.pkt;
        copy.peer = index;
        fabric.to_hub(port, copy, 0);
        if (cov != null) cov.sample_fault(FAULT_DUP, port);
      end else begin
        roll -= cfg.fault_dup_percent;
        if (roll < cfg.fault_delay_percent) begin
          beats.from_bytes(bytes);
          beats.pkt = entry.pkt;
          beats.peer = index;
          beats.port = port;
          delayed.push_back(beats);
          delayed_until.push_back(cycle + $urandom_range(cfg.peer_ack_timeout * 2, 100));
          note_spoiled(entry, 1, 0);
          if (cov != null) cov.sample_fault(FAULT_DELAY, port);
          return;
        end else if (cov != null) begin
          cov.sample_fault(FAULT_NONE, port);
        end
      end
      note_spoiled(entry, 0, 0);
    end
    beats.from_bytes(bytes);
    beats.pkt = entry.pkt;
    beats.peer = index;
    fabric.to_hub(port, beats, 0);
  endfunction

  // Book one send of an entry: a copy that the test spoils, or one that follows a spoiled copy of an
  // older packet and so reaches the hub out of window
  function void note_spoiled(qtm_peer_entry entry, bit spoiled, bit lost);
    bit behind = 0;
    foreach (outstanding[i]) begin
      if (outstanding[i] == entry) break;
      if (outstanding[i].last_spoiled) behind = 1;
    end
    entry.last_spoiled = spoiled || behind;
    if (entry.last_spoiled) entry.spoiled++;
    if (lost) entry.lost++;
    if (lost && entry.lost == cfg.peer_max_sends) doomed.push_back(entry);
  endfunction

  // A give-up is excused only when the test spoiled every send of the packet whose retries ran out,
  // and it must happen once the test has lost every send of a packet outright
  function void check_give_ups();
    int excused = 0;
    foreach (gave_up[i]) begin
      if (gave_up_spoiled[i] >= gave_up_sends[i]) excused++;
      else report($sformatf("gave up on %s after %0d sends, of which the test spoiled only %0d", gave_up[i].describe(),
                            gave_up_sends[i], gave_up_spoiled[i]));
    end
    foreach (doomed[i]) begin
      if (retired.exists({doomed[i].pkt.inc, doomed[i].pkt.seq}))
        report($sformatf("%s was acknowledged, although every send of it was lost", doomed[i].pkt.describe()));
      else if (!doomed[i].given_up)
        report($sformatf("every send of %s was lost, and it was never given up", doomed[i].pkt.describe()));
    end
    $display("peer %02h: %0d give-ups, %0d with every send spoiled, %0d lost on every send", node, gave_up.size(),
             excused, doomed.size());
  endfunction

  // Timers, delayed packets and new launches, once a cycle
  function void tick();
    while (late_rsp.size() != 0 && late_until[0] <= cycle) begin
      pending.push_back(late_rsp.pop_front());
      void'(late_until.pop_front());
    end
    if (held.size() != 0 && cycle >= hold_until) begin
      $display("[%0d] peer %02h: %0d late copies from port %0d arrive", cycle, node, held.size(), hold_port);
      foreach (held[i]) sequence_rx(held[i], held_port[i]);
      held.delete();
      held_port.delete();
    end
    if (acks_held.size() != 0 && acks_held_until[0] <= cycle) begin
      qtm_beats due[$];
      while (acks_held.size() != 0 && acks_held_until[0] <= cycle) begin
        due.push_back(acks_held.pop_front());
        void'(acks_held_until.pop_front());
      end
      for (int i = due.size() - 1; i >= 0; i--) fabric.to_hub(due[i].port, due[i], 1);
    end
    for (int i = 0; i < delayed.size(); i++) begin
      if (delayed_until[i] <= cycle) begin
        fabric.to_hub(delayed[i].port, delayed[i], 0);
        delayed.delete(i);
        delayed_until.delete(i);
        i--;
      end
    end
    if (outstanding.size() != 0 && cycle - outstanding[0].sent_cycle > cfg.peer_ack_timeout &&
        outstanding[0].tries >= cfg.peer_max_sends) begin
      go_down();
    end else if (outstanding.size() != 0 && cycle - outstanding[0].sent_cycle > cfg.peer_ack_timeout) begin
      int port = outstanding[0].tries >= 2 ? 1 - home_port : home_port;
      if (cov != null) cov.sample_retry(port != home_port);
      foreach (outstanding[i]) transmit(outstanding[i], port);
    end
    launch();
  endfunction

  // ACK from the hub for one of our packets
  function void take_ack(qtm_packet ack, int port);
    int found = -1;
    if (ack.len != 0 || ack.payload.size() != 0 || ack.sync || ack.addr[31:2] != 0)
      report($sformatf("ACK with length %0d, sync %0d, address %08h", ack.len, ack.sync, ack.addr));
    if (drop_hub_acks != 0) begin
      foreach (outstanding[i]) begin
        qtm_peer_entry entry = outstanding[i];
        if (entry.pkt.seq == ack.seq && entry.pkt.inc == ack.inc && !entry.last_spoiled) begin
          entry.last_spoiled = 1;
          entry.spoiled++;
        end
      end
      drop_hub_acks--;
      if (cov != null) cov.sample_fault(FAULT_RX_DROP, port);
      return;
    end
    if (cov != null) cov.sample_ack(1, ack.addr[1:0], port);
    acks_by_status[ack.addr[1:0]]++;
    foreach (outstanding[i]) begin
      if (outstanding[i].pkt.seq == ack.seq && outstanding[i].pkt.inc == ack.inc) found = i;
    end
    if (found < 0) begin
      if (retired.exists({ack.inc, ack.seq})) begin
        late_acks++;
        return;
      end
      // ACKs of an incarnation this node has left behind are stale
      if (ack.inc != tx_inc) return;
      if (sb != null && sb.is_probe(index, ack.seq)) report($sformatf("ACK for a packet the hub must drop: %s",
                                                                       ack.describe()));
      else report($sformatf("ACK for no packet of ours: %s", ack.describe()));
      return;
    end
    if (ack.tag != outstanding[found].pkt.tag)
      report($sformatf("ACK tag %02h, packet tag %02h", ack.tag, outstanding[found].pkt.tag));
    if (!outstanding[found].ports_used[port])
      report($sformatf("ACK for seq %0d on port %0d, where the packet never went", ack.seq, port));
    case (ack.addr[1:0])
      ACK_OK: begin
        for (int i = 0; i <= found; i++) begin
          qtm_peer_entry entry = outstanding.pop_front();
          retired[{entry.pkt.inc, entry.pkt.seq}] = 1;
          acked_ok++;
          if (sb != null) sb.peer_acked(index, entry.pkt);
        end
      end
      ACK_RESYNC: begin
        resyncs_seen++;
        if (!allow_resync) report($sformatf("unexpected RESYNC for %s", outstanding[found].pkt.describe()));
        restart_stream();
      end
      ACK_DENIED: begin
        denied_seen++;
        if (!allow_denied) begin
          report($sformatf("unexpected DENIED for %s", outstanding[found].pkt.describe()));
        end else begin
          // Give the refused packet up and leave the denied state with a new incarnation
          $display("[%0d] peer %02h: DENIED for %s", cycle, node, outstanding[found].pkt.describe());
          if (sb != null) sb.peer_refused(index, outstanding[found].pkt);
          outstanding.delete(found);
          restart_stream();
        end
      end
      default: report($sformatf("ACK status %0d", ack.addr[1:0]));
    endcase
  endfunction

  // Retries ran out: fail what is unacknowledged, then start a new incarnation as software would
  function void go_down();
    $display("[%0d] peer %02h: hub down after %0d sends, %0d packets failed", cycle, node, outstanding[0].tries,
             outstanding.size());
    downs++;
    gave_up.push_back(outstanding[0].pkt);
    gave_up_spoiled.push_back(outstanding[0].spoiled);
    gave_up_sends.push_back(outstanding[0].tries);
    foreach (outstanding[i]) begin
      outstanding[i].given_up = 1;
      // A read given up for the test's own losses is no read scoreboard error
      if (sb != null) begin
        bit allowed = sb.reads.allow_failed;
        if (outstanding[0].spoiled >= outstanding[0].tries) sb.reads.allow_failed = 1;
        sb.peer_failed(index, outstanding[i].pkt);
        sb.reads.allow_failed = allowed;
      end
    end
    outstanding.delete();
    tx_inc++;
    tx_next_seq = 0;
    tx_need_sync = 1;
  endfunction

  // Start a new incarnation and send everything unacknowledged again
  function void restart_stream();
    qtm_peer_entry keep[$] = outstanding;
    outstanding.delete();
    tx_inc++;
    tx_next_seq = 0;
    tx_need_sync = 1;
    for (int i = keep.size() - 1; i >= 0; i--) begin
      keep[i].pkt.sync = 0;
      pending.push_front(keep[i].pkt);
    end
    launch();
  endfunction

  // A packet of the hub's, as it left the hub
  function void receive(qtm_packet pkt, int port);
    if (pkt.src != cfg.hub_node) report($sformatf("source %02h in %s", pkt.src, pkt.describe()));
    if (pkt.ptype == PKT_ACK) begin
      take_ack(pkt, port);
      return;
    end
    if (keep_copies) begin
      copies.push_back(pkt);
      copy_done.push_back(cycle);
    end
    check_wire_copy(pkt);
    if (hold_port == port && cycle < hold_until) begin
      held.push_back(pkt);
      held_port.push_back(port);
      if (cov != null) cov.sample_fault(FAULT_DELAY, port);
      return;
    end
    if (blackhole) begin
      if (cov != null) cov.sample_fault(FAULT_RX_DROP, port);
      return;
    end
    if (lose_copy.exists(pkt.seq) && lose_copy[pkt.seq] != 0) begin
      lose_copy[pkt.seq]--;
      $display("[%0d] peer %02h: copy lost on port %0d: %s", cycle, node, port, pkt.describe());
      if (cov != null) cov.sample_fault(FAULT_RX_DROP, port);
      return;
    end
    if (pkt.sync && drop_sync != 0) begin
      drop_sync--;
      $display("[%0d] peer %02h: sync packet dropped: %s", cycle, node, pkt.describe());
      if (cov != null) cov.sample_fault(FAULT_RX_DROP, port);
      return;
    end
    if ($urandom_range(99) < cfg.fault_rx_drop_percent) begin
      if (cov != null) cov.sample_fault(FAULT_RX_DROP, port);
      return;
    end
    sequence_rx(pkt, port);
  endfunction

  // Number read responses apart from the voted packets, whose numbers follow the voted order
  function int take_ordinal(qtm_packet hdr);
    if (hdr.ptype == PKT_READ_RSP) return next_rsp_ordinal++;
    return next_ordinal++;
  endfunction

  // A packet of ours starts on a transmit channel: new packets start in sequence order.
  // Order is taken at the first beat, because a packet stuck on a stalled port completes
  // after later packets that leave on the other port.
  function void note_start(qtm_packet hdr);
    bit [IncWidth+SeqWidth-1:0] key = {hdr.inc, hdr.seq};
    if (hdr.ptype == PKT_ACK) return;
    note_copy_start(hdr);
    if (wire_ordinal.exists(key)) return;
    if (wire_seen && hdr.inc != wire_inc && !newer(hdr.inc, wire_inc)) begin
      report($sformatf("packet of incarnation %0d after incarnation %0d started: %s", hdr.inc, wire_inc,
                       hdr.describe()));
      wire_ordinal[key] = take_ordinal(hdr);
      return;
    end
    if (!wire_seen || hdr.inc != wire_inc) begin
      if (!hdr.sync) report($sformatf("first packet of incarnation %0d has no sync flag: %s", hdr.inc,
                                      hdr.describe()));
      if (hdr.seq != 0) report($sformatf("incarnation %0d starts at sequence %0d: %s", hdr.inc, hdr.seq,
                                         hdr.describe()));
      if (wire_seen && hdr.inc != wire_inc + 8'd1)
        report($sformatf("incarnation %0d after %0d, expected one more", hdr.inc, wire_inc));
      if (!wire_seen && hdr.inc != cfg.inc_base)
        report($sformatf("first incarnation %0d, expected the base %0d", hdr.inc, cfg.inc_base));
      wire_seen = 1;
      wire_inc = hdr.inc;
      resets_taken = 0;
      wire_max = hdr.seq;
      wire_sync_acked = 0;
      wire_sync_seq = hdr.seq;
      wire_ordinal[key] = take_ordinal(hdr);
      return;
    end
    if (hdr.seq != wire_max + 1)
      report($sformatf("new sequence %0d started after %0d: %s", hdr.seq, wire_max, hdr.describe()));
    if (!wire_sync_acked)
      report($sformatf("%s started before the sync packet %0d was acknowledged", hdr.describe(), wire_sync_seq));
    if (hdr.sync) report($sformatf("sync flag on a later packet: %s", hdr.describe()));
    wire_max = hdr.seq;
    wire_ordinal[key] = take_ordinal(hdr);
  endfunction

  // Every start of a packet of ours, first or resent. A resend must not overtake an older packet that
  // is still unacknowledged and was last sent before this packet's previous copy.
  function void note_copy_start(qtm_packet hdr);
    bit [IncWidth+SeqWidth-1:0] key = {hdr.inc, hdr.seq};
    string why;
    if (hdr.first_cycle == 0) hdr.first_cycle = cycle;
    starts.push_back(hdr);
    if (!first_hdr.exists(key)) begin
      first_hdr[key] = hdr;
      if (hdr.ptype == PKT_READ_RSP && sb != null) rsp_req[key] = sb.reads.answered(index, hdr);
    end
    why = after_failure(hdr);
    if (why != "") begin
      late_starts++;
      report($sformatf("%s started on port %0d at %0d, after %s", hdr.describe(), hdr.port, hdr.first_cycle, why));
    end
    if (last_start.exists(key) && check_resend_order) begin
      foreach (last_start[older]) begin
        if (older[SeqWidth+:IncWidth] != hdr.inc || older[SeqWidth-1:0] >= hdr.seq) continue;
        if (ack_reached.exists(older) || last_start[older] >= last_start[key]) continue;
        overtakes++;
        report($sformatf("resend of seq %0d on port %0d overtakes seq %0d, unacknowledged and last sent at %0d",
                         hdr.seq, hdr.port, older[SeqWidth-1:0], last_start[older]));
        break;
      end
    end
    if (!last_start.exists(key) || last_start[key] != cycle) last_start[key] = cycle;
  endfunction

  // A complete packet: the first copy goes to the scoreboard, a resend must match it
  function void check_wire_copy(qtm_packet pkt);
    bit [IncWidth+SeqWidth-1:0] key = {pkt.inc, pkt.seq};
    if (!wire_ordinal.exists(key)) note_start(pkt);
    if (wire_first.exists(key)) begin
      // A replayed READ_RSP is fetched again, so its data or error flag may differ from the first copy
      if (!pkt.same_content(wire_first[key]) && pkt.ptype != PKT_READ_RSP)
        report($sformatf("resend differs: %s, first %s", pkt.describe(), wire_first[key].describe()));
      $display("[%0d] peer %02h: resend on port %0d: %s", cycle, node, pkt.port, pkt.describe());
      if (sb != null) sb.hub_packet(index, pkt, 0, wire_ordinal[key]);
      return;
    end
    wire_first[key] = pkt;
    if (sb != null) sb.hub_packet(index, pkt, 1, wire_ordinal[key]);
  endfunction

  // Forget what was seen on the wire, as after a reset of the hub
  function void restart_wire();
    wire_seen = 0;
    resets_taken = 0;
    fail_at.delete();
    fail_from.delete();
    fail_inc.delete();
    fail_by_ack.delete();
    fail_key.delete();
    fail_cause.delete();
    first_hdr.delete();
    rsp_req.delete();
    ack_taken.delete();
    wire_ordinal.delete();
    wire_first.delete();
    next_ordinal = 0;
    next_rsp_ordinal = 0;
  endfunction

  function bit newer(bit [IncWidth-1:0] a, bit [IncWidth-1:0] b);
    bit [IncWidth-1:0] diff = a - b;
    return diff != 0 && diff < 128;
  endfunction

  function void sequence_rx(qtm_packet pkt, int port);
    bit [SeqWidth-1:0] behind;
    if (pkt.sync && (!rx_synced || newer(pkt.inc, rx_inc))) begin
      rx_synced = 1;
      rx_inc = pkt.inc;
      rx_expected = pkt.seq;
    end
    if (!rx_synced || pkt.inc != rx_inc) begin
      resyncs_sent++;
      if (!allow_resync) report($sformatf("had to answer RESYNC to %s", pkt.describe()));
      send_ack(pkt, port, ACK_RESYNC);
      return;
    end
    behind = rx_expected - pkt.seq;
    if (pkt.seq == rx_expected) begin
      rx_expected++;
      delivered++;
      deliver(pkt);
      send_ack(pkt, port, ACK_OK);
    end else if (behind != 0 && behind <= 16'd32768) begin
      duplicates++;
      send_ack(pkt, port, ACK_OK);
    end else begin
      out_of_window++;
    end
  endfunction

  function void deliver(qtm_packet pkt);
    if (sb != null) sb.hub_delivered(index, pkt);
    case (pkt.ptype)
      PKT_WRITE: foreach (pkt.payload[i]) mem[pkt.addr+i] = pkt.payload[i];
      PKT_READ_REQ: begin
        qtm_packet rsp = new();
        rsp_mode_e mode = rsp_modes.size() != 0 ? rsp_modes.pop_front() : RSP_NORMAL;
        rsp.dst = cfg.hub_node;
        rsp.src = node;
        rsp.ptype = PKT_READ_RSP;
        rsp.len = pkt.len;
        rsp.addr = 0;
        rsp.addr[15:0] = pkt.seq;
        rsp.addr[RspTagLsb+:TagWidth] = pkt.tag;
        for (int i = 0; i < pkt.len; i++) rsp.payload.push_back(peek(pkt.addr + i));
        case (mode)
          RSP_ERROR: begin
            rsp.addr[RspErrBit] = 1;
            rsp.len = 0;
            rsp.payload.delete();
          end
          RSP_LONG: begin
            rsp.len = pkt.len + 1;
            rsp.payload.push_back(8'h5a);
          end
          default: ;
        endcase
        $display("[%0d] peer %02h: %s answer to %s", cycle, node, mode.name(), pkt.describe());
        if (mode == RSP_LATE) begin
          late_rsp.push_back(rsp);
          late_until.push_back(cycle + late_delay);
        end else begin
          pending.push_back(rsp);
        end
      end
      PKT_READ_RSP: begin
        string why = after_failure(pkt);
        if (why != "") report($sformatf("failed %s delivered as a good response, after %s", pkt.describe(), why));
      end
      PKT_INTERRUPT: ;
      default: report($sformatf("delivered %s", pkt.describe()));
    endcase
  endfunction

  // Our ACK of a packet, with the given status
  function qtm_packet make_ack(qtm_packet pkt, ack_status_e status);
    qtm_packet ack = new();
    ack.dst = pkt.src;
    ack.src = node;
    ack.ptype = PKT_ACK;
    ack.inc = pkt.inc;
    ack.seq = pkt.seq;
    ack.tag = pkt.tag;
    ack.len = 0;
    ack.addr = 32'(status);
    ack.seal();
    return ack;
  endfunction

  function void send_ack(qtm_packet pkt, int port, ack_status_e status);
    qtm_packet ack = make_ack(pkt, status);
    qtm_beats beats = new();
    byte unsigned bytes[$];
    if (cov != null) cov.sample_ack(0, status, port);
    if (hold_acks && pkt.src == cfg.hub_node) begin
      held_acks.push_back(pkt);
      held_ack_status.push_back(status);
      return;
    end
    if ($urandom_range(99) < cfg.fault_ack_drop_percent) return;
    if (pkt.ptype != PKT_ACK && pkt.src == cfg.hub_node && lose_ack.exists(pkt.seq) && lose_ack[pkt.seq] != 0) begin
      lose_ack[pkt.seq]--;
      $display("[%0d] peer %02h: ACK of %s lost", cycle, node, pkt.describe());
      return;
    end
    if (pkt.ptype == PKT_READ_RSP && drop_rsp_acks != 0) begin
      drop_rsp_acks--;
      $display("[%0d] peer %02h: ACK of %s lost", cycle, node, pkt.describe());
      return;
    end
    ack.wire_bytes(bytes);
    beats.from_bytes(bytes);
    beats.pkt = ack;
    beats.peer = index;
    if (ack_delay != 0) hold_ack(beats, port);
    else fabric.to_hub(port, beats, 1);
    for (int i = 1; i < ack_copies; i++) begin
      qtm_beats copy = new();
      copy.from_bytes(bytes);
      copy.pkt = ack;
      copy.peer = index;
      if (ack_delay != 0) hold_ack(copy, port);
      else fabric.to_hub(port, copy, 1);
    end
  endfunction

  function void hold_ack(qtm_beats beats, int port);
    beats.port = port;
    acks_held.push_back(beats);
    acks_held_until.push_back(cycle + ack_delay);
  endfunction

  // Send an ACK of one of the hub's packets on a port and with a status of the test's choice, past every
  // fault knob
  function qtm_beats send_ack_as(qtm_packet pkt, int port, ack_status_e status);
    qtm_packet ack = make_ack(pkt, status);
    qtm_beats beats = new();
    byte unsigned bytes[$];
    if (cov != null) cov.sample_ack(0, status, port);
    ack.wire_bytes(bytes);
    beats.from_bytes(bytes);
    beats.pkt = ack;
    beats.peer = index;
    beats.note = "scripted";
    fabric.to_hub(port, beats, 0);
    return beats;
  endfunction

  // Our ACK reached the hub
  function void ack_delivered(qtm_packet ack);
    note_ack_taken(ack);
    if (ack.addr[1:0] == ACK_OK && !ack_reached.exists({ack.inc, ack.seq})) ack_reached[{ack.inc, ack.seq}] = cycle;
    if (wire_seen && ack.inc == wire_inc && ack.seq == wire_sync_seq && ack.addr[1:0] == ACK_OK)
      wire_sync_acked = 1;
  endfunction

  // Failure points ------------------------------------------------------------

  // Incarnation of the hub's stream to us, counting the resets taken since its first packet
  function bit [IncWidth-1:0] current_inc();
    return (wire_seen ? wire_inc : cfg.inc_base) + IncWidth'(resets_taken);
  endfunction

  function void add_failure(longint at, longint from, bit [IncWidth-1:0] inc, bit by_ack,
                            bit [IncWidth+SeqWidth-1:0] key, string cause);
    fail_at.push_back(at);
    fail_from.push_back(from);
    fail_inc.push_back(inc);
    fail_by_ack.push_back(by_ack);
    fail_key.push_back(key);
    fail_cause.push_back(cause);
    $display("[%0d] peer %02h: incarnation %0d of the hub's stream fails at %0d (%s)", cycle, node, inc, at, cause);
  endfunction

  // Software reset of our destination, taken by the hub at the given cycle
  function void dest_reset(longint at);
    add_failure(at, at, current_inc(), 0, '0, "DEST_CMD reset");
    resets_taken++;
  endfunction

  // An ACK of ours that the hub took. The first ACK that matches a packet the hub sent before it is
  // applied, and DENIED or RESYNC then takes the destination down. Every later ACK of the packet is
  // stale, and so is one for an incarnation that has already failed.
  function void note_ack_taken(qtm_packet ack);
    bit [IncWidth+SeqWidth-1:0] key = {ack.inc, ack.seq};
    ack_status_e status = ack_status_e'(ack.addr[1:0]);
    if (ack.src != node || ack.dst != cfg.hub_node || !first_hdr.exists(key)) return;
    if (first_hdr[key].first_cycle >= cycle || first_hdr[key].tag != ack.tag) return;
    if (ack_taken.exists(key)) begin
      // Two ACKs of one packet in one cycle are applied in either order, so an ACK OK may come first
      if (ack_taken[key] == cycle && status == ACK_OK) begin
        for (int i = fail_at.size() - 1; i >= 0; i--) begin
          if (!fail_by_ack[i] || fail_key[i] != key || fail_from[i] != cycle) continue;
          $display("[%0d] peer %02h: failure of incarnation %0d withdrawn, an ACK OK came in the same cycle", cycle,
                   node, fail_inc[i]);
          fail_at.delete(i);
          fail_from.delete(i);
          fail_inc.delete(i);
          fail_by_ack.delete(i);
          fail_key.delete(i);
          fail_cause.delete(i);
        end
      end
      return;
    end
    ack_taken[key] = cycle;
    if (status inside {ACK_DENIED, ACK_RESYNC} && ack.inc == current_inc())
      add_failure(cycle + DownAllowance, cycle, ack.inc, 1, key, $sformatf("%s of seq %0d taken at %0d",
                                                                          status.name(), ack.seq, cycle));
  endfunction

  // Why a packet of the hub's that started at hdr.first_cycle should not have: it belongs to an
  // incarnation that had failed by then, or it is a copy of a READ_RSP that failed. Empty if it may start.
  function string after_failure(qtm_packet hdr);
    qtm_read_req req;
    bit [IncWidth+SeqWidth-1:0] own = {hdr.inc, hdr.seq};
    foreach (fail_at[i])
      if (hdr.first_cycle > fail_at[i] && !newer(hdr.inc, fail_inc[i]))
        return $sformatf("incarnation %0d failed at %0d (%s)", fail_inc[i], fail_at[i], fail_cause[i]);
    if (hdr.ptype != PKT_READ_RSP || sb == null || fail_at.size() == 0) return "";
    req = sb.reads.answered(index, hdr);
    if (req == null) return "";

    // Another copy of the response, under a newer incarnation
    foreach (rsp_req[key]) begin
      qtm_packet old = first_hdr[key];
      if (key == own || rsp_req[key] != req || old.addr[RspTagLsb+TagWidth-1:0] != hdr.addr[RspTagLsb+TagWidth-1:0])
        continue;
      foreach (fail_at[i]) begin
        if (hdr.first_cycle <= fail_at[i] || newer(old.inc, fail_inc[i]) || old.first_cycle > fail_from[i]) continue;
        if (ack_reached.exists(key) && ack_reached[key] <= fail_from[i]) continue;
        return $sformatf("%s failed at %0d (%s)", old.describe(), fail_at[i], fail_cause[i]);
      end
    end
    return "";
  endfunction

  function void failure_summary();
    if (fail_at.size() != 0 || late_starts != 0)
      $display("peer %02h: %0d failure points of the hub's stream, %0d packets started after one", node, fail_at.size(),
               late_starts);
  endfunction

  function bit idle();
    return pending.size() == 0 && outstanding.size() == 0 && late_rsp.size() == 0 && acks_held.size() == 0;
  endfunction
endclass

// Routes packets between the streams and the peers
class qtm_fabric;
  qtm_env_cfg cfg;
  qtm_peer peers[];
  qtm_stream_sink sinks[NumPorts];
  qtm_stream_source sources[NumPorts];
  qtm_coverage cov;
  int errors;
  int bad_after_cut;

  // With log_acks set, every ACK that the hub took from a receive channel, and the cycle of its beat
  bit log_acks;
  qtm_beats acks_taken[$];
  longint acks_taken_cycle[$];

  function new(qtm_env_cfg cfg, qtm_coverage cov);
    this.cfg = cfg;
    this.cov = cov;
  endfunction

  function void report(string text);
    $error("fabric: %s", text);
    errors++;
  endfunction

  function void to_hub(int port, qtm_beats beats, bit urgent);
    beats.port = port;
    if (urgent) sources[port].push_front(beats);
    else sources[port].push(beats);
  endfunction

  // DEST_CMD reset of a node, taken by the hub at the given cycle
  function void dest_reset(bit [NodeWidth-1:0] node, longint at);
    foreach (peers[i]) if (peers[i].node == node) peers[i].dest_reset(at);
  endfunction

  function void sent_to_hub(int port, qtm_beats beats);
    if (log_acks && beats.pkt != null && beats.pkt.ptype == PKT_ACK) begin
      acks_taken.push_back(beats);
      acks_taken_cycle.push_back(cycle);
    end
    if (beats.pkt != null && beats.peer >= 0 && beats.pkt.ptype == PKT_ACK) peers[beats.peer].ack_delivered(beats.pkt);
  endfunction

  // First beat of a packet from the hub: the header is complete in it
  function void started(int port, bit [FabDataWidth-1:0] beat);
    qtm_packet hdr = new();
    bit [15:0] len_tag = beat[63:48];
    hdr.dst = beat[7:0];
    hdr.src = beat[15:8];
    hdr.ptype = pkt_type_e'(beat[18:16]);
    hdr.sync = beat[19];
    hdr.inc = beat[31:24];
    hdr.seq = beat[47:32];
    hdr.len = len_tag[15:6];
    hdr.tag = len_tag[5:0];
    hdr.addr = beat[95:64];
    hdr.port = port;
    if (cfg.verbose) $display("[%0d] port %0d starts %s", cycle, port, hdr.describe());
    foreach (peers[i]) if (peers[i].node == hdr.dst) peers[i].note_start(hdr);
  endfunction

  function void from_hub(int port, const ref byte unsigned bytes[$], longint first_cycle);
    qtm_packet pkt = new();
    string fault = pkt.parse(bytes);
    pkt.port = port;
    pkt.first_cycle = first_cycle;
    if (fault != "") begin
      // A packet cut by our own reset or a halt is expected to be malformed
      if (sinks[port].truncated) begin
        sinks[port].truncated = 0;
        bad_after_cut++;
        $display("[%0d] port %0d transmit: malformed packet after a cut: %s", cycle, port, fault);
        return;
      end
      report($sformatf("port %0d: %s", port, fault));
      return;
    end
    sinks[port].truncated = 0;
    if (cov != null) cov.sample_hub_packet(pkt);
    foreach (peers[i]) begin
      if (peers[i].node == pkt.dst) begin
        peers[i].receive(pkt, port);
        return;
      end
    end
    report($sformatf("port %0d: packet for no node: %s", port, pkt.describe()));
  endfunction
endclass
