// Repeated ACKs in every state of a sent packet

// Keep the link stall limit below the ACK timeout, so that a stalled port goes down before its held
// resend times out, and above the longest hold of a held phase, which is about 700 cycles.
localparam int unsigned StaleAckTimeout = 1200;
localparam int unsigned StaleStallLimit = 900;

// Latest run-out after a last beat
localparam int unsigned StaleRunOut = 9 * (StaleAckTimeout / 8 + 1);

// Give the hub 50 cycles to act on an ACK it has taken. The specification gives no such figure, so a
// resend that starts within this many cycles of the ACK counts as decided before it.
localparam int unsigned StaleAllowance = 50;

typedef enum int {
  STALE_TIMER,
  STALE_HELD,
  STALE_RESENT,
  STALE_STALL,
  STALE_LIMIT
} stale_state_e;

// Writes to one node and their ACK pairs
class qtm_stale_phase;
  string name;
  stale_state_e state;
  int peer;
  int writes;
  int first_op;
  ack_status_e first_status = ACK_OK;
  ack_status_e second_status = ACK_OK;
  bit first_other;
  bit second_other;
  bit same_cycle;
  bit reverse;
  int unsigned gap;
  int unsigned pair_gap;

  function string describe();
    string ports = $sformatf("%s, %s", first_other ? "other port" : "copy's port",
                             second_other ? "other port" : "copy's port");
    string spacing = same_cycle ? "same cycle" : gap == 0 ? "back to back" : $sformatf("%0d cycles apart", gap);
    return $sformatf("%s: %0d writes to peer %0d, %s then %s, %s, on the %s", name, writes, peer,
                     first_status.name(), second_status.name(), spacing, ports);
  endfunction
endclass

// One scripted ACK
class qtm_stale_ack;
  qtm_packet pkt;
  int port;
  ack_status_e status;
  int unsigned gap;
  bit with_previous;
  qtm_beats beats;
  longint reached = -1;
endclass

// Script, hold and packets of the current phase
qtm_stale_ack stale_script[$];
longint stale_hold_from;
longint stale_released;
longint stale_sent[bit [IncWidth+SeqWidth-1:0]];
longint stale_freed[bit [IncWidth+SeqWidth-1:0]];
bit stale_failed[bit [IncWidth+SeqWidth-1:0]];
string stale_failing[$];

// Writes of a phase. A held phase has at least two, so that resends wait behind the one at the port.
function automatic int stale_writes(stale_state_e state);
  case (state)
    STALE_HELD: return $urandom_range(3, 2);
    STALE_TIMER: return $urandom_range(3, 1);
    default: return 1;
  endcase
endfunction

// Draw a phase's node and gaps
function automatic qtm_stale_phase stale_phase(string name, stale_state_e state, int writes);
  qtm_stale_phase phase = new();
  phase.name = name;
  phase.state = state;
  phase.writes = writes;
  phase.peer = $urandom_range(NumPeers - 1);
  phase.gap = $urandom_range(1) ? 0 : $urandom_range(40, 10);
  phase.pair_gap = $urandom_range(1) ? 0 : $urandom_range(30, 5);
  return phase;
endfunction

