// Repeated ACKs of retired entries

// Name the place where a packet of port 0's table waits, by its entry
function automatic string place_of(input logic [TxEntryWidth-1:0] entry);
  if (u_tx0.u_table.ent_state_q[entry] == EntFree) return "free";
  if (u_tx0.u_table.ent_state_q[entry] == EntSent) return "link";
  if (u_tx0.u_table.u_sched.u_queue.rt_valid_q &&
      u_tx0.u_table.u_sched.u_queue.rt_pkt_q.entry == entry)
    return "retry register";
  if (u_tx0.u_table.u_sched.u_queue.ho_valid_q &&
      u_tx0.u_table.u_sched.u_queue.ho_pkt_q.entry == entry)
    return "handoff register";
  if (u_tx1.u_table.u_peer.fr_valid_q && u_tx1.u_table.u_peer.fr_pkt_q.entry == entry)
    return "peer register";
  if (u_tx0.u_table.u_sched.u_rsp.ent_wait_q[entry]) return "replay fetch";
  if (u_tx0.u_table.u_sched.c1_valid_q && u_tx0.u_table.c1_entry_q == entry) return "action stage";
  if (u_tx0.u_table.ent_state_q[entry] == EntRetry) return "action queue";
  return "queued";
endfunction

function automatic logic [TxEntryWidth-1:0] entry_of(input logic [NodeWidth-1:0] node,
                                                     input int seq);
  return first_copy[key_of(node, IncBase, SeqWidth'(seq))].hdr.tag[TxEntryWidth-1:0];
endfunction

// Queue one ACK from the peer for a packet's first copy
function automatic void answer_at(input int port, input logic [NodeWidth-1:0] node, input int seq,
                                  input ack_status_e status, input int due);
  pending_ack_t item;
  item.due = due;
  item.port = port;
  item.ack.node = node;
  item.ack.seq = SeqWidth'(seq);
  item.ack.inc = IncBase;
  item.ack.tag = first_copy[key_of(node, IncBase, SeqWidth'(seq))].hdr.tag;
  item.ack.status = status;
  pending.push_back(item);
endfunction

// Places where the first ACK of a packet met it, over the whole test
int places_seen[string];
int burst_first;
string burst_place[$];
int burst_copies[$];

// Note where each packet of the burst waits, and count the places that the answered ones meet
function automatic void note_places(input logic [NodeWidth-1:0] node, input int count,
                                    input int answered);
  burst_place.delete();
  burst_copies.delete();
  for (int s = burst_first; s < burst_first + count; s++) begin
    burst_place.push_back(place_of(entry_of(node, s)));
    burst_copies.push_back(copies_of_seq(node, s));
    $display("retry_double_ack: seq %0d in the %s", s, burst_place[$]);
    if (s >= burst_first + count - answered) places_seen[burst_place[$]]++;
  end
endfunction

// Send writes to a node of port 0 and leave them unanswered. Port 0 holds tready low from the
// cycle after the last first copy, so the resends wait once the timeouts have run out. The last
// packets are answered twice 2,400 cycles after their first copies, the second ACK right behind
// the first on port 0 or in the same cycle on port 1. Return 20 cycles after the last ACK.
task automatic stalled_burst(input logic [NodeWidth-1:0] node, input int count,
                             input ack_status_e first_status, input ack_status_e second_status,
                             input bit other_port, input int answered);
  int due;
  int earliest;
  int last;

  // Send the writes and hold the link after the last first copy
  drop_acks[node] = -1;
  burst_first = next_seq_of(node);
  fork
    for (int i = 0; i < count; i++) issue(1'b1, PKT_WRITE, node, 8);
  join_none
  wait (first_copy.exists(key_of(node, IncBase, SeqWidth'(burst_first + count - 1))));
  ready_forced_low[0] = 1'b1;
  wait fork;

  // Answer the chosen packets twice
  earliest = 1 << 30;
  last = 0;
  for (int s = burst_first + count - answered; s < burst_first + count; s++) begin
    due = copy_end[key_of(node, IncBase, SeqWidth'(s))] + 2400;
    answer_at(0, node, s, first_status, due);
    answer_at(other_port ? 1 : 0, node, s, second_status, due);
    if (due < earliest) earliest = due;
    if (due + 1 > last) last = due + 1;
  end

  // Note where each packet waits just before the first ACK
  while (cycle < earliest - 1) @(posedge clk);
  note_places(node, count, answered);
  while (cycle < last + 20) @(posedge clk);
endtask

// Release the link, let the peer answer the copies still to come, and count the copies that left
task automatic release_burst(input logic [NodeWidth-1:0] node, input int count, output int extra);
  int sent_before[$];
  for (int s = burst_first; s < burst_first + count; s++) begin
    sent_before.push_back(copies_of_seq(node, s));
  end
  ready_forced_low = '0;
  drop_acks[node] = 0;
  drain();
  extra = 0;
  for (int i = 0; i < count; i++) extra += copies_of_seq(node, burst_first + i) - sent_before[i];
endtask

// Check that a packet not yet on its way to the link at its first ACK is not sent again
task automatic check_no_resend(input logic [NodeWidth-1:0] node, input int count);
  for (int i = 0; i < count; i++) begin
    if (burst_place[i] != "link" && copies_of_seq(node, burst_first + i) != burst_copies[i]) begin
      fail_check($sformatf("seq %0d answered in the %s and sent %0d more times", burst_first + i,
                           burst_place[i], copies_of_seq(node, burst_first + i) - burst_copies[i]));
    end
  end
endtask

function automatic void check_stale(input int stale_before, input int expected);
  if (events(EVT_STALE_ACK) - stale_before != expected) begin
    fail_check($sformatf("%0d stale ACK events, expected %0d", events(EVT_STALE_ACK) - stale_before,
                         expected));
  end
endfunction

// ACKs applied to the entry that port 0's action stage holds, and frees of one entry of port 1's
// table
int ahead_applied;
int watch1_entry = -1;
int watch1_frees;

always @(posedge clk) begin
  if (rst_n && u_tx0.u_table.k2_apply && u_tx0.u_table.u_sched.c1_valid_q &&
      (u_tx0.u_table.k2_entry == u_tx0.u_table.c1_entry_q)) begin
    ahead_applied++;
  end
  if (rst_n && watch1_entry >= 0 && u_tx1.u_table.ent_state_q[watch1_entry] != EntFree &&
      u_tx1.u_table.ent_state_d[watch1_entry] == EntFree) begin
    watch1_frees++;
  end
end

// Lose every copy of a packet to a node of port 0, and answer its first copy OK so that the ACK
// is applied in the first cycle the action stage holds the entry after the given timeout. The
// packet must then be freed, with no retry, failover or failure counted for it and no copy sent.
task automatic ack_in_action(input logic [NodeWidth-1:0] node, input pkt_type_e ptype,
                             input int round, input string what);
  int seq;
  int timeouts;
  int applied;
  int copies;
  int retries;
  int failovers;
  int down;
  int stale;
  int fails;
  logic [TxEntryWidth-1:0] entry;

  $display("retry_double_ack: an ACK OK applied as the action stage takes a %s after timeout %0d",
           what, round);
  drop_packets[node] = -1;
  seq = next_seq_of(node);
  issue(1'b1, ptype, node, 8, 1'b0);
  wait (first_copy.exists(key_of(node, IncBase, SeqWidth'(seq))));
  entry = entry_of(node, seq);

  // Wait for the chosen timeout. Its timer runs out a cycle ahead of its resend round, which is
  // what lets the ACK reach the action stage in time.
  timeouts = 0;
  while (timeouts < round) begin
    @(posedge clk);
    if (u_tx0.u_table.u_order.u_timer.timer_hits[entry]) timeouts++;
  end
  copies = copies_of_seq(node, seq);
  retries = events(EVT_RETRY);
  failovers = events(EVT_FAILOVER);
  down = events(EVT_DEST_DOWN);
  stale = events(EVT_STALE_ACK);
  fails = fail_reports;
  applied = ahead_applied;
  answer_at(0, node, seq, ACK_OK, cycle);
  repeat (20) @(posedge clk);
  if (ahead_applied == applied) fail_check({"the ACK missed the action stage's ", what});
  drop_packets[node] = 0;
  drain();

  // Check the outcome against the counts before the ACK
  $display("retry_double_ack: %s race: EVT_RETRY %0d, EVT_FAILOVER %0d, EVT_DEST_DOWN %0d", what,
           events(EVT_RETRY) - retries, events(EVT_FAILOVER) - failovers,
           events(EVT_DEST_DOWN) - down);
  $display("retry_double_ack: %s race: EVT_STALE_ACK %0d, failed reads %0d, copies %0d", what,
           events(EVT_STALE_ACK) - stale, fail_reports - fails, copies_of_seq(node, seq) - copies);
  if (events(EVT_RETRY) != retries) begin
    fail_check({"retry counted for a packet acknowledged in its ", what});
  end
  if (events(EVT_FAILOVER) != failovers) begin
    fail_check({"failover counted for a packet acknowledged in its ", what});
  end
  if (events(EVT_DEST_DOWN) != down || fail_reports != fails) begin
    fail_check({"a packet acknowledged in its ", what, " failed"});
  end
  check_stale(stale, 0);
  if (copies_of_seq(node, seq) != copies) begin
    fail_check({"a packet acknowledged in its ", what, " sent again"});
  end
endtask

// A response held in port 1's table leaves through port 0, whose slot reads are held. Its ACK is
// held past the timeout, so it is fetched again and handed over once more, and then waits in port
// 0's response register behind an own response when its late ACK OK arrives. It must be dropped
// there before its slot is read, and its entry freed once.
task automatic ack_in_peer_response(input logic [NodeWidth-1:0] node,
                                    input logic [NodeWidth-1:0] other);
  int replays;
  int first;
  int stale;
  int waited;
  logic [TxEntryWidth-1:0] entry;

  $display("retry_double_ack: a late ACK OK while the resend waits in port 0's response register");
  sync_nodes(node, 1);
  sync_nodes(other, 1);
  replay_delay = 300;
  first = next_seq_of(node);
  replays = replays_asked;
  stale = events(EVT_STALE_ACK);
  hold_acks = 1'b1;
  issue_rsp(node, 256, 1);
  wait (first_copy.exists(key_of(node, IncBase, SeqWidth'(first))));
  entry = entry_of(node, first);
  @(negedge clk);
  drain0_held = 1'b1;

  // Hold an own response of port 0 in its slot read while the replay comes back
  while (replays_asked == replays) @(posedge clk);
  issue_rsp(other, 256, 0);
  waited = 0;
  while (!(u_tx0.u_table.u_sched.u_rsp.nr_valid_q && !u_tx0.u_table.u_sched.u_rsp.nr_own_q) &&
         waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (!(u_tx0.u_table.u_sched.u_rsp.nr_valid_q && !u_tx0.u_table.u_sched.u_rsp.nr_own_q &&
        u_tx0.u_table.u_sched.u_rsp.nr_pkt_q.entry == entry)) begin
    fail_check("the resend never waited in port 0's response register");
  end
  $display("retry_double_ack: resend in port 0's response register after %0d cycles, ACK released",
           waited);

  // Release the ACK and count the frees of the entry
  watch1_frees = 0;
  watch1_entry = entry;
  hold_acks = 1'b0;
  repeat (50) @(posedge clk);
  drain0_held = 1'b0;
  drain();
  watch1_entry = -1;
  replay_delay = 40;
  $display("retry_double_ack: copies %0d, frees %0d, EVT_STALE_ACK %0d", copies_of_seq(node, first),
           watch1_frees, events(EVT_STALE_ACK) - stale);
  if (copies_of_seq(node, first) != 1) begin
    fail_check($sformatf("response acknowledged in the peer's response register sent %0d times",
                         copies_of_seq(node, first)));
  end
  if (watch1_frees != 1) fail_check($sformatf("entry freed %0d times", watch1_frees));
  check_stale(stale, 0);
  check_read_idle("retry_double_ack");
endtask

task automatic test_retry_double_ack(); /*verilator no_inline_task*/
  int stale;
  int down;
  int fails;
  int extra;
  int replays;
  int first;
  int waited;

  for (int n = 8'h34; n <= 8'h3e; n += 2) issue(1'b1, PKT_WRITE, 8'(n), 4);
  drain();

  // Resends waiting at the held port and in the action queue, each answered OK twice
  $display("retry_double_ack: four writes time out behind a held link, each answered OK twice");
  stale = events(EVT_STALE_ACK);
  down = events(EVT_DEST_DOWN);
  fails = fail_reports;
  stalled_burst(8'h34, 4, ACK_OK, ACK_OK, 1'b0, 4);
  $display("retry_double_ack: EVT_STALE_ACK %0d, %0d entries of port 0 free",
           events(EVT_STALE_ACK) - stale, u_tx0.u_table.free_count_q);
  check_stale(stale, 4);
  if (u_tx0.u_table.free_count_q != TxEntries) fail_check("acknowledged entries not freed");
  release_burst(8'h34, 4, extra);
  check_no_resend(8'h34, 4);
  $display("retry_double_ack: %0d copies scheduled before their ACK left after the hold", extra);
  check_stale(stale, 4 + extra);

  // The same with the second ACK on the other port in the same cycle
  $display("retry_double_ack: three writes, each answered OK on both ports in one cycle");
  stale = events(EVT_STALE_ACK);
  stalled_burst(8'h34, 3, ACK_OK, ACK_OK, 1'b1, 3);
  check_stale(stale, 3);
  release_burst(8'h34, 3, extra);
  check_no_resend(8'h34, 3);

  // A not-OK ACK behind an OK one is stale and takes nothing down
  $display("retry_double_ack: four writes answered OK, then DENIED");
  stale = events(EVT_STALE_ACK);
  stalled_burst(8'h36, 4, ACK_OK, ACK_DENIED, 1'b0, 4);
  check_stale(stale, 4);
  release_burst(8'h36, 4, extra);
  check_no_resend(8'h36, 4);
  $display("retry_double_ack: four writes answered OK, then RESYNC on the other port");
  stale = events(EVT_STALE_ACK);
  stalled_burst(8'h38, 4, ACK_OK, ACK_RESYNC, 1'b1, 4);
  check_stale(stale, 4);
  release_burst(8'h38, 4, extra);
  check_no_resend(8'h38, 4);
  issue(1'b1, PKT_WRITE, 8'h36, 8);
  issue(1'b1, PKT_WRITE, 8'h38, 8);
  drain();
  $display("retry_double_ack: EVT_DEST_DOWN %0d, failed reads %0d", events(EVT_DEST_DOWN) - down,
           fail_reports - fails);
  if (events(EVT_DEST_DOWN) != down || fail_reports != fails) begin
    fail_check("a not-OK ACK behind an ACK OK failed a packet");
  end

  // A RESYNC retires the waiting resend and takes the destination down, and the OK behind it is
  // stale. Every packet of the node fails once.
  $display("retry_double_ack: the resend in the retry register answered RESYNC, then OK");
  stale = events(EVT_STALE_ACK);
  stalled_burst(8'h3a, 3, ACK_RESYNC, ACK_OK, 1'b0, 1);
  $display("retry_double_ack: EVT_STALE_ACK %0d, EVT_DEST_DOWN %0d", events(EVT_STALE_ACK) - stale,
           events(EVT_DEST_DOWN) - down);
  check_stale(stale, 1);
  if (events(EVT_DEST_DOWN) - down != 3) begin
    fail_check($sformatf("%0d destination down events, expected 3", events(EVT_DEST_DOWN) - down));
  end
  ready_forced_low[0] = 1'b0;
  drain();
  drop_acks[8'h3a] = 0;
  node_command(NodeReset, 8'h3a, 1'b0);
  issue(1'b1, PKT_WRITE, 8'h3a, 8);
  drain();
  down = events(EVT_DEST_DOWN);

  // A response whose replay is being fetched, answered OK twice
  $display("retry_double_ack: a late ACK OK, twice, while a response is fetched again");
  replay_delay = 600;
  first = next_seq_of(8'h3c);
  replays = replays_asked;
  stale = events(EVT_STALE_ACK);
  hold_acks = 1'b1;
  double_acks = 1;
  issue_rsp(8'h3c, 256, 0);
  while (replays_asked == replays) @(posedge clk);
  repeat (100) @(posedge clk);
  burst_first = first;
  note_places(8'h3c, 1, 1);
  hold_acks = 1'b0;
  repeat (40) @(posedge clk);
  double_acks = 0;
  drain();
  replay_delay = 40;
  if (copies_of_seq(8'h3c, first) != 1) begin
    fail_check($sformatf("response sent %0d times", copies_of_seq(8'h3c, first)));
  end
  check_stale(stale, 1);
  check_read_idle("retry_double_ack");

  // Writes failed over to port 1 while its link is held, answered OK twice on port 1's link, in
  // port 1's register, in the handoff register and in the action stage behind it
  $display("retry_double_ack: writes failed over to a held port 1, each answered OK twice");
  cfg.same_port_retries <= 4'd1;
  stale = events(EVT_STALE_ACK);
  burst_first = next_seq_of(8'h3e);
  drop_acks[8'h3e] = -1;
  ready_forced_low[1] = 1'b1;
  for (int i = 0; i < 6; i++) issue(1'b1, PKT_WRITE, 8'h3e, 8);
  waited = 0;
  while (!(u_tx0.u_table.u_sched.ho_valid_q && u_tx1.u_table.u_peer.fr_valid_q) &&
         waited < 4 * timeout_longest()) begin
    @(posedge clk);
    waited++;
  end
  if (!(u_tx0.u_table.u_sched.ho_valid_q && u_tx1.u_table.u_peer.fr_valid_q)) begin
    fail_check("no packet waiting in the handoff registers");
  end
  note_places(8'h3e, 6, 6);
  for (int i = 0; i < 6; i++) begin
    answer_at(0, 8'h3e, burst_first + i, ACK_OK, cycle + 2 + 2 * i);
    answer_at(0, 8'h3e, burst_first + i, ACK_OK, cycle + 2 + 2 * i);
  end
  repeat (40) @(posedge clk);
  check_stale(stale, 6);
  release_burst(8'h3e, 6, extra);
  check_no_resend(8'h3e, 6);
  if (events(EVT_DEST_DOWN) != down) fail_check("a handed-over packet failed after its ACK");
  cfg.same_port_retries <= 4'd2;

  // Check that the ACKs met every place the test aims at
  foreach (places_seen[place]) begin
    $display("retry_double_ack: %0d first ACKs met a packet in the %s", places_seen[place], place);
  end
  check_place("link");
  check_place("retry register");
  check_place("action queue");
  check_place("replay fetch");
  check_place("handoff register");
  check_place("peer register");

  // ACKs that meet the action stage's decision, and a resend in the peer's response register,
  // with the short timeout of the read tests
  cfg.ack_timeout <= TimerWidth'(300);
  cfg.link_stall_limit <= '0;
  @(posedge clk);
  for (int n = 8'h40; n <= 8'h44; n += 2) issue(1'b1, PKT_WRITE, 8'(n), 4);
  drain();
  ack_in_action(8'h40, PKT_WRITE, 1, "retry");
  ack_in_action(8'h42, PKT_WRITE, 3, "failover");
  ack_in_action(8'h44, PKT_READ_REQ, 5, "failure");
  ack_in_peer_response(8'h48, 8'h4a);
endtask

function automatic void check_place(input string place);
  if (!places_seen.exists(place)) fail_check({"no first ACK met a packet in the ", place});
endfunction
