// Destination order across a rebind

// Writes go to peers 0 and 1, each on its own port. Peer 0 holds the copies that reach it on
// port 0 for 400 cycles, and while they are held software rebinds peer 0 to port 1. Peer 0 must
// drop nothing as out of window, no packet may be sent again, and every write must arrive once
// and in order. The test prints how long writes to peer 1 waited while the destination table
// held the next write to peer 0 for the old port's ACKs.
task automatic test_rebind_wait(); /*verilator no_inline_task*/
  int unsigned skews[NumSlices] = '{0, 3, 6};
  int ops = 80;
  longint taken = -1;
  int outstanding = 0;
  int measured = 0;
  int worst = 0;
  int worst_op = -1;
  cfg.ack_timeout = 3000;
  writes_only();
  env.build_program(ops);
  foreach (env.plan[i]) aim_op(i, i % 2);
  env.deal(skews);
  foreach (env.slices[s]) begin
    env.slices[s].eager = 1;
    foreach (env.slices[s].pause[i]) if (i != 0) env.slices[s].pause[i] = 10 + $urandom_range(10);
  end
  env.sb.latency_from = 0;
  env.fabric.peers[0].check_resend_order = 1;
  bring_up();
  fork
    env.run_slices();
    begin
      // Rebind once peer 0 holds writes on their way
      while (env.sb.delivered[0] < 10) @(posedge clk_i);
      env.fabric.peers[0].hold_port = 0;
      env.fabric.peers[0].hold_until = cycle + 400;
      repeat (60) @(posedge clk_i);
      outstanding = qtm_tx_pkg::TxEntries - int'(dut.u_fabric_tx0.u_table.free_count_q);
      send_dest_cmd(cfg.peer_node[0], 1, 0, taken);
      $display("[%0d] %s: %02h bound to port 1 with %0d entries outstanding on port 0, taken by cycle %0d",
               cycle, test_name, cfg.peer_node[0], outstanding, taken);
    end
  join
  env.wait_quiet();
  env.fabric.peers[0].hold_port = -1;

  // Report the writes to peer 1 that left after the rebind
  foreach (env.sb.latency[i]) begin
    int op = env.sb.latency_op[i];
    longint from = env.sb.latency_first[i] - env.sb.latency[i];
    if (env.plan[op].peer != 1 || from < taken) continue;
    measured++;
    if (env.sb.latency[i] > worst) begin
      worst = env.sb.latency[i];
      worst_op = op;
    end
  end
  $display("[%0d] %s: %0d writes to %02h after the rebind, worst %0d cycles from W to first beat (op %0d)",
           cycle, test_name, measured, cfg.peer_node[1], worst, worst_op);
  if (outstanding == 0) fail("nothing was outstanding on port 0 at the rebind");
  if (measured == 0) fail("no write to peer 1 after the rebind");
  if (env.fabric.peers[0].out_of_window != 0)
    fail($sformatf("%02h dropped %0d copies as out of window", cfg.peer_node[0], env.fabric.peers[0].out_of_window));
  expect_event(EVT_RETRY, 0, 0);
  expect_event(EVT_DEST_DOWN, 0, 0);
  finish_test();
endtask

// Run the named test if it belongs here
task automatic run_order_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "top_rebind_wait": test_rebind_wait();
    default: found = 1'b0;
  endcase
endtask
