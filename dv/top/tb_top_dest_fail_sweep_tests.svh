// Destination failures with packets waiting at a held port

localparam int unsigned SweepAckTimeout = 3000;
localparam int unsigned SweepRetryTimeout = 2000;
localparam int unsigned SweepStallLimit = 500000;

// Give the hub 50 cycles to act on an ACK DENIED or RESYNC it has taken. The specification gives no
// such figure, so a packet that starts within this many cycles of the ACK is not counted as a fault.
localparam int unsigned SweepAllowance = 50;

// Latest run-out of a timeout after a last beat
function automatic int unsigned sweep_run_out(int unsigned timeout);
  return 9 * (timeout / 8 + 1);
endfunction

typedef enum int {
  SWEEP_RSP,
  SWEEP_FETCH,
  SWEEP_PIO,
  SWEEP_RESEND_WRITE,
  SWEEP_RESEND_RSP,
  SWEEP_REBIND
} sweep_state_e;

typedef enum int {
  SWEEP_RESET,
  SWEEP_DENIED,
  SWEEP_RESYNC,
  SWEEP_RETRY
} sweep_cause_e;

// One destination, the state its packets wait in and how it fails
class qtm_sweep_phase;
  string name;
  sweep_state_e state;
  sweep_cause_e cause;
  int peer;
  bit rsp_head;
  int rsps;
  bit pio_write;
  bit pio_irq;
  bit pio_read;
  int first_op;
  int victim_op = -1;
  int write_op = -1;
  int irq_op = -1;
  int read_op = -1;
  int follow_op;

  function string describe();
    string pio = "";
    if (pio_write) pio = {pio, " WRITE"};
    if (pio_irq) pio = {pio, " INTERRUPT"};
    if (pio_read) pio = {pio, " READ_REQ"};
    return $sformatf("%s: peer %0d, %s by %s, %0d READ_RSPs%s, head %s%s", name, peer, state.name(), cause.name(),
                     rsps, pio != "" ? {", PIO", pio} : "", rsp_head ? "READ_RSP" : "ACK",
                     victim_op >= 0 ? $sformatf(", victim op %0d", victim_op) : "");
  endfunction
endclass

// Packets on each transmit channel: header beat, first valid cycle and last beat cycle
bit [FabDataWidth-1:0] sweep_head[NumPorts][$];
longint sweep_first[NumPorts][$];
longint sweep_last[NumPorts][$];

// Incarnation each node's packets carry now
bit [IncWidth-1:0] sweep_inc[NumPorts];
string sweep_failing[$];
int sweep_faults;

task automatic sweep_watch(int port);
  virtual qtm_tb_stream_if vif = env.fabric.sinks[port].vif;
  bit open = 0;
  forever begin
    @(posedge clk_i);
    if (!rst_n) begin
      open = 0;
      continue;
    end
    if (vif.tvalid && !open) begin
      open = 1;
      sweep_head[port].push_back(vif.tdata);
      sweep_first[port].push_back(cycle);
      sweep_last[port].push_back(-1);
    end
    if (vif.tvalid && vif.tready && vif.tlast && open) begin
      sweep_last[port][sweep_last[port].size()-1] = cycle;
      open = 0;
    end
  end
endtask

function automatic string sweep_head_text(bit [FabDataWidth-1:0] beat);
  bit [15:0] len_tag = beat[63:48];
  return $sformatf("%s %02h->%02h inc %0d seq %0d%s tag %02h len %0d addr %08h", pkt_type_e'(beat[18:16]),
                   beat[15:8], beat[7:0], beat[31:24], beat[47:32], beat[19] ? " sync" : "", len_tag[5:0],
                   len_tag[15:6], beat[95:64]);
endfunction

// Hold tready low from a packet boundary; returns the index the next packet on the port will take
task automatic sweep_hold(int port, output int mark);
  while (env.fabric.sinks[port].vif.tvalid || env.fabric.sinks[port].in_packet) @(posedge clk_i);
  env.fabric.sinks[port].stall_burst = 32'h3fff_ffff;
  mark = sweep_first[port].size();
  $display("[%0d] %s: port %0d held", cycle, test_name, port);
endtask

// Wait until a packet waits at the held port; returns its index or -1
task automatic sweep_wait_head(int port, int mark, output int head);
  longint deadline = cycle + 3000;
  head = -1;
  while (head < 0 && cycle < deadline) begin
    @(posedge clk_i);
    for (int i = mark; i < sweep_first[port].size(); i++) if (sweep_last[port][i] < 0 && head < 0) head = i;
  end
  if (head >= 0)
    $display("[%0d] %s: port %0d holds %s, valid from %0d", cycle, test_name, port,
             sweep_head_text(sweep_head[port][head]), sweep_first[port][head]);
endtask