// Draw every state and ACK order
function automatic void stale_plan(ref qtm_stale_phase phases[$]);
  stale_state_e states[3] = '{STALE_TIMER, STALE_HELD, STALE_RESENT};
  string labels[3] = '{"timer", "held", "resent"};
  bit denied = $urandom_range(1);
  qtm_stale_phase phase;

  // Repeat ACK OK
  phase = stale_phase("a_tight", STALE_TIMER, stale_writes(STALE_TIMER));
  phase.gap = 0;
  phases.push_back(phase);
  phase = stale_phase("a_spaced", STALE_TIMER, stale_writes(STALE_TIMER));
  phase.gap = $urandom_range(40, 10);
  phases.push_back(phase);
  phase = stale_phase("b_tight", STALE_HELD, 3);
  phase.gap = 0;
  phases.push_back(phase);
  phase = stale_phase("b_spaced", STALE_HELD, stale_writes(STALE_HELD));
  phase.gap = $urandom_range(40, 10);
  phases.push_back(phase);
  phases.push_back(stale_phase("c", STALE_RESENT, 1));

  // Follow ACK OK with DENIED or RESYNC, then reverse
  for (int s = 0; s < 3; s++) begin
    phase = stale_phase({"d_", labels[s]}, states[s], stale_writes(states[s]));
    phase.second_status = denied ? ACK_DENIED : ACK_RESYNC;
    denied = !denied;
    phases.push_back(phase);
  end
  for (int s = 0; s < 3; s++) begin
    phase = stale_phase({"e_", labels[s]}, states[s], stale_writes(states[s]));
    phase.first_status = denied ? ACK_DENIED : ACK_RESYNC;
    denied = !denied;
    phases.push_back(phase);
  end

  // Move ACKs to the other port
  for (int s = 0; s < 3; s++) begin
    phase = stale_phase({"f_", labels[s]}, states[s], stale_writes(states[s]));
    case ($urandom_range(3))
      0: phase.second_other = 1;
      1: begin
        phase.first_other = 1;
        phase.second_other = 1;
      end
      2: phase.first_other = 1;
      default: begin
        phase.second_other = 1;
        phase.same_cycle = 1;
        phase.gap = 0;
      end
    endcase
    phases.push_back(phase);
  end

  // Fail over by stall and by limit
  phase = stale_phase("g_stall", STALE_STALL, 1);
  phase.reverse = $urandom_range(1);
  phases.push_back(phase);
  phase = stale_phase("g_limit", STALE_LIMIT, 1);
  phase.reverse = $urandom_range(1);
  phases.push_back(phase);

  // Shuffle
  for (int i = phases.size() - 1; i > 0; i--) begin
    int j = $urandom_range(i);
    qtm_stale_phase swap = phases[i];
    phases[i] = phases[j];
    phases[j] = swap;
  end
endfunction

// Read the five counters
task automatic read_stale_counters(output int unsigned stale, output int unsigned retry,
                                   output int unsigned failover, output int unsigned down,
                                   output int unsigned stall);
  read_event(EVT_STALE_ACK, stale);
  read_event(EVT_RETRY, retry);
  read_event(EVT_FAILOVER, failover);
  read_event(EVT_DEST_DOWN, down);
  read_event(EVT_LINK_STALL, stall);
endtask

// Check one counter's rise
function automatic void stale_check(qtm_stale_phase phase, string what, int unsigned seen, int unsigned low,
                                    int unsigned high);
  string want = low == high ? $sformatf("%0d", low) : $sformatf("%0d to %0d", low, high);
  $display("[%0d] %s: %s: %s rose by %0d, expected %s", cycle, test_name, phase.name, what, seen, want);
  if (seen < low || seen > high) fail($sformatf("%s: %s rose by %0d, expected %s", phase.name, what, seen, want));
endfunction

// Wait for deliveries to a peer
task automatic stale_wait_delivered(int peer, int count, int unsigned limit, output bit ok);
  longint deadline = cycle + limit;
  while (env.sb.delivered[peer] < count && cycle < deadline) @(posedge clk_i);
  ok = env.sb.delivered[peer] >= count;
endtask

// Cycle the hub took a scripted ACK
function automatic longint stale_taken(qtm_beats beats, int from);
  for (int i = env.fabric.acks_taken.size() - 1; i >= from; i--)
    if (env.fabric.acks_taken[i] == beats) return env.fabric.acks_taken_cycle[i];
  return -1;
endfunction

// Far end's own answer to a copy
function automatic ack_status_e stale_answer(qtm_peer peer, qtm_packet copy, ack_status_e forced);
  if (forced != ACK_OK) return forced;
  foreach (peer.held_acks[i]) if (peer.held_acks[i] == copy) return peer.held_ack_status[i];
  fail($sformatf("peer %02h never answered %s", peer.node, copy.describe()));
  return ACK_OK;
endfunction

