// Destination resets against waiting requests and late downs

// Port 0's intake of packets to the watched node, and the updates of that node
int intake_cycle[$];
pkt_type_e intake_type[$];
bit intake_failed[$];
int pulse_cycle;
bit pulse_waiting;
int denied_cycle;
int down_cycle[$];
int down_port[$];
bit watch_changes;

task automatic watch_node_changes(input logic [NodeWidth-1:0] node);
  intake_cycle.delete();
  intake_type.delete();
  intake_failed.delete();
  down_cycle.delete();
  down_port.delete();
  pulse_cycle = -1;
  pulse_waiting = 1'b0;
  denied_cycle = -1;
  watch_changes = 1'b1;
  fork
    while (watch_changes) begin
      @(posedge clk);
      if (txq0.valid && txq0.ready && txq0.req.dst == node) begin
        intake_cycle.push_back(cycle);
        intake_type.push_back(txq0.req.ptype);
        intake_failed.push_back(u_tx0.u_table.u_intake.load_fails_o);
      end
      if (txq0.reset_valid && txq0.reset_node == node) begin
        pulse_cycle = cycle;
        pulse_waiting = txq0.valid && !txq0.ready && txq0.req.dst == node;
      end
      if (ack_in0.valid && ack_in0.node == node && ack_in0.status == ACK_DENIED) denied_cycle = cycle;
      if (upd0.valid && upd0.ready && 2'(upd0.op) == NodeDown && upd0.node == node) begin
        down_cycle.push_back(cycle);
        down_port.push_back(0);
      end
      if (upd1.valid && upd1.ready && 2'(upd1.op) == NodeDown && upd1.node == node) begin
        down_cycle.push_back(cycle);
        down_port.push_back(1);
      end
    end
  join_none
endtask

// Find the first non-ACK first beat to a node after an entry of the log
function automatic int first_packet_to(input logic [NodeWidth-1:0] node, input int since);
  for (int i = since; i < first_beats.size(); i++) begin
    if (first_beats[i].hdr.dst == node && first_beats[i].hdr.ptype != PKT_ACK) return i;
  end
  return -1;
endfunction

// A write or, with +read, a PIO read to 2a waits in port 0's queue register of the destination
// table behind a stalled link when software resets 2a. A write to 2a follows it.
task automatic test_reset_register(); /*verilator no_inline_task*/
  localparam logic [NodeWidth-1:0] Node = 8'h2a;
  bit read;
  pkt_type_e ptype;
  string what;
  logic [IncWidth-1:0] inc;
  int waited;
  int downs;
  int fails;
  int since;
  int found;

  read = $test$plusargs("read");
  ptype = read ? PKT_READ_REQ : PKT_WRITE;
  what = read ? "reset_register read" : "reset_register";
  $display("%s: a %s to 2a waits in port 0's queue register when 2a is reset", what,
           ptype.name());
  issue(1'b1, PKT_WRITE, Node, 4);
  issue(1'b1, PKT_WRITE, 8'h2e, 4);
  drain();
  inc = inc_of(Node);
  old_inc[Node] = inc;
  old_start.delete(Node);
  watch_old_starts();
  watch_node_changes(Node);

  // Hold port 0's link until its input stops taking writes to 2e
  ready_forced_low[0] = 1'b1;
  waited = 0;
  while (txq0.ready && waited < 40) begin
    issue(1'b1, PKT_WRITE, 8'h2e, 8);
    repeat (4) @(posedge clk);
    waited++;
  end
  if (txq0.ready) fail_check("port 0 still takes packets behind its held link");

  // Queue the request, then reset 2a and queue a write behind it
  issue(1'b1, ptype, Node, 8, 1'b0);
  repeat (2) @(posedge clk);
  if (!u_node.txq_reg_valid_q[0] || u_node.txq_reg_q[0].req.dst != Node)
    fail_check($sformatf("%s to 2a not waiting in port 0's queue register", ptype.name()));
  downs = events(EVT_DEST_DOWN);
  fails = fail_reports;
  node_command(NodeReset, Node, 1'b0);
  node_inc[int'(Node)] = inc + 1'b1;
  repeat (2) @(posedge clk);
  $display("%s: reset taken at cycle %0d, transmitters take it at %0d with the %s %s",
           what, reset_taken[Node], pulse_cycle, ptype.name(),
           pulse_waiting ? "waiting at port 0's input" : "not waiting");
  if (pulse_cycle != reset_taken[Node] + 1)
    fail_check($sformatf("%s: reset reached the transmitters at cycle %0d, taken at %0d", what,
                         pulse_cycle, reset_taken[Node]));
  if (!pulse_waiting) fail_check({what, ": request not waiting when port 0 took the reset"});
  since = first_beats.size();
  issue(1'b1, PKT_WRITE, Node, 8);
  repeat (200) @(posedge clk);
  $display("%s: port 0 resumes", what);
  ready_forced_low[0] = 1'b0;
  drain();
  watch_changes = 1'b0;
  watch_starts = 1'b0;

  // Port 0 must take the old request failed and the new write live
  foreach (intake_cycle[i]) begin
    $display("%s: port 0 takes %s to 2a at cycle %0d, %s", what, intake_type[i].name(),
             intake_cycle[i], intake_failed[i] ? "failed" : "live");
  end
  if (intake_cycle.size() != 2) begin
    fail_check($sformatf("%s: port 0 took %0d packets to 2a after the reset, expected 2", what,
                         intake_cycle.size()));
  end else begin
    if (intake_type[0] != ptype || !intake_failed[0])
      fail_check($sformatf("%s: %s waiting at the reset not taken failed", what, ptype.name()));
    if (intake_type[1] != PKT_WRITE || intake_failed[1])
      fail_check({what, ": write after the reset taken failed"});
  end

  // Count the failure once, answer a read once and free every entry
  $display("%s: EVT_DEST_DOWN +%0d, failed reads reported +%0d, free entries %0d and %0d", what,
           events(EVT_DEST_DOWN) - downs, fail_reports - fails, u_tx0.u_table.free_count_q,
           u_tx1.u_table.free_count_q);
  if (events(EVT_DEST_DOWN) - downs != 1)
    fail_check($sformatf("%s: %0d destination down events, expected 1", what,
                         events(EVT_DEST_DOWN) - downs));
  if (fail_reports - fails != int'(read))
    fail_check($sformatf("%s: %0d failed reads reported, expected %0d", what,
                         fail_reports - fails, read));
  else if (read && last_fail_node != Node)
    fail_check($sformatf("%s: failed read reported for node %0h", what, last_fail_node));
  if (u_tx0.u_table.free_count_q != TxEntries || u_tx1.u_table.free_count_q != TxEntries)
    fail_check({what, ": entries left in use"});

  // The write must open the new incarnation
  found = first_packet_to(Node, since);
  if (found < 0) begin
    fail_check({what, ": nothing sent to 2a after the reset"});
  end else begin
    $display("%s: %s to 2a leaves on port %0d at cycle %0d with inc %0h seq %0d sync %0d", what,
             first_beats[found].hdr.ptype.name(), first_beats[found].port,
             first_beats[found].cycle, first_beats[found].hdr.inc, first_beats[found].hdr.seq,
             first_beats[found].hdr.sync);
    if (first_beats[found].hdr.ptype != PKT_WRITE || first_beats[found].hdr.inc != inc + 1'b1 ||
        first_beats[found].hdr.seq != 0 || !first_beats[found].hdr.sync)
      fail_check($sformatf("%s: first packet to 2a after the reset is not the new sync write",
                           what));
  end
  void'(check_old_starts(what, Node));
endtask

// Node 2a has a PIO read that the peer lost, and a software reset of 2a is presented `offset`
// cycles after an ACK DENIED for the read arrives. A write to 2a 40 cycles after the reset must
// leave in the new incarnation.
task automatic reset_after_denied_case(input int offset);
  localparam logic [NodeWidth-1:0] Node = 8'h2a;
  pending_ack_t item;
  pkt_hdr_t read;
  string what;
  int downs;
  int fails;
  int since;
  int found;
  int at;

  what = $sformatf("reset_after_denied +%0d", offset);
  issue(1'b1, PKT_WRITE, Node, 4);
  drain();
  send_lost_read(Node, read);
  watch_node_changes(Node);
  downs = events(EVT_DEST_DOWN);
  fails = fail_reports;

  // Answer the read DENIED and reset 2a at the chosen offset
  at = cycle + 30;
  item.due = at;
  item.port = 0;
  item.ack.node = Node;
  item.ack.seq = read.seq;
  item.ack.inc = read.inc;
  item.ack.tag = read.tag;
  item.ack.status = ACK_DENIED;
  pending.push_back(item);
  node_command_at(NodeReset, Node, 1'b0, at + offset);
  node_inc[int'(Node)] = read.inc + 1'b1;
  repeat (40) @(posedge clk);
  foreach (down_cycle[i]) begin
    $display("%s: table takes NodeDown of 2a from port %0d at cycle %0d, %0d after the reset",
             what, down_port[i], down_cycle[i], down_cycle[i] - reset_taken[Node]);
  end
  $display("%s: ACK DENIED at cycle %0d, reset presented at %0d and taken at %0d", what,
           denied_cycle, at + offset, reset_taken[Node]);

  // The table takes the down from port 0 ahead of a command presented in the same cycle
  if (denied_cycle != at || reset_taken[Node] < at + offset || reset_taken[Node] > at + offset + 1)
    fail_check($sformatf("%s: ACK at %0d and reset at %0d, planned %0d and %0d", what,
                         denied_cycle, reset_taken[Node], at, at + offset));
  check_failure_counts(what, downs, 1, fails, 1'b1, read);

  // Write to 2a once BUSY has long read 0
  downs = events(EVT_DEST_DOWN);
  since = first_beats.size();
  issue(1'b1, PKT_WRITE, Node, 8);
  repeat (300) @(posedge clk);
  watch_changes = 1'b0;
  found = first_packet_to(Node, since);
  if (found < 0) begin
    fail_check($sformatf("%s: write to 2a issued 40 cycles after the reset was failed (EVT_DEST_DOWN +%0d, nothing on either port)",
                         what, events(EVT_DEST_DOWN) - downs));
  end else begin
    $display("%s: write to 2a leaves on port %0d with inc %0h seq %0d sync %0d", what,
             first_beats[found].port, first_beats[found].hdr.inc, first_beats[found].hdr.seq,
             first_beats[found].hdr.sync);
    if (first_beats[found].hdr.ptype != PKT_WRITE ||
        first_beats[found].hdr.inc != read.inc + 1'b1 || first_beats[found].hdr.seq != 0 ||
        !first_beats[found].hdr.sync)
      fail_check({what, ": first packet to 2a after the reset is not the new sync write"});
    if (events(EVT_DEST_DOWN) != downs)
      fail_check($sformatf("%s: %0d destination down events for the write", what,
                           events(EVT_DEST_DOWN) - downs));
  end
  drain();

  // Bring a node that went down again back for the next offset
  if (found < 0) begin
    node_command(NodeReset, Node, 1'b0);
    node_inc[int'(Node)] = read.inc + 2'd2;
  end
endtask

task automatic test_reset_after_denied(); /*verilator no_inline_task*/
  $display("reset_after_denied: ACK DENIED for a lost read to 2a, reset of 2a 0 to 3 cycles later");
  old_inc.delete();
  watch_old_starts();
  for (int offset = 0; offset <= 3; offset++) reset_after_denied_case(offset);
  watch_starts = 1'b0;
endtask