// Send one packet from a peer on a chosen port, past the port choice of the model
function automatic qtm_packet sweep_send(int peer, int port, pkt_type_e ptype, int unsigned len);
  qtm_peer node = env.fabric.peers[peer];
  bit [FabKeepWidth-1:0] shape[$];
  int unsigned offset = aligned_page_offset(len);
  int bytes = HeaderBytes + CrcBytes + (ptype == PKT_WRITE ? len : 0);
  if (ptype == PKT_WRITE) begin
    byte unsigned data[$];
    for (int b = 0; b < len; b++) data.push_back(8'($urandom()));
    node.queue_write(cfg.in_window[peer], offset, data);
  end else begin
    node.queue_other(ptype, cfg.in_window[peer], offset, len);
  end
  for (int b = 0; b < bytes; b += FabKeepWidth)
    shape.push_back(bytes - b >= FabKeepWidth ? '1 : FabKeepWidth'((1 << (bytes - b)) - 1));
  if (node.pending.size() != 1) fail($sformatf("peer %0d had %0d packets pending", peer, node.pending.size() - 1));
  node.launch_shaped(port, shape);
  return node.outstanding[$].pkt;
endfunction

// Wait until the hub has acknowledged every packet of a peer
task automatic sweep_wait_acked(int peer, string what);
  longint deadline = cycle + 4000;
  while ((env.fabric.peers[peer].outstanding.size() != 0 || env.fabric.peers[peer].pending.size() != 0) &&
         cycle < deadline)
    @(posedge clk_i);
  if (env.fabric.peers[peer].outstanding.size() != 0) fail($sformatf("%s: the hub did not acknowledge peer %0d", what,
                                                                     peer));
endtask

// Wait until the hub has acknowledged one packet of a peer
task automatic sweep_wait_taken(int peer, qtm_packet pkt, string what);
  longint deadline = cycle + 4000;
  bit open = 1;
  while (open && cycle < deadline) begin
    @(posedge clk_i);
    open = 0;
    foreach (env.fabric.peers[peer].outstanding[i]) if (env.fabric.peers[peer].outstanding[i].pkt == pkt) open = 1;
  end
  if (open) fail($sformatf("%s: the hub did not acknowledge %s", what, pkt.describe()));
endtask

// Release the program up to an op and wait until every slice has presented it
task automatic sweep_run_to(int upto, int unsigned settle);
  longint deadline = cycle + 5000;
  bit behind;
  foreach (env.slices[s]) env.slices[s].hold_before = upto;
  do begin
    @(posedge clk_i);
    behind = 0;
    foreach (env.slices[s]) begin
      if (env.slices[s].results.size() < upto) behind = 1;
      else if (env.slices[s].results[upto-1].op.is_write() && !env.slices[s].results[upto-1].done) behind = 1;
    end
  end while (behind && cycle < deadline);
  if (behind) fail($sformatf("the slices did not present op %0d", upto - 1));
  repeat (settle) @(posedge clk_i);
endtask

// Wait until a copy of a packet of the hub reaches a peer after a mark; returns its index or -1
task automatic sweep_wait_copy(qtm_peer peer, int mark, pkt_type_e ptype, int unsigned limit, output int found);
  longint deadline = cycle + limit;
  found = -1;
  while (found < 0 && cycle < deadline) begin
    @(posedge clk_i);
    for (int i = mark; i < peer.copies.size(); i++) if (peer.copies[i].ptype == ptype && found < 0) found = i;
  end
endtask

// Write the retry settings of the hub
task automatic sweep_retry_settings(int unsigned timeout, int unsigned same, int unsigned other);
  bit [ApbDataWidth-1:0] value = 0;
  env.apb.write(qtm_reg_pkg::RegAckTimeout, timeout);
  value[qtm_reg_pkg::RetryLimitsSameLsb+:4] = 4'(same);
  value[qtm_reg_pkg::RetryLimitsOtherLsb+:4] = 4'(other);
  env.apb.write(qtm_reg_pkg::RegRetryLimits, value);
endtask

// Ring entries of destination-down events for a node, in slice 0's copy of the ring at its reset place
function automatic int sweep_down_entries(bit [NodeWidth-1:0] node);
  int count = 0;
  for (int i = 0; i < qtm_reg_pkg::RingSizeReset; i++) begin
    logic [127:0] entry;
    if (!read_bytes(0, MemAddrWidth'(16 * i), 16, entry)) break;
    if (entry[8*14+:16] != 16'(i)) break;
    if (entry[8*8+:8] == 8'd2 && entry[8*10+:16] == 16'(EVT_DEST_DOWN) && entry[7:0] == node) count++;
  end
  return count;
endfunction

// Wait until no packet to a peer has started or ended for a quiet spell
task automatic sweep_settle(qtm_peer peer, int unsigned quiet);
  int starts = -1;
  int done = -1;
  longint last = cycle;
  longint deadline = cycle + 20 * quiet;
  while (cycle - last < quiet && cycle < deadline) begin
    @(posedge clk_i);
    if (peer.starts.size() != starts || peer.copies.size() != done) last = cycle;
    starts = peer.starts.size();
    done = peer.copies.size();
  end
  if (cycle - last < quiet) fail($sformatf("traffic to %02h never settled", peer.node));
endtask

// Report one packet that started after the failure of its destination
function automatic void sweep_fault(qtm_sweep_phase phase, qtm_packet hdr, longint failed_at, string why);
  string text = $sformatf("%s: %s started on port %0d at %0d, %0d cycles after the failure at %0d, %s", phase.name,
                          hdr.describe(), hdr.port, hdr.first_cycle, hdr.first_cycle - failed_at, failed_at, why);
  if (hdr.ptype == PKT_READ_RSP)
    text = {text, $sformatf(" (answers seq %0d tag %0d)", hdr.addr[SeqWidth-1:0], hdr.addr[RspTagLsb+:TagWidth])};
  sweep_faults++;
  fail(text);
endfunction

// Fail the phase's packets in the scoreboards: a packet that never started leaves the voted list and
// one that started may still arrive once. A read whose response never started is returned in waiting,
// because it can still be answered in the next incarnation.
function automatic void sweep_book_failed(qtm_sweep_phase phase, int req_mark, longint failed_at,
                                          ref int waiting[$]);
  int ops[$];
  int drop[$];
  if (phase.victim_op >= 0) ops.push_back(phase.victim_op);
  if (phase.write_op >= 0) ops.push_back(phase.write_op);
  if (phase.irq_op >= 0) ops.push_back(phase.irq_op);
  if (phase.read_op >= 0) ops.push_back(phase.read_op);
  foreach (ops[k]) begin
    int at = -1;
    foreach (env.ref_model.packet_op[phase.peer][j]) if (env.ref_model.packet_op[phase.peer][j] == ops[k]) at = j;
    if (at < 0) continue;
    if (!env.sb.seen_pkts[phase.peer].exists(at)) begin
      drop.push_front(at);
    end else if (env.sb.next_delivery[phase.peer] <= at) begin
      env.sb.expect_failed(phase.peer, at);
      env.sb.allow_late_delivery(phase.peer, at);
    end
  end
  foreach (drop[k]) begin
    env.ref_model.packets[phase.peer].delete(drop[k]);
    env.ref_model.packet_op[phase.peer].delete(drop[k]);
  end
  for (int i = req_mark; i < env.sb.reads.reqs[phase.peer].size(); i++) begin
    qtm_read_req req = env.sb.reads.reqs[phase.peer][i];
    qtm_peer peer = env.fabric.peers[phase.peer];
    bit started = 0;
    if (req.closed) continue;
    foreach (peer.starts[c])
      if (peer.starts[c].ptype == PKT_READ_RSP && peer.starts[c].addr[SeqWidth-1:0] == req.pkt.seq &&
          peer.starts[c].addr[RspTagLsb+:TagWidth] == req.pkt.tag && peer.starts[c].first_cycle <= failed_at)
        started = 1;
    if (!started) waiting.push_back(i);
    req.optional = 1;
    env.sb.reads.close(req);
  end
endfunction

// Packets of the destination that the phase put in the hub
function automatic int sweep_packets(qtm_sweep_phase phase, int req_mark);
  return (phase.victim_op >= 0) + phase.pio_write + phase.pio_irq + phase.pio_read +
      env.sb.reads.reqs[phase.peer].size() - req_mark;
endfunction

// Sort the reads that waited at the failure once traffic has settled. A read whose response started in
// a newer incarnation was answered there and must have arrived once. Every other one failed, and only
// now is the read scoreboard told so.
function automatic void sweep_sort_waiting(qtm_sweep_phase phase, const ref int waiting[$], input int start_mark,
                                           input bit [IncWidth-1:0] old_inc, output int failed,
                                           output int answered);
  qtm_peer peer = env.fabric.peers[phase.peer];
  failed = 0;
  answered = 0;
  foreach (waiting[k]) begin
    qtm_read_req req = env.sb.reads.reqs[phase.peer][waiting[k]];
    qtm_packet first = null;
    int sends = 0;
    for (int i = start_mark; i < peer.starts.size(); i++) begin
      qtm_packet hdr = peer.starts[i];
      if (hdr.ptype != PKT_READ_RSP || !peer.newer(hdr.inc, old_inc)) continue;
      if (env.sb.reads.answered(phase.peer, hdr) != req) continue;
      if (first == null) begin
        first = hdr;
        sends = 1;
      end else if (hdr.inc != first.inc || hdr.seq != first.seq) begin
        sends++;
      end
    end
    if (first == null) begin
      req.failed = 1;
      failed++;
      if (req.delivered != 0)
        fail($sformatf("%s: %s failed and was still delivered %0d times", phase.name, req.describe(), req.delivered));
      continue;
    end
    answered++;
    $display("[%0d] %s: %s: %s answered by %s from %0d", cycle, test_name, phase.name, req.describe(),
             first.describe(), first.first_cycle);
    if (sends > 1)
      fail($sformatf("%s: %s answered %0d times in newer incarnations", phase.name, req.describe(), sends));
    if (req.delivered != 1)
      fail($sformatf("%s: %s answered in incarnation %0d and delivered %0d times", phase.name, req.describe(),
                     first.inc, req.delivered));
  end
endfunction

// Build one waiting state at a held port, fail the destination, let the port go and check
task automatic run_sweep_phase(qtm_sweep_phase phase); /*verilator no_inline_task*/
  qtm_peer peer = env.fabric.peers[phase.peer];
  bit [NodeWidth-1:0] node = peer.node;
  int home = peer.home_port;
  int other = 1 - home;
  int bound = home;
  int start_mark = peer.starts.size();
  int copy_mark = peer.copies.size();
  int req_mark = env.sb.reads.reqs[phase.peer].size();
  int ack_mark = env.fabric.acks_taken.size();
  int errors_before = test_errors + env.errors();
  int unsigned downs_before;
  int unsigned reads_failed_before;
  int unsigned downs_after;
  int unsigned reads_failed_after;
  int entries_before = sweep_down_entries(node);
  int entries_after;
  bit [IncWidth-1:0] old_inc = sweep_inc[phase.peer];
  int hold_mark[NumPorts] = '{-1, -1};
  bit held[NumPorts];
  int head;
  int victim = -1;
  longint victim_done = -1;
  longint failed_at;
  longint recovered;
  longint released;
  longint taken;
  int expected;
  int waiting[$];
  int reads_failed;
  int reads_answered;
  int delivered;
  int found;
  qtm_packet request;

  read_event(EVT_DEST_DOWN, downs_before);
  read_event(EVT_PIO_READ_FAIL, reads_failed_before);
  $display("[%0d] %s: phase %s", cycle, test_name, phase.describe());
  peer.hold_acks = 1;

  // Lose the destination's packets and shorten its timeouts to run out its retries
  if (phase.cause == SWEEP_RETRY) begin
    sweep_retry_settings(SweepRetryTimeout, 1, 1);
    peer.blackhole = 1;
  end

  // Send the packet that the failure or the resend acts on
  if (phase.state == SWEEP_RESEND_RSP) begin
    void'(sweep_send(phase.peer, other, PKT_READ_REQ, $urandom_range(MaxPayloadBytes, 64)));
    sweep_wait_copy(peer, copy_mark, PKT_READ_RSP, 4000, victim);
  end else if (phase.state == SWEEP_RESEND_WRITE && phase.cause == SWEEP_RETRY) begin
    sweep_run_to(phase.irq_op + 1, 0);
    sweep_wait_copy(peer, copy_mark, PKT_WRITE, 4000, victim);
  end else if (phase.victim_op >= 0) begin
    sweep_run_to(phase.victim_op + 1, 0);
    sweep_wait_copy(peer, copy_mark, PKT_WRITE, 4000, victim);
  end
  if (victim >= 0) begin
    victim_done = peer.copy_done[victim];
    $display("[%0d] %s: %s reached %02h at %0d", cycle, test_name, peer.copies[victim].describe(), node, victim_done);
  end else if (phase.victim_op >= 0 || phase.state == SWEEP_RESEND_RSP) begin
    fail($sformatf("%s: the first packet never reached %02h", phase.name, node));
  end

  // Follow the retries until the destination fails over, then hold the new port
  if (phase.cause == SWEEP_RETRY && victim >= 0) begin
    int last_copy = victim;
    for (int copy = 2; copy <= 3; copy++) begin
      int next = -1;
      longint deadline = cycle + 3 * sweep_run_out(SweepRetryTimeout);
      while (next < 0 && cycle < deadline) begin
        @(posedge clk_i);
        for (int i = last_copy + 1; i < peer.copies.size(); i++)
          if (peer.copies[i].seq == peer.copies[victim].seq && next < 0) next = i;
      end
      if (next < 0) begin
        fail($sformatf("%s: copy %0d of the lost write never left", phase.name, copy));
        break;
      end
      last_copy = next;

      // Hold the other port from the last beat of the first packet's copy there, so that the copies
      // of the later packets wait behind it
      if (copy == 2 && phase.state == SWEEP_RESEND_WRITE) begin
        env.fabric.sinks[other].hold_after_node = node;
        env.fabric.sinks[other].hold_after_seq = peer.copies[victim].seq;
        env.fabric.sinks[other].hold_after_cycles = 32'h3fff_ffff;
        hold_mark[other] = sweep_first[other].size();
        held[other] = 1;
      end
      $display("[%0d] %s: copy %0d of seq %0d left on port %0d", cycle, test_name, copy, peer.copies[next].seq,
               peer.copies[next].port);
    end
    bound = peer.copies[last_copy].port;
    victim_done = peer.copy_done[last_copy];
    env.sb.reads.check_port = 0;
    if (bound != other) fail($sformatf("%s: the last copy left on port %0d, not the other port", phase.name, bound));
  end

  // Hold the bound port. A resend must be decided behind the held packet, so hold it before the
  // earliest run-out of the first copy's timeout.
  if (phase.state inside {SWEEP_RESEND_WRITE, SWEEP_RESEND_RSP} && phase.cause != SWEEP_RETRY)
    while (cycle < victim_done + SweepAckTimeout - 300) @(posedge clk_i);
  if (!held[bound]) begin
    sweep_hold(bound, hold_mark[bound]);
    held[bound] = 1;
    if (phase.rsp_head) void'(sweep_send(phase.peer, 1 - bound, PKT_READ_REQ, $urandom_range(MaxPayloadBytes, 64)));
    else void'(sweep_send(phase.peer, bound, PKT_WRITE, $urandom_range(8, 1)));
  end
  sweep_wait_head(bound, hold_mark[bound], head);
  if (head < 0) fail($sformatf("%s: nothing waits at port %0d", phase.name, bound));

  // Queue read responses behind the head
  for (int r = 0; r < phase.rsps; r++) begin
    if (phase.state == SWEEP_FETCH && r == phase.rsps - 1) begin
      int burst_marks[NumSlices];
      longint deadline;
      bit waiting;

      // Keep the last one in slice memory
      repeat (300) @(posedge clk_i);
      foreach (env.mems[s]) begin
        env.mems[s].hold_r = 1;
        burst_marks[s] = env.mems[s].reads.size();
      end
      request = sweep_send(phase.peer, 1 - bound, PKT_READ_REQ, $urandom_range(MaxPayloadBytes, 64));
      deadline = cycle + 2000;
      do begin
        @(posedge clk_i);
        waiting = 0;
        foreach (env.mems[s]) if (env.mems[s].reads.size() == burst_marks[s]) waiting = 1;
      end while (waiting && cycle < deadline);
      if (waiting) fail($sformatf("%s: the last response was never fetched", phase.name));
      else $display("[%0d] %s: last READ_RSP fetched with every R channel held", cycle, test_name);
    end else begin
      request = sweep_send(phase.peer, 1 - bound, PKT_READ_REQ, $urandom_range(MaxPayloadBytes, 64));
    end
    sweep_wait_taken(phase.peer, request, phase.name);
  end
  if (phase.state != SWEEP_FETCH) repeat (300) @(posedge clk_i);

  // Queue PIO packets behind the head
  if (phase.read_op >= 0) sweep_run_to(phase.read_op + 1, 200);
  else if (phase.irq_op >= 0) sweep_run_to(phase.irq_op + 1, 200);
  else if (phase.write_op >= 0) sweep_run_to(phase.write_op + 1, 200);

  // Let the timeout decide the resend behind the head; a response is fetched again meanwhile
  if (phase.state inside {SWEEP_RESEND_WRITE, SWEEP_RESEND_RSP} && phase.cause != SWEEP_RETRY) begin
    while (cycle < victim_done + sweep_run_out(SweepAckTimeout) + 400) @(posedge clk_i);
    if (victim >= 0)
      $display("[%0d] %s: the resend of seq %0d waits behind the head", cycle, test_name, peer.copies[victim].seq);
  end

  // Hold the other port too and rebind the destination to it
  if (phase.state == SWEEP_REBIND) begin
    int other_head;
    sweep_hold(other, hold_mark[other]);
    held[other] = 1;
    void'(sweep_send(phase.peer, other, PKT_WRITE, $urandom_range(8, 1)));
    sweep_wait_head(other, hold_mark[other], other_head);
    if (other_head < 0) fail($sformatf("%s: nothing waits at port %0d", phase.name, other));
    send_dest_cmd(node, other, 0, taken);
    bound = other;
    env.sb.reads.check_port = 0;
    $display("[%0d] %s: %02h rebound to port %0d, BUSY clear at %0d", cycle, test_name, node, other, taken);
    repeat (200) @(posedge clk_i);
  end

  // Fail the destination
  case (phase.cause)
    SWEEP_RESET: begin
      send_dest_cmd(node, bound, 1, taken);
      failed_at = taken;
      recovered = taken;
      $display("[%0d] %s: %02h reset, BUSY clear at %0d", cycle, test_name, node, taken);
    end
    SWEEP_DENIED, SWEEP_RESYNC: begin
      ack_status_e status = phase.cause == SWEEP_DENIED ? ACK_DENIED : ACK_RESYNC;
      qtm_beats beats = peer.send_ack_as(peer.copies[victim >= 0 ? victim : peer.copies.size() - 1], home, status);
      longint deadline = cycle + 2000;
      longint reached = -1;
      while (reached < 0 && cycle < deadline) begin
        @(posedge clk_i);
        reached = stale_taken(beats, ack_mark);
      end
      if (reached < 0) fail($sformatf("%s: the %s never reached the hub", phase.name, status.name()));
      failed_at = reached + SweepAllowance;
      $display("[%0d] %s: ACK %s for seq %0d taken at %0d, failure counted from %0d", cycle, test_name, status.name(),
               beats.pkt.seq, reached, failed_at);
    end
    default: begin
      failed_at = victim_done + sweep_run_out(SweepRetryTimeout) + SweepAllowance;
      while (cycle < failed_at) @(posedge clk_i);
      $display("[%0d] %s: retries of %02h run out by %0d", cycle, test_name, node, failed_at);
    end
  endcase
  while (cycle < failed_at) @(posedge clk_i);
  expected = sweep_packets(phase, req_mark);
  sweep_book_failed(phase, req_mark, failed_at, waiting);
  peer.hold_acks = 0;
  peer.held_acks.delete();
  peer.held_ack_status.delete();

  // Let the ports go
  repeat (3 * SweepAllowance) @(posedge clk_i);
  foreach (env.mems[s]) env.mems[s].hold_r = 0;
  foreach (held[p]) begin
    env.fabric.sinks[p].hold_after_seq = -1;
    if (held[p]) env.fabric.sinks[p].stall_burst = 0;
  end
  released = cycle;
  $display("[%0d] %s: ports let go", cycle, test_name);

  // Reset the destination that went down, and bind it home again. Wait first, so that a packet that
  // leaves while the destination is down, or a response fetched meanwhile, is seen as such.
  if (phase.cause != SWEEP_RESET) begin
    repeat (300) @(posedge clk_i);
    send_dest_cmd(node, bound, 1, recovered);
    $display("[%0d] %s: %02h reset after going down, BUSY clear at %0d", cycle, test_name, node, recovered);
  end
  if (bound != home) begin
    send_dest_cmd(node, home, 0, taken);
    $display("[%0d] %s: %02h bound to port %0d again, BUSY clear at %0d", cycle, test_name, node, home, taken);
  end
  if (phase.cause == SWEEP_RETRY) begin
    sweep_retry_settings(SweepAckTimeout, cfg.same_port_retries, cfg.other_port_retries);
    peer.blackhole = 0;
  end
  sweep_inc[phase.peer] = old_inc + 8'd1;
  sweep_settle(peer, sweep_run_out(SweepAckTimeout) + 500);

  // Check the port of read responses again once the destination is home and quiet. The read
  // scoreboard expects them on the home port, and a response of the new incarnation that is sent
  // before the rebind home leaves on the port the destination was bound to then.
  env.sb.reads.check_port = 1;

  // No packet of the old incarnation, and none at all while the destination is down, may start after
  // the failure
  for (int i = start_mark; i < peer.starts.size(); i++) begin
    qtm_packet hdr = peer.starts[i];
    if (hdr.first_cycle <= failed_at) continue;
    if (hdr.inc == old_inc) sweep_fault(phase, hdr, failed_at, "with the old incarnation");
    else if (hdr.first_cycle < recovered) sweep_fault(phase, hdr, failed_at, "while the destination was down");
    else if (hdr.ptype == PKT_READ_RSP) begin
      qtm_read_req req = env.sb.reads.answered(phase.peer, hdr);
      bit was_waiting = 0;
      foreach (waiting[k]) if (req != null && waiting[k] == req.number) was_waiting = 1;
      if (req != null && (req.failed || (req.number >= req_mark && !was_waiting)))
        sweep_fault(phase, hdr, failed_at, "answering a read that failed in the old incarnation");
    end
  end

  // Sort the reads that waited at the failure into failed and answered
  sweep_sort_waiting(phase, waiting, start_mark, old_inc, reads_failed, reads_answered);
  $display("[%0d] %s: %s: %0d reads waited at the failure, %0d failed, %0d answered in the new incarnation", cycle,
           test_name, phase.name, waiting.size(), reads_failed, reads_answered);

  // Every packet waiting at a held port when it let go must end there
  foreach (held[p]) begin
    if (!held[p]) continue;
    for (int i = hold_mark[p]; i < sweep_first[p].size() && sweep_first[p][i] <= released; i++) begin
      if (sweep_last[p][i] < 0)
        fail($sformatf("%s: %s valid on port %0d from %0d never ended", phase.name, sweep_head_text(sweep_head[p][i]),
                       p, sweep_first[p][i]));
      else
        $display("[%0d] %s: %s on port %0d, valid from %0d, ended at %0d", cycle, test_name,
                 sweep_head_text(sweep_head[p][i]), p, sweep_first[p][i], sweep_last[p][i]);
    end
  end

  // Check the counts, the PIO read and the ring
  read_event(EVT_DEST_DOWN, downs_after);
  read_event(EVT_PIO_READ_FAIL, reads_failed_after);
  entries_after = sweep_down_entries(node);
  expected -= reads_answered;
  $display("[%0d] %s: %s: EVT_DEST_DOWN rose by %0d for %0d failed packets, EVT_PIO_READ_FAIL by %0d, %0d ring entries",
           cycle, test_name, phase.name, downs_after - downs_before, expected, reads_failed_after - reads_failed_before,
           entries_after - entries_before);
  if (downs_after - downs_before != expected)
    fail($sformatf("%s: EVT_DEST_DOWN rose by %0d, expected %0d", phase.name, downs_after - downs_before, expected));
  if (reads_failed_after - reads_failed_before != phase.pio_read)
    fail($sformatf("%s: EVT_PIO_READ_FAIL rose by %0d, expected %0d", phase.name,
                   reads_failed_after - reads_failed_before, phase.pio_read));
  if (phase.read_op >= 0)
    foreach (env.slices[s]) begin
      qtm_slice_result result = env.slices[s].results[phase.read_op];
      if (!result.done || result.rresp != RSP_SLVERR)
        fail($sformatf("%s: slice %0d PIO read of %02h answered %0d, expected SLVERR", phase.name, s, node,
                       result.rresp));
    end
  if (entries_after - entries_before != (phase.cause != SWEEP_RESET))
    fail($sformatf("%s: %0d destination-down ring entries for %02h, expected %0d", phase.name,
                   entries_after - entries_before, node, phase.cause != SWEEP_RESET));

  // Traffic to the destination runs again in the new incarnation
  delivered = env.sb.delivered[phase.peer];
  found = env.sb.reads.reqs[phase.peer].size();
  sweep_run_to(phase.follow_op + 1, 0);
  void'(sweep_send(phase.peer, home, PKT_READ_REQ, $urandom_range(MaxPayloadBytes, 1)));
  begin
    longint deadline = cycle + 6000;
    while ((env.sb.delivered[phase.peer] == delivered || !env.sb.reads.reqs[phase.peer][found].closed) &&
           cycle < deadline)
      @(posedge clk_i);
  end
  if (env.sb.delivered[phase.peer] == delivered) fail($sformatf("%s: the write after the reset never arrived",
                                                              phase.name));
  if (env.sb.reads.reqs[phase.peer][found].delivered != 1)
    fail($sformatf("%s: the read after the reset was not answered", phase.name));
  sweep_settle(peer, 600);

  if (test_errors + env.errors() != errors_before) sweep_failing.push_back(phase.name);
  $display("[%0d] %s: phase %s done, %0d errors", cycle, test_name, phase.name,
           test_errors + env.errors() - errors_before);
endtask

// Draw one phase
function automatic qtm_sweep_phase sweep_phase(string name, sweep_state_e state, sweep_cause_e cause);
  qtm_sweep_phase phase = new();
  phase.name = name;
  phase.state = state;
  phase.cause = cause;
  phase.peer = $urandom_range(NumPorts - 1);
  case (state)
    SWEEP_RSP: phase.rsps = 3;
    SWEEP_FETCH: phase.rsps = 2;
    SWEEP_PIO: begin
      phase.pio_write = 1;
      phase.pio_irq = 1;
      phase.pio_read = 1;
    end
    SWEEP_RESEND_WRITE: begin
      phase.rsps = 1;
      phase.pio_write = 1;
    end
    SWEEP_RESEND_RSP: phase.rsps = 1;
    default: begin
      phase.rsps = 2;
      phase.pio_write = 1;
      phase.pio_irq = $urandom_range(1);
    end
  endcase
  if (state inside {SWEEP_RSP, SWEEP_FETCH, SWEEP_REBIND}) phase.rsp_head = $urandom_range(1);
  return phase;
endfunction

// Every waiting state with every way to fail, in random order
function automatic void sweep_plan(ref qtm_sweep_phase phases[$]);
  sweep_cause_e acks[2] = '{SWEEP_DENIED, SWEEP_RESYNC};
  int pick = $urandom_range(1);
  qtm_sweep_phase phase;
  phase = sweep_phase("rsp_reset", SWEEP_RSP, SWEEP_RESET);
  phase.rsp_head = 1;
  phases.push_back(phase);
  phases.push_back(sweep_phase("rsp_denied", SWEEP_RSP, SWEEP_DENIED));
  phases.push_back(sweep_phase("rsp_resync", SWEEP_RSP, SWEEP_RESYNC));
  phases.push_back(sweep_phase("fetch_reset", SWEEP_FETCH, SWEEP_RESET));
  phases.push_back(sweep_phase("fetch_ack", SWEEP_FETCH, acks[pick]));
  phases.push_back(sweep_phase("pio_reset", SWEEP_PIO, SWEEP_RESET));
  phases.push_back(sweep_phase("pio_ack", SWEEP_PIO, acks[1-pick]));
  phases.push_back(sweep_phase("resend_write_reset", SWEEP_RESEND_WRITE, SWEEP_RESET));
  phases.push_back(sweep_phase("resend_write_ack", SWEEP_RESEND_WRITE, acks[pick]));
  phases.push_back(sweep_phase("resend_rsp_reset", SWEEP_RESEND_RSP, SWEEP_RESET));
  phases.push_back(sweep_phase("resend_rsp_ack", SWEEP_RESEND_RSP, acks[1-pick]));
  phases.push_back(sweep_phase("rebind_reset", SWEEP_REBIND, SWEEP_RESET));
  phases.push_back(sweep_phase("rebind_ack", SWEEP_REBIND, acks[pick]));
  phase = sweep_phase("retry_rsp", SWEEP_RSP, SWEEP_RETRY);
  phase.rsp_head = 0;
  phases.push_back(phase);
  phase = sweep_phase("retry_resend", SWEEP_RESEND_WRITE, SWEEP_RETRY);
  phase.rsps = 0;
  phase.pio_irq = 1;
  phases.push_back(phase);
  phase = sweep_phase("retry_pio", SWEEP_PIO, SWEEP_RETRY);
  phase.rsps = 1;
  phases.push_back(phase);

  // Shuffle
  for (int i = phases.size() - 1; i > 0; i--) begin
    int j = $urandom_range(i);
    qtm_sweep_phase swap = phases[i];
    phases[i] = phases[j];
    phases[j] = swap;
  end
endfunction

// Number the program ops of every phase
function automatic int sweep_number(ref qtm_sweep_phase phases[$], input int first);
  int op = first;
  foreach (phases[i]) begin
    qtm_sweep_phase phase = phases[i];
    phase.first_op = op;
    if (phase.state != SWEEP_RESEND_RSP && (phase.cause != SWEEP_RESET || phase.state == SWEEP_RESEND_WRITE))
      phase.victim_op = op++;
    if (phase.pio_write) phase.write_op = op++;
    if (phase.pio_irq) phase.irq_op = op++;
    if (phase.pio_read) phase.read_op = op++;
    phase.follow_op = op++;
  end
  return op;
endfunction

// PIO packets and read responses to one node wait at a held port while the node fails, by software
// reset, ACK DENIED, ACK RESYNC or retries run out
task automatic test_dest_fail_states(); /*verilator no_inline_task*/
  qtm_sweep_phase phases[$];
  int unsigned skews[NumSlices] = '{0, 2, 4};
  int ops;
  int accepted = 0;
  int unsigned refused[2];
  string only;
  longint start;
  cfg.ack_timeout = SweepAckTimeout;
  cfg.link_stall_limit = SweepStallLimit;
  cfg.rx_gap_percent = 0;
  cfg.peer_window = 32;
  cfg.peer_ack_timeout = 40000;
  cfg.mem_read_timeout = 100000;
  cfg.watchdog_cycles = 1500000;
  writes_only();
  sweep_plan(phases);
  if ($value$plusargs("sweep_phase=%s", only)) begin
    qtm_sweep_phase kept[$];
    foreach (phases[i]) if (phases[i].name.substr(0, only.len() - 1) == only) kept.push_back(phases[i]);
    phases = kept;
  end
  ops = sweep_number(phases, NumPorts);

  // Program: a sync write to each node, then the phases' ops
  env.build_program(ops);
  for (int p = 0; p < NumPorts; p++) aim_op(p, p);
  foreach (phases[i]) begin
    qtm_sweep_phase phase = phases[i];
    for (int op = phase.first_op; op <= phase.follow_op; op++) aim_op(op, phase.peer);
    if (phase.irq_op >= 0) begin
      env.plan[phase.irq_op].kind = OP_IRQ;
      env.plan[phase.irq_op].build(cfg);
    end
    if (phase.read_op >= 0) begin
      env.plan[phase.read_op].kind = OP_READ;
      env.plan[phase.read_op].size_log = 3;
      env.plan[phase.read_op].build(cfg);
    end
  end
  env.deal(skews);
  foreach (phases[i])
    if (phases[i].read_op >= 0)
      for (int s = 0; s < NumSlices; s++) env.ref_model.slice_expect[s][phases[i].read_op] = EXP_SLVERR;
  foreach (env.slices[s]) begin
    env.slices[s].eager = 1;
    env.slices[s].hold_before = NumPorts;
    foreach (env.slices[s].pause[i]) env.slices[s].pause[i] = i == 0 ? skews[s] : 0;
  end
  foreach (env.fabric.sources[p]) begin
    env.fabric.sources[p].gap_percent = 0;
    env.fabric.sources[p].back_to_back = 1;
  end
  env.fabric.log_acks = 1;
  foreach (env.fabric.peers[p]) env.fabric.peers[p].keep_copies = 1;
  foreach (sweep_inc[p]) sweep_inc[p] = cfg.inc_base;
  $display("%s: %0d phases in this order:", test_name, phases.size());
  foreach (phases[i]) $display("%s:   %s", test_name, phases[i].describe());
  bring_up();

  // Fork the watchers without a loop, because Verilator gave both forks of a loop the last port
  fork
    sweep_watch(0);
    sweep_watch(1);
  join_none

  fork
    env.run_slices();
    begin
      // Start both streams in each direction
      for (int p = 0; p < NumPorts; p++) begin
        byte unsigned data[$];
        data.push_back(8'($urandom()));
        env.fabric.peers[p].queue_write(cfg.in_window[p], 'h10, data);
      end
      start = cycle;
      while ((env.sb.delivered[0] == 0 || env.sb.delivered[1] == 0) && cycle - start < 4000) @(posedge clk_i);
      for (int p = 0; p < NumPorts; p++) sweep_wait_acked(p, "start");
      repeat (500) @(posedge clk_i);
      foreach (phases[i]) run_sweep_phase(phases[i]);

      // The failed responses left their slots: 32 reads must be open at once again
      read_event(EVT_NO_RESOURCE, refused[0]);
      read_event(EVT_RX_DROP, refused[1]);
      // Let the peers send again what the hub drops for want of room in its receive queues
      cfg.peer_ack_timeout = 1500;
      foreach (env.slices[s]) env.slices[s].hold_before = -1;
      foreach (env.mems[s]) env.mems[s].hold_r = 1;
      for (int p = 0; p < NumPorts; p++)
        for (int i = 0; i < NumSlots / NumPorts; i++) queue_read(p, aligned_page_offset(MaxPayloadBytes), MaxPayloadBytes);
      start = cycle;
      while (accepted < NumSlots && cycle - start < 30000) begin
        repeat (10) @(posedge clk_i);
        accepted = reads_accepted_open();
      end
      begin
        int unsigned count[2];
        read_event(EVT_NO_RESOURCE, count[0]);
        read_event(EVT_RX_DROP, count[1]);
        $display("[%0d] %s: %0d of %0d reads open with every R channel held, EVT_NO_RESOURCE rose by %0d, EVT_RX_DROP by %0d",
                 cycle, test_name, accepted, NumSlots, count[0] - refused[0], count[1] - refused[1]);
      end
      if (accepted < NumSlots) fail($sformatf("only %0d of %0d reads were open at once", accepted, NumSlots));
      foreach (env.mems[s]) env.mems[s].hold_r = 0;
      wait_reads();
    end
  join
  env.wait_quiet();

  $display("[%0d] %s: %0d packets started after their destination failed", cycle, test_name, sweep_faults);
  if (sweep_failing.size() == 0) $display("[%0d] %s: every phase met the specification", cycle, test_name);
  foreach (sweep_failing[i]) $display("[%0d] %s: phase %s failed", cycle, test_name, sweep_failing[i]);
  expect_event(EVT_CRC, 0, 0);
  expect_event(EVT_MALFORMED, 0, 0);
  expect_event(EVT_BAD_DST, 0, 0);
  expect_event(EVT_LINK_STALL, 0, 0);
  finish_test();
endtask

// Run the named test if it belongs here
task automatic run_dest_fail_sweep_test(string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "top_dest_fail_states": test_dest_fail_states();
    default: found = 1'b0;
  endcase
endtask