// Append one ACK to the script
function automatic void stale_add(qtm_packet pkt, int port, ack_status_e status, int unsigned gap, bit with_previous);
  qtm_stale_ack item = new();
  item.pkt = pkt;
  item.port = port;
  item.status = status;
  item.gap = gap;
  item.with_previous = with_previous;
  stale_script.push_back(item);
endfunction

// Send the script. An ACK with no gap on the port of the one before is queued together with it, so
// that the two go back to back. Any other ACK waits until the hub has taken those before it.
task automatic send_stale_script(qtm_peer peer, int mark); /*verilator no_inline_task*/
  foreach (stale_script[i]) begin
    qtm_stale_ack item = stale_script[i];
    if (i != 0 && !item.with_previous && (item.gap != 0 || item.port != stale_script[i-1].port)) begin
      longint deadline = cycle + 2000;
      for (int j = 0; j < i; j++)
        while (stale_taken(stale_script[j].beats, mark) < 0 && cycle < deadline) @(posedge clk_i);
      repeat (item.gap) @(posedge clk_i);
    end
    item.beats = peer.send_ack_as(item.pkt, item.port, item.status);
  end
  foreach (stale_script[i]) begin
    longint deadline = cycle + 2000;
    while (stale_taken(stale_script[i].beats, mark) < 0 && cycle < deadline) @(posedge clk_i);
    stale_script[i].reached = stale_taken(stale_script[i].beats, mark);
    if (stale_script[i].reached < 0) fail($sformatf("scripted ACK %0d never reached the hub", i));
    $display("[%0d] %s: %s seq %0d taken on port %0d at %0d", cycle, test_name, stale_script[i].status.name(),
             stale_script[i].pkt.seq, stale_script[i].port, stale_script[i].reached);
  end

  // Check the spacing
  for (int i = 1; i < stale_script.size(); i++) begin
    qtm_stale_ack item = stale_script[i];
    longint apart = item.reached - stale_script[i-1].reached;
    if (item.with_previous && apart != 0)
      fail($sformatf("scripted ACK %0d reached the hub %0d cycles after the one before, not in the same cycle", i,
                     apart));
    if (!item.with_previous && item.gap == 0 && item.port == stale_script[i-1].port && apart != 1)
      fail($sformatf("scripted ACK %0d reached the hub %0d cycles after the one before, not back to back", i, apart));
  end
endtask

// Build one ACK pair per packet
function automatic void stale_pairs(qtm_stale_phase phase, qtm_peer peer, qtm_packet firsts[$],
                                    qtm_packet seconds[$]);
  stale_script.delete();
  foreach (firsts[k]) begin
    stale_add(firsts[k], firsts[k].port ^ phase.first_other, stale_answer(peer, firsts[k], phase.first_status),
              k == 0 ? 0 : phase.pair_gap, 0);
    stale_add(seconds[k], seconds[k].port ^ phase.second_other, stale_answer(peer, seconds[k], phase.second_status),
              phase.gap, phase.same_cycle);
  end
endfunction

// Collect the phase's packets
function automatic void stale_collect(qtm_peer peer, int start_mark);
  stale_sent.delete();
  for (int i = start_mark; i < peer.starts.size(); i++) begin
    bit [IncWidth+SeqWidth-1:0] key = {peer.starts[i].inc, peer.starts[i].seq};
    if (!stale_sent.exists(key)) stale_sent[key] = peer.starts[i].first_cycle;
  end
endfunction

// Answer the first and the moved copy
function automatic void stale_both_ports(qtm_stale_phase phase, qtm_peer peer, qtm_packet first, qtm_packet moved);
  stale_script.delete();
  if (phase.reverse) stale_add(moved, moved.port, stale_answer(peer, moved, ACK_OK), 0, 0);
  stale_add(first, first.port, stale_answer(peer, first, ACK_OK), phase.gap, 0);
  if (!phase.reverse) stale_add(moved, moved.port, stale_answer(peer, moved, ACK_OK), phase.gap, 0);
endfunction

