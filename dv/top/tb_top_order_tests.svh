// Destination order across a rebind

// Writes go to peers 0 and 1, each on its own port. Peer 0 holds the copies that reach it on
// port 0 for 400 cycles, and while they are held software rebinds peer 0 to port 1. Peer 0 must
// drop nothing as out of window, no packet may be sent again, and every write must arrive once
// and in order. Writes to peer 1 that leave after the rebind must meet the PIO latency limits
// while the destination table holds the writes to peer 0 for the old port's ACKs.
task automatic test_rebind_wait(); /*verilator no_inline_task*/
  int unsigned skews[NumSlices] = '{0, 3, 6};
  int ops = 80;
  longint taken = -1;
  int outstanding = 0;
  int measured;
  int busy;
  int worst;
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
  watch_ports();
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

  // Check the writes to peer 1 that left after the rebind against the limits
  check_pio_latency(1, taken, measured, busy, worst);
  $display("[%0d] %s: %0d writes to %02h after the rebind, %0d on a busy port, worst %0d cycles from W to first beat (limits %0d, %0d)",
           cycle, test_name, measured, cfg.peer_node[1], busy, worst, PioIdleLimit, PioIdleLimit + PioBusyBeats);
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
