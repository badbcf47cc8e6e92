// Packets of a failed stream after the failure point

// READ_RSP starts to a peer from a mark in its list of starts
function automatic int rsp_starts(qtm_peer peer, int from);
  int count = 0;
  for (int i = from; i < peer.starts.size(); i++) if (peer.starts[i].ptype == PKT_READ_RSP) count++;
  return count;
endfunction

// A READ_RSP waits behind another whose first beat is held on a stalled port, and software resets the
// requester's destination (+resync: the peer answers the held response RESYNC, which takes the
// destination down). The held response may still finish, and the waiting one must never start.
task automatic test_dest_fail_check(); /*verilator no_inline_task*/
  bit resync = $test$plusargs("resync");
  qtm_stream_sink sink = env.fabric.sinks[0];
  qtm_peer peer = env.fabric.peers[0];
  qtm_read_req held;
  qtm_read_req waiting;
  longint taken;
  longint deadline;
  int first_start;
  int resets;
  writes_only();
  start_program(4);
  bring_up();
  env.run_slices();
  env.wait_quiet();

  // Hold port 0 after the first beat of the next packet of more than one beat
  sink.hold_after_first = 3000;
  first_start = peer.starts.size();
  queue_read(0, 'h100, 256);
  queue_read(0, 'h800, 64);
  $display("[%0d] %s: two reads from peer 0, port 0 held after the first beat of a packet", cycle, test_name);
  deadline = cycle + 5000;
  while (sink.stall_burst == 0 && cycle < deadline) @(posedge clk_i);
  held = read_req(0, 0);
  waiting = read_req(0, 1);
  if (held == null || waiting == null || rsp_starts(peer, first_start) != 1) begin
    fail("the first response never started on port 0");
    finish_test();
  end

  // Give the second response time to be fetched and queued behind the first
  repeat (600) @(posedge clk_i);
  if (rsp_starts(peer, first_start) != 1) fail("the second response started although port 0 is held");
  foreach (peer.starts[i])
    if (i >= first_start) $display("[%0d] %s: started before the failure: %s on port %0d at %0d", cycle, test_name,
                                   peer.starts[i].describe(), peer.starts[i].port, peer.starts[i].first_cycle);

  // Both responses fail with the reset; the held one may still arrive once
  held.optional = 1;
  waiting.optional = 1;
  waiting.failed = 1;
  env.sb.reads.close(held);
  env.sb.reads.close(waiting);
  if (resync) begin
    int points = peer.fail_at.size();
    qtm_packet first = null;
    for (int i = first_start; i < peer.starts.size() && first == null; i++)
      if (peer.starts[i].ptype == PKT_READ_RSP) first = peer.starts[i];
    void'(peer.send_ack_as(first, 0, ACK_RESYNC));
    $display("[%0d] %s: RESYNC sent for %s", cycle, test_name, first.describe());
    deadline = cycle + 2000;
    while (peer.fail_at.size() == points && cycle < deadline) @(posedge clk_i);
    if (peer.fail_at.size() == points) fail("the RESYNC was not taken as a failure point");
    repeat (DownAllowance + 100) @(posedge clk_i);
  end else begin
    resets = env.apb.dest_resets;
    send_dest_cmd(cfg.peer_node[0], 0, 1, taken);
    $display("[%0d] %s: destination %02h reset, BUSY read clear at %0d", cycle, test_name, cfg.peer_node[0], taken);
    if (env.apb.dest_resets != resets + 1) fail("the APB agent did not see the reset taken");
    repeat (100) @(posedge clk_i);
  end
  sink.stall_burst = 0;
  $display("[%0d] %s: port 0 let go", cycle, test_name);

  env.wait_quiet();
  foreach (peer.starts[i])
    if (i >= first_start && peer.starts[i].ptype == PKT_READ_RSP)
      $display("%s: %s on port %0d at %0d", test_name, peer.starts[i].describe(), peer.starts[i].port,
               peer.starts[i].first_cycle);
  $display("[%0d] %s: %0d packets to %02h started after a failure point", cycle, test_name, peer.late_starts,
           peer.node);
  expect_event(EVT_DEST_DOWN, 1);
  finish_test();
endtask

task automatic run_dest_fail_check_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "top_dest_fail_check": test_dest_fail_check();
    default: found = 1'b0;
  endcase
endtask