// Apply the node's ACKs in the order the hub took them, by the rule for received ACKs. An ACK that
// matches an unacknowledged packet is applied. ACK OK frees the packet, and any other status takes
// the destination down, which fails every unacknowledged packet to it. Every other ACK is stale.
function automatic void stale_reference(bit [NodeWidth-1:0] node, int from, output int stale, output int downs);
  stale = 0;
  downs = 0;
  stale_freed.delete();
  stale_failed.delete();
  for (int i = from; i < env.fabric.acks_taken.size(); i++) begin
    qtm_packet ack = env.fabric.acks_taken[i].pkt;
    longint at = env.fabric.acks_taken_cycle[i];
    bit [IncWidth+SeqWidth-1:0] key = {ack.inc, ack.seq};
    if (ack.src != node) continue;
    if (!stale_sent.exists(key) || stale_sent[key] >= at || stale_freed.exists(key)) begin
      stale++;
      continue;
    end
    if (ack.addr[1:0] == ACK_OK) begin
      stale_freed[key] = at;
      continue;
    end
    foreach (stale_sent[open]) begin
      if (stale_sent[open] >= at || stale_freed.exists(open)) continue;
      stale_freed[open] = at;
      stale_failed[open] = 1;
      downs++;
    end
  end
endfunction

// Copies of each packet against the cycle the reference freed it. Every copy that started is a resend
// and counts one EVT_RETRY. A round decided before the ACK may still leave after it (Received ACKs
// leaves this open), or be dropped, in which case its EVT_RETRY may or may not be counted. No copy of a
// failed packet may start after the failure (Destination down).
function automatic void stale_copies(qtm_stale_phase phase, qtm_peer peer, int start_mark, int copy_mark,
                                     output int low, output int high);
  int home = peer.home_port;
  low = 0;
  high = 0;
  foreach (stale_sent[key]) begin
    int copies = 0;
    int late = 0;
    longint last_start = -1;
    int last_port = -1;
    longint last_done = -1;
    longint stuck = -1;
    bit moved = 0;
    longint limit;
    bit could;
    if (!stale_freed.exists(key)) begin
      fail($sformatf("%s: inc %0d seq %0d was neither acknowledged nor failed", phase.name, key[SeqWidth+:IncWidth],
                     key[SeqWidth-1:0]));
      continue;
    end
    limit = stale_freed[key] + StaleAllowance;
    for (int i = start_mark; i < peer.starts.size(); i++) begin
      qtm_packet hdr = peer.starts[i];
      if ({hdr.inc, hdr.seq} != key) continue;
      copies++;
      if (phase.state == STALE_STALL && hdr.port == home && hdr.first_cycle >= stale_hold_from &&
          hdr.first_cycle < stale_released)
        stuck = hdr.first_cycle;
      if (stuck >= 0 && hdr.port != home && hdr.first_cycle > stuck && hdr.first_cycle < stale_released) moved = 1;
      if (hdr.first_cycle > limit) begin
        late++;
        $display("[%0d] %s: %s: copy of seq %0d started on port %0d at %0d, after its ACK at %0d", cycle, test_name,
                 phase.name, hdr.seq, hdr.port, hdr.first_cycle, stale_freed[key]);
      end else begin
        last_start = hdr.first_cycle;
        last_port = hdr.port;
      end
    end
    for (int i = copy_mark; i < peer.copies.size(); i++) begin
      qtm_packet copy = peer.copies[i];
      if ({copy.inc, copy.seq} == key && copy.first_cycle == last_start && copy.port == last_port)
        last_done = peer.copy_done[i];
    end
    could = last_done >= 0 && last_done <= limit && last_done + StaleAckTimeout + 2 <= limit;
    if (stale_failed.exists(key) && late != 0)
      fail($sformatf("%s: %0d copies of failed seq %0d started after the failure at %0d", phase.name, late,
                     key[SeqWidth-1:0], stale_freed[key]));
    else if (late > 1 || (late == 1 && !could))
      fail($sformatf("%s: %0d copies of seq %0d started after its ACK at %0d, which no timeout had decided",
                     phase.name, late, key[SeqWidth-1:0], stale_freed[key]));
    // Link stall leaves open whether the copy on the other port of a resend stuck behind the stalled
    // beat is a resend of its own, so the two may count one EVT_RETRY
    low += copies - 1 - moved;
    high += copies - 1 + (late == 0 && could);
  end
