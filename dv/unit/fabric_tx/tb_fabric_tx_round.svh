// Resend rounds, parked packets and ACKs at packet boundaries

// Snapshot of the per-packet records of one node
function automatic int max_out_of_window(input logic [NodeWidth-1:0] node, input int first,
                                         input int count);
  int worst;
  worst = 0;
  for (int s = first; s < first + count; s++) begin
    longint key;
    key = key_of(node, IncBase, SeqWidth'(s));
    if (oow_of.exists(key) && oow_of[key] > worst) worst = oow_of[key];
  end
  return worst;
endfunction

function automatic int copies_of_seq(input logic [NodeWidth-1:0] node, input int seq);
  longint key;
  key = key_of(node, IncBase, SeqWidth'(seq));
  return copies_of.exists(key) ? copies_of[key] : 0;
endfunction

function automatic int min_retry_gap();
  int gap;
  gap = 1 << 30;
  foreach (retry_gaps[i]) if (retry_gaps[i] < gap) gap = retry_gaps[i];
  return gap;
endfunction

// A burst to one node with one packet lost twice. Packets after it are first sent while it
// waits for its resend, and the later ones go out only after it.
task automatic round_lost_packet(input logic [NodeWidth-1:0] node, input int burst, input int lost);
  int retries;
  int failovers;
  int downs;
  int first;
  int worst;
  $display("resend_round: %0d packets to %0h, packet %0d lost on its first two sends", burst, node,
           lost);
  first = next_seq_of(node);
  retries = events(EVT_RETRY);
  failovers = events(EVT_FAILOVER);
  downs = events(EVT_DEST_DOWN);
  retry_gaps.delete();
  drop_copies[key_of(node, IncBase, SeqWidth'(first + lost))] = 2;
  for (int i = 0; i < burst; i++) begin
    issue(1'b1, PKT_WRITE, node, $urandom_range(1, 8));
    repeat (int'(cfg.ack_timeout) / 8) @(posedge clk);
  end
  drain();
  worst = max_out_of_window(node, first, burst);
  $display("resend_round: %0d retries, at most %0d copies of one packet out of window",
           events(EVT_RETRY) - retries, worst);
  if (events(EVT_FAILOVER) != failovers || events(EVT_DEST_DOWN) != downs) begin
    fail_check("failover or destination down on a loss within the retry limits");
  end
  if (copies_of_seq(node, first + lost) != 3) begin
    fail_check($sformatf("lost packet sent %0d times, expected 3", copies_of_seq(
               node, first + lost)));
  end
  if (worst > 2) begin
    fail_check($sformatf("a later packet was dropped out of window %0d times", worst));
  end
  for (int s = first; s < first + burst; s++) begin
    if (copies_of_seq(node, s) > 3) begin
      fail_check($sformatf("seq %0d sent %0d times", s, copies_of_seq(node, s)));
    end
  end
  if (min_retry_gap() < int'(cfg.ack_timeout)) begin
    fail_check($sformatf("a resend started %0d cycles after its copy", min_retry_gap()));
  end
endtask

// A burst to one node with the ACK of one packet lost: only that packet is sent again
task automatic round_lost_ack(input logic [NodeWidth-1:0] node, input int burst, input int lost);
  int retries;
  int first;
  $display("resend_round: %0d packets to %0h, ACK of packet %0d lost", burst, node, lost);
  first = next_seq_of(node);
  retries = events(EVT_RETRY);
  drop_ack_copies[key_of(node, IncBase, SeqWidth'(first + lost))] = 1;
  for (int i = 0; i < burst; i++) issue(1'b1, PKT_WRITE, node, $urandom_range(1, 8));
  drain();
  if (events(EVT_RETRY) - retries != 1) begin
    fail_check($sformatf("%0d retries, expected 1", events(EVT_RETRY) - retries));
  end
  if (copies_of_seq(node, first + lost) != 2) fail_check("packet with the lost ACK not resent once");
  if (max_out_of_window(node, first, burst) != 0) fail_check("copies dropped out of window");
endtask

// A burst to one node whose first ACKs are all lost: the oldest times out and every packet is
// sent again behind it in sequence order
task automatic round_all_acks(input logic [NodeWidth-1:0] node, input int burst);
  int retries;
  int first;
  $display("resend_round: %0d packets to %0h, every first ACK lost", burst, node);
  first = next_seq_of(node);
  retries = events(EVT_RETRY);
  retry_gaps.delete();
  resend_order.delete();
  resend_node = node;
  for (int s = first; s < first + burst; s++) drop_ack_copies[key_of(node, IncBase, SeqWidth'(s))] = 1;
  for (int i = 0; i < burst; i++) issue(1'b1, PKT_WRITE, node, $urandom_range(1, 8));
  drain();
  resend_node = -1;
  if (events(EVT_RETRY) - retries != burst) begin
    fail_check($sformatf("%0d retries, expected %0d", events(EVT_RETRY) - retries, burst));
  end
  if (resend_order.size() != burst) begin
    fail_check($sformatf("%0d second copies, expected %0d", resend_order.size(), burst));
  end
  for (int i = 1; i < resend_order.size(); i++) begin
    if (resend_order[i] != resend_order[i-1] + 1) begin
      fail_check($sformatf("resend of seq %0d follows seq %0d", resend_order[i],
                           resend_order[i-1]));
    end
  end
  if (max_out_of_window(node, first, burst) != 0) fail_check("copies dropped out of window");
  if (min_retry_gap() < int'(cfg.ack_timeout)) begin
    fail_check($sformatf("a resend started %0d cycles after its copy", min_retry_gap()));
  end
endtask

task automatic test_resend_round();
  sync_nodes(8'h40, 2);
  round_lost_packet(8'h40, 24, 5);
  round_lost_packet(8'h41, 24, 9);
  round_lost_ack(8'h40, 20, 7);
  round_all_acks(8'h40, 22);
  round_all_acks(8'h41, 20);
endtask

// A PIO packet to one node does not wait behind packets held for another node's round
task automatic test_round_other();
  int first;
  int pio_fire;
  int pio_beat;
  $display("round_other: a PIO packet to another node passes packets held behind a round");
  sync_nodes(8'h44, 2);
  sync_nodes(8'h46, 1);
  first = next_seq_of(8'h44);
  drop_copies[key_of(8'h44, IncBase, SeqWidth'(first))] = 2;
  for (int i = 0; i < 6; i++) issue(1'b1, PKT_WRITE, 8'h44, 8);

  // Wait until the later packets have timed out behind the lost one, then queue more
  repeat (timeout_longest() + 60) @(posedge clk);
  for (int i = 0; i < 4; i++) issue(1'b1, PKT_WRITE, 8'h44, 8);
  repeat (4) @(posedge clk);
  if (u_tx0.u_table.ent_parked == '0) fail_check("no packet parked behind the round");
  issue(1'b1, PKT_WRITE, 8'h46, 8);
  pio_fire = cycle;
  pio_beat = -1;
  while (pio_beat < 0 && cycle < pio_fire + 200) begin
    @(posedge clk);
    if (tvalid[0] && tdata[0][7:0] == 8'h46 && tdata[0][18:16] == 3'(PKT_WRITE)) pio_beat = cycle;
  end
  $display("round_other: PIO packet to node 46 on the link %0d cycles after its request",
           pio_beat - pio_fire);
  if (pio_beat < 0 || pio_beat - pio_fire > 12 + 2) begin
    fail_check("PIO packet to another node waited behind the round");
  end
  drain();
  if (max_out_of_window(8'h44, first, 10) > 2) fail_check("a held packet overtook the round");
endtask

// At a packet boundary one queued ACK goes ahead of a waiting packet, not all of them
task automatic test_ack_boundary();
  int acks_run;
  int worst_run;
  bit pio_seen;
  $display("ack_boundary: read responses and a PIO packet to their node with the ACK queue full");
  sync_nodes(8'h58, 1);
  ready_forced_low[0] = 1'b1;
  issue(1'b1, PKT_WRITE, 8'h5a, 4);
  fork
    for (int i = 0; i < 2; i++) issue_rsp(8'h58, 512, 0);
  join_none
  repeat (30) @(posedge clk);
  issue(1'b1, PKT_WRITE, 8'h58, 8);
  fork
    for (int i = 0; i < 16; i++) request_ack(0);
  join_none
  repeat (10) @(posedge clk);
  wire_order[0].delete();
  ready_forced_low[0] = 1'b0;
  wait fork;
  drain();

  // Count the ACKs sent back to back ahead of the PIO packet
  acks_run = 0;
  worst_run = 0;
  pio_seen = 1'b0;
  foreach (wire_order[0][i]) begin
    if (wire_order[0][i] == PKT_ACK) begin
      acks_run++;
    end else begin
      if (!pio_seen && acks_run > worst_run) worst_run = acks_run;
      acks_run = 0;
      if (wire_order[0][i] == PKT_WRITE && i > 0) pio_seen = 1'b1;
    end
  end
  $display("ack_boundary: %0d packets, at most %0d ACKs at a boundary ahead of the PIO packet",
           wire_order[0].size(), worst_run);
  if (worst_run > 1) fail_check($sformatf("%0d ACKs at one packet boundary", worst_run));
  if (!pio_seen) fail_check("PIO packet not seen");
endtask