endfunction

// Wait out the longest ACK timeout
task automatic stale_settle(qtm_stale_phase phase, qtm_peer peer); /*verilator no_inline_task*/
  int starts = -1;
  int done = -1;
  int acks = -1;
  longint last = cycle;
  longint deadline = cycle + 20 * StaleRunOut;
  while (cycle - last < StaleRunOut + 300 && cycle < deadline) begin
    @(posedge clk_i);
    if (peer.starts.size() != starts || peer.copies.size() != done || env.fabric.acks_taken.size() != acks)
      last = cycle;
    starts = peer.starts.size();
    done = peer.copies.size();
    acks = env.fabric.acks_taken.size();
  end
  if (cycle - last < StaleRunOut + 300)
    fail($sformatf("%s: traffic to peer %0d never settled", phase.name, phase.peer));
endtask

// Wait for a copy on a port
task automatic stale_wait_copy(qtm_peer peer, int mark, int port, longint deadline, output int found);
  found = -1;
  while (found < 0 && cycle < deadline) begin
    @(posedge clk_i);
    for (int i = mark; i < peer.copies.size(); i++) if (peer.copies[i].port == port) found = i;
  end
endtask

// Print the resends seen at the held port
function automatic void stale_show_held(qtm_stale_phase phase, qtm_peer peer, int start_mark);
  for (int i = start_mark; i < peer.starts.size(); i++)
    if (peer.starts[i].first_cycle >= stale_hold_from && peer.starts[i].port == peer.home_port)
      $display("[%0d] %s: %s: resend of seq %0d valid on held port %0d from %0d", cycle, test_name, phase.name,
               peer.starts[i].seq, peer.home_port, peer.starts[i].first_cycle);
endfunction

// Run one phase and check its counters
task automatic run_stale_phase(qtm_stale_phase phase); /*verilator no_inline_task*/
  qtm_peer peer = env.fabric.peers[phase.peer];
  bit [NodeWidth-1:0] node = peer.node;
  int home = peer.home_port;
  int other = 1 - home;
  int ack_mark = env.fabric.acks_taken.size();
  int start_mark = peer.starts.size();
  int copy_mark = peer.copies.size();
  int delivered = env.sb.delivered[phase.peer];
  int errors_before = test_errors + env.errors();
  int unsigned counts_before[5];
  int unsigned counts_settled[5];
  int unsigned counts_after[5];
  qtm_packet firsts[$];
  qtm_packet seconds[$];
  longint first_done = -1;
  longint last_done = -1;
  bit reset = 0;
  bit ok;
  int stale;
  int downs;
  int low;
  int high;
  int follow_mark;
  qtm_packet follow = null;
  int follow_starts = 0;

  stale_hold_from = -1;
  stale_released = -1;
  read_stale_counters(counts_before[0], counts_before[1], counts_before[2], counts_before[3], counts_before[4]);
  $display("[%0d] %s: phase %s", cycle, test_name, phase.describe());

  // Send the writes and wait for their first copies
  peer.hold_acks = 1;
  foreach (env.slices[s]) env.slices[s].hold_before = phase.first_op + phase.writes;
  stale_wait_delivered(phase.peer, delivered + phase.writes, 4000, ok);
  if (!ok) fail($sformatf("%s: the writes did not reach peer %0d", phase.name, phase.peer));
  for (int i = copy_mark; i < peer.copies.size() && firsts.size() < phase.writes; i++) begin
    firsts.push_back(peer.copies[i]);
    if (first_done < 0) first_done = peer.copy_done[i];
    last_done = peer.copy_done[i];
  end

  case (phase.state)
    STALE_TIMER: begin
      // Answer while the timer runs
      repeat ($urandom_range(400, 20)) @(posedge clk_i);
      stale_pairs(phase, peer, firsts, firsts);
      send_stale_script(peer, ack_mark);
      foreach (stale_script[i])
        if (stale_script[i].reached > first_done + StaleAckTimeout)
          fail($sformatf("%s: ACK %0d reached the hub after the first copy's timer could have run out", phase.name,
                         i));
    end

    STALE_HELD: begin
      // Hold the bound port from before the earliest run-out until the ACKs are in
      while (cycle < first_done + StaleAckTimeout - 150) @(posedge clk_i);
      env.fabric.sinks[home].stall_burst = 1000000;
      stale_hold_from = cycle;
      while (cycle < last_done + StaleRunOut + 20) @(posedge clk_i);
      stale_pairs(phase, peer, firsts, firsts);
      send_stale_script(peer, ack_mark);
      stale_show_held(phase, peer, start_mark);
      peer.hold_acks = 0;

      // Release the port only once the allowance has passed, so that every resend that leaves then is
      // judged against ACKs already applied
      repeat (3 * StaleAllowance) @(posedge clk_i);
      env.fabric.sinks[home].stall_burst = 0;
      stale_released = cycle;
      $display("[%0d] %s: port %0d held from %0d to %0d", cycle, test_name, home, stale_hold_from, stale_released);
      if (stale_released - (first_done + StaleAckTimeout + 2) >= StaleStallLimit)
        fail($sformatf("%s: port %0d held past the link stall limit", phase.name, home));
    end

    STALE_RESENT: begin
      // Wait for the resend of every packet, then answer both copies
      longint deadline = last_done + StaleRunOut + 2000;
      longint resent_done = -1;
      foreach (firsts[k]) begin
        qtm_packet second = null;
        while (second == null && cycle < deadline) begin
          for (int i = copy_mark; i < peer.copies.size(); i++)
            if (peer.copies[i] != firsts[k] && peer.copies[i].seq == firsts[k].seq &&
                peer.copies[i].inc == firsts[k].inc && second == null) begin
              second = peer.copies[i];
              if (resent_done < 0) resent_done = peer.copy_done[i];
            end
          if (second == null) @(posedge clk_i);
        end
        if (second == null) begin
          fail($sformatf("%s: seq %0d was never sent again", phase.name, firsts[k].seq));
          second = firsts[k];
        end
        seconds.push_back(second);
      end
      stale_pairs(phase, peer, firsts, seconds);
      send_stale_script(peer, ack_mark);
      foreach (stale_script[i])
        if (resent_done >= 0 && stale_script[i].reached > resent_done + StaleAckTimeout)
          fail($sformatf("%s: ACK %0d reached the hub after the resend's timer could have run out", phase.name, i));
    end

    STALE_STALL: begin
      int found;
      bit [NumPorts-1:0] down;
      bit [ApbDataWidth-1:0] value;
      longint taken;

      // Hold the bound port until it goes down and the resend leaves on the other port
      while (cycle < first_done + StaleAckTimeout - 150) @(posedge clk_i);
      env.fabric.sinks[home].stall_burst = 1000000;
      stale_hold_from = cycle;
      stale_wait_copy(peer, copy_mark, other, first_done + 3 * StaleRunOut + StaleStallLimit, found);
      if (found < 0) begin
        fail($sformatf("%s: no copy left on port %0d", phase.name, other));
        found = copy_mark;
      end
      read_port_down(down);
      if (!down[home]) fail($sformatf("%s: PORT_CMD.DOWN reads %02b with port %0d held", phase.name, down, home));

      // Answer the first copy and the one on the other port
      stale_both_ports(phase, peer, firsts[0], peer.copies[found]);
      send_stale_script(peer, ack_mark);
      stale_show_held(phase, peer, start_mark);
      peer.hold_acks = 0;
      repeat (3 * StaleAllowance) @(posedge clk_i);

      // Let the link go, return the port to service and bind the node to it again
      env.fabric.sinks[home].stall_burst = 0;
      stale_released = cycle;
      $display("[%0d] %s: port %0d held from %0d to %0d", cycle, test_name, home, stale_hold_from, stale_released);
      value = 0;
      value[qtm_reg_pkg::PortCmdUpLsb+home] = 1;
      env.apb.write(16'(qtm_reg_pkg::RegPortCmd), value);
      for (int poll = 0; poll < 200; poll++) begin
        read_port_down(down);
        if (!down[home]) break;
      end
      if (down[home]) fail($sformatf("%s: port %0d still down after PORT_CMD.UP", phase.name, home));
      send_dest_cmd(node, home, 0, taken);
      $display("[%0d] %s: port %0d back in service, %02h bound to it", cycle, test_name, home, node);
    end

    STALE_LIMIT: begin
      int found;
      longint taken;

      // Keep every ACK back until the hub fails over and resends on the other port
      stale_wait_copy(peer, copy_mark, other,
                      first_done + (cfg.same_port_retries + cfg.other_port_retries + 2) * StaleRunOut, found);
      if (found < 0) begin
        fail($sformatf("%s: no copy left on port %0d", phase.name, other));
        found = copy_mark;
      end
      stale_both_ports(phase, peer, firsts[0], peer.copies[found]);
      send_stale_script(peer, ack_mark);
      send_dest_cmd(node, home, 0, taken);
      $display("[%0d] %s: %02h bound to port %0d again", cycle, test_name, node, home);
    end

    default: ;
  endcase
  // Drop the held answers and let the phase settle
  peer.hold_acks = 0;
  peer.held_acks.delete();
  peer.held_ack_status.delete();
  stale_settle(phase, peer);

  // Reset the destination if it went down, as software does on the transmit failure
  stale_collect(peer, start_mark);
  stale_reference(node, ack_mark, stale, downs);
  read_stale_counters(counts_settled[0], counts_settled[1], counts_settled[2], counts_settled[3], counts_settled[4]);
  if (downs != 0 || counts_settled[3] != counts_before[3]) begin
    longint taken;
    send_dest_cmd(node, home, 1, taken);
    reset = 1;
    $display("[%0d] %s: destination %02h reset", cycle, test_name, node);
  end

  // Send one more write
  follow_mark = peer.starts.size();
  foreach (env.slices[s]) env.slices[s].hold_before = phase.first_op + phase.writes + 1;
  stale_wait_delivered(phase.peer, delivered + phase.writes + 1, 4000, ok);
  if (!ok) fail($sformatf("%s: the write after the ACKs did not reach peer %0d", phase.name, phase.peer));
  stale_settle(phase, peer);
  for (int i = follow_mark; i < peer.starts.size(); i++) begin
    bit ours = 0;
    foreach (firsts[k]) if (peer.starts[i].seq == firsts[k].seq && peer.starts[i].inc == firsts[k].inc) ours = 1;
    if (follow == null && !ours) follow = peer.starts[i];
    if (follow != null && peer.starts[i].seq == follow.seq && peer.starts[i].inc == follow.inc) follow_starts++;
  end
  if (follow == null) begin
    fail($sformatf("%s: no write started after the ACKs", phase.name));
  end else begin
    bit [IncWidth-1:0] inc = firsts.size() != 0 ? firsts[0].inc + 8'(reset) : follow.inc;
    if (follow_starts != 1 || follow.port != home || follow.inc != inc || follow.sync != reset ||
        (reset && follow.seq != 0))
      fail($sformatf("%s: write after the ACKs started %0d times, last on port %0d: %s (expected port %0d, inc %0d%s)",
                     phase.name, follow_starts, follow.port, follow.describe(), home, inc, reset ? " sync seq 0" : ""));
  end

  // Check the counters
  read_stale_counters(counts_after[0], counts_after[1], counts_after[2], counts_after[3], counts_after[4]);
  stale_collect(peer, start_mark);
  stale_reference(node, ack_mark, stale, downs);
  stale_copies(phase, peer, start_mark, copy_mark, low, high);
  $display("[%0d] %s: %s: the hub took %0d ACKs from %02h, %0d packets sent, %0d failed", cycle, test_name, phase.name,
           env.fabric.acks_taken.size() - ack_mark, node, stale_sent.num(), stale_failed.num());
  stale_check(phase, "EVT_STALE_ACK", counts_after[0] - counts_before[0], stale, stale);
  stale_check(phase, "EVT_RETRY", counts_after[1] - counts_before[1], low, high);
  // Whether a rebind after a link stall counts as a failover is not stated (Link stall)
  stale_check(phase, "EVT_FAILOVER", counts_after[2] - counts_before[2], phase.state == STALE_LIMIT,
              phase.state inside {STALE_LIMIT, STALE_STALL});
  stale_check(phase, "EVT_DEST_DOWN", counts_after[3] - counts_before[3], downs, downs);
  stale_check(phase, "EVT_LINK_STALL", counts_after[4] - counts_before[4], phase.state == STALE_STALL,
              phase.state == STALE_STALL);
  if (env.sb.delivered[phase.peer] != delivered + phase.writes + 1)
    fail($sformatf("%s: %0d writes delivered to peer %0d, expected %0d", phase.name,
                   env.sb.delivered[phase.peer] - delivered, phase.peer, phase.writes + 1));
  if (test_errors + env.errors() != errors_before) stale_failing.push_back(phase.name);
  $display("[%0d] %s: phase %s done, %0d errors", cycle, test_name, phase.name,
           test_errors + env.errors() - errors_before);
endtask

// Writes to the three nodes, each in phases that send a repeated ACK in one state of the packet
task automatic test_stale_ack_states(); /*verilator no_inline_task*/
  qtm_stale_phase phases[$];
  int unsigned skews[NumSlices] = '{0, 2, 4};
  int ops = NumPeers;
  bit ok;
  cfg.ack_timeout = StaleAckTimeout;
  cfg.link_stall_limit = StaleStallLimit;
  cfg.rx_gap_percent = 0;
  writes_only();
  env.add_spare_peer();
  stale_plan(phases);
  foreach (phases[i]) begin
    phases[i].first_op = ops;
    ops += phases[i].writes + 1;
  end

  // Acknowledge each sync packet first
  env.build_program(ops);
  for (int p = 0; p < NumPeers; p++) aim_op(p, p);
  foreach (phases[i]) for (int w = 0; w <= phases[i].writes; w++) aim_op(phases[i].first_op + w, phases[i].peer);
  env.deal(skews);
  foreach (env.slices[s]) begin
    env.slices[s].eager = 1;
    env.slices[s].hold_before = NumPeers;
    foreach (env.slices[s].pause[i]) env.slices[s].pause[i] = 0;
    foreach (phases[i]) begin
      env.slices[s].pause[phases[i].first_op] = skews[s];
      env.slices[s].pause[phases[i].first_op+phases[i].writes] = skews[s];
    end
  end
  foreach (env.fabric.sources[p]) begin
    env.fabric.sources[p].gap_percent = 0;
    env.fabric.sources[p].back_to_back = 1;
  end
  env.fabric.log_acks = 1;
  foreach (env.fabric.peers[p]) env.fabric.peers[p].keep_copies = 1;
  $display("%s: %0d phases in this order:", test_name, phases.size());
  foreach (phases[i]) $display("%s:   %s", test_name, phases[i].describe());
  bring_up();

  fork
    env.run_slices();
    begin
      for (int p = 0; p < NumPeers; p++) begin
        stale_wait_delivered(p, 1, 4000, ok);
        if (!ok) fail($sformatf("the first write to peer %0d was not delivered", p));
      end
      repeat (StaleRunOut) @(posedge clk_i);
      foreach (phases[i]) run_stale_phase(phases[i]);
    end
  join
  env.wait_quiet();

  if (stale_failing.size() == 0) $display("[%0d] %s: every phase met the specification", cycle, test_name);
  foreach (stale_failing[i]) $display("[%0d] %s: phase %s failed", cycle, test_name, stale_failing[i]);
  expect_event(EVT_DUPLICATE, 0, 0);
  expect_event(EVT_CRC, 0, 0);
  expect_event(EVT_MALFORMED, 0, 0);
  expect_event(EVT_BAD_DST, 0, 0);
  expect_event(EVT_RX_DROP, 0, 0);
  expect_event(EVT_NO_RESOURCE, 0, 0);
  finish_test();
endtask

// Run the named test if it belongs here
task automatic run_stale_test(string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "top_stale_ack_states": test_stale_ack_states();
    default: found = 1'b0;
  endcase
endtask
