// Fabric transmitter tests

// PIO write latency limits of the specification, in cycles with tready high
localparam int PioIdleLimit = 12;
localparam int PioBusyBeats = 34;

// Cycles in which each transmit channel presented a beat, and the ACKs started since the previous
// other packet, by the cycle of the next other packet's first beat
bit port_busy[NumPorts][longint];
longint rsp_started[NumPorts] = '{default: -1};
int acks_in_row[NumPorts];
int acks_before[NumPorts][longint];
longint ack_starts[NumPorts][$];

// Cycle in which BUSY of DEST_CMD last cleared, the cycle in which each transmitter then took the
// destination notice, and whether a request waited in its queue register before the notice
bit dest_busy_seen;
longint dest_busy_cleared = -1;
longint notice_taken[NumPorts] = '{default: -1};
bit notice_waited[NumPorts];

always @(posedge clk_i) begin
  if (dest_busy_seen && !dut.u_csr.cmd_i.dest_busy_q) begin
    dest_busy_cleared = cycle;
    foreach (notice_taken[p]) begin
      notice_taken[p]  = -1;
      notice_waited[p] = 0;
    end
  end
  dest_busy_seen = dut.u_csr.cmd_i.dest_busy_q;
  if (dest_busy_cleared >= 0) begin
    if (notice_taken[0] < 0) begin
      if (dut.txq0.valid && dut.txq0.ready && dut.txq0.req.ptype == PKT_NONE) notice_taken[0] = cycle;
      else if (dut.u_tx_node.txq_reg_valid_q[0]) notice_waited[0] = 1;
    end
    if (notice_taken[1] < 0) begin
      if (dut.txq1.valid && dut.txq1.ready && dut.txq1.req.ptype == PKT_NONE) notice_taken[1] = cycle;
      else if (dut.u_tx_node.txq_reg_valid_q[1]) notice_waited[1] = 1;
    end
  end
end

// Helpers -------------------------------------------------------------------

task automatic watch_port_use(int port);
  virtual qtm_tb_stream_if vif = env.fabric.sinks[port].vif;
  bit presenting = 0;
  forever begin
    @(posedge clk_i);
    if (!rst_n) begin
      presenting = 0;
      continue;
    end
    if (vif.tvalid) port_busy[port][cycle] = 1;
    if (vif.tvalid && !presenting) begin
      presenting = 1;
      if (vif.tdata[18:16] == PKT_ACK) begin
        acks_in_row[port]++;
        ack_starts[port].push_back(cycle);
      end else begin
        acks_before[port][cycle] = acks_in_row[port];
        acks_in_row[port] = 0;
      end
      if (vif.tdata[18:16] == PKT_READ_RSP) rsp_started[port] = cycle;
    end
    if (vif.tvalid && vif.tready && vif.tlast) presenting = 0;
  end
endtask

task automatic watch_ports();
  for (int p = 0; p < NumPorts; p++) begin
    automatic int port = p;
    fork
      watch_port_use(port);
    join_none
  end
endtask

// The limit for a packet whose last W handshake was at from: 12 cycles if the port stayed idle until
// the packet could have started, plus the packet in progress and one ACK if it was busy
function automatic int pio_limit(int port, longint from, longint first);
  for (longint c = from; c <= from + PioIdleLimit && c < first; c++)
    if (port_busy[port].exists(c)) return PioIdleLimit + PioBusyBeats;
  return PioIdleLimit;
endfunction

function automatic void writes_only();
  cfg.weight_write = 100;
  cfg.weight_irq = 0;
  cfg.weight_read = 0;
  cfg.weight_local = 0;
  cfg.weight_bad = 0;
endfunction

function automatic void aim_op(int index, int peer);
  env.plan[index].kind = OP_WRITE;
  env.plan[index].peer = peer;
  env.plan[index].build(cfg);
endfunction

// Destination command: rebind, or reset with reset set; returns the cycle in which BUSY read clear
task automatic send_dest_cmd(bit [NodeWidth-1:0] node, int port, bit reset, output longint taken);
  bit [ApbDataWidth-1:0] value = 0;
  value[qtm_reg_pkg::DestCmdNodeLsb+:8] = node;
  value[qtm_reg_pkg::DestCmdPortLsb] = 1'(port);
  value[qtm_reg_pkg::DestCmdResetLsb] = reset;
  env.apb.write(qtm_reg_pkg::RegDestCmd, value);
  do env.apb.read(qtm_reg_pkg::RegDestCmd, value); while (value[qtm_reg_pkg::DestCmdBusyLsb]);
  taken = cycle;
endtask

// Check the measured PIO packets to one peer that left at or after a cycle against the limits
task automatic check_pio_latency(int peer, longint since, output int measured, output int busy, output int worst);
  measured = 0;
  busy = 0;
  worst = 0;
  foreach (env.sb.latency[i]) begin
    int op = env.sb.latency_op[i];
    int port = env.sb.latency_port[i];
    longint first = env.sb.latency_first[i];
    longint from = first - env.sb.latency[i];
    int limit;
    if (env.plan[op].peer != peer || from < since) continue;
    limit = pio_limit(port, from, first);
    measured++;
    if (limit > PioIdleLimit) busy++;
    if (env.sb.latency[i] > worst) worst = env.sb.latency[i];
    if (env.sb.latency[i] > limit)
      fail($sformatf("op %0d to %02h on port %0d: %0d cycles from W to first beat, %s port limit %0d",
                     op, cfg.peer_node[peer], port, env.sb.latency[i], limit > PioIdleLimit ? "busy" : "idle", limit));
  end
endtask

// Resend order ----------------------------------------------------------------

// Bursts of 24 writes to each node on its own port, the first three back to back and the last three
// spread over several ACK timeouts with the ports held now and then, so that new packets start
// while older ones wait for their resend. The peers lose the k-th packet, its ACK, or several
// packets and ACKs of one burst. In the last burst they hold every copy on the bound port until the
// hub fails over, then let the held copies arrive late. Resends must come in sequence order, every
// packet must arrive once and in order, and no destination may go down.
task automatic test_resend_order(); /*verilator no_inline_task*/
  localparam int Bursts = 6;
  localparam int PerNode = 24;
  localparam int Spread = 50;
  int unsigned skews[NumSlices] = '{0, 3, 6};
  int burst_ops = PerNode * NumPorts;
  bit feeding = 1;
  int spread_loss[NumPorts];
  cfg.ack_timeout = 800;
  cfg.same_port_retries = 3;
  cfg.other_port_retries = 3;
  cfg.peer_window = 12;
  cfg.peer_len_max = 64;
  cfg.peer_max_sends = 12;
  cfg.fault_drop_percent = 2;
  cfg.fault_corrupt_percent = 2;
  cfg.fault_dup_percent = 5;
  cfg.fault_delay_percent = 5;
  cfg.other_port_percent = 30;
  writes_only();
  env.build_program(Bursts * burst_ops);
  foreach (env.plan[i]) aim_op(i, i % NumPorts);
  env.deal(skews);
  foreach (env.slices[s]) begin
    env.slices[s].eager = 1;
    foreach (env.slices[s].pause[i])
      if (i != 0) env.slices[s].pause[i] = i % burst_ops == 0 ? 8000 : i >= 3 * burst_ops ? Spread : 0;
  end

  // Losses by sequence number, which equals the packet's number to its node
  for (int p = 0; p < NumPorts; p++) begin
    qtm_peer peer = env.fabric.peers[p];
    peer.check_resend_order = 1;
    for (int b = 0; b < Bursts - 1; b++) begin
      int k = b * PerNode + $urandom_range(PerNode - 6, 2);
      if (b == 3) spread_loss[p] = k;
      case (b)
        0, 3: peer.lose_copy[k] = 1;
        1: peer.lose_ack[k] = 1;
        2: begin
          peer.lose_copy[k] = 2;
          peer.lose_ack[k+2] = 1;
          peer.lose_copy[k+4] = 1;
        end
        default: begin
          peer.lose_ack[k] = 1;
          peer.lose_copy[k+3] = 1;
        end
      endcase
      $display("%s: node %02h burst %0d loses around seq %0d", test_name, peer.node, b, k);
    end
  end
  bring_up();
  fork
    begin
      env.run_slices();
      feeding = 0;
    end
    // Inbound writes on both ports, so that ACKs, duplicates and late copies share the ports
    while (feeding) begin
      foreach (env.fabric.peers[p]) if (env.fabric.peers[p].pending.size() < 2) env.queue_peer_writes(p, 1, 0);
      repeat (150) @(posedge clk_i);
    end
    // The lost packet of the first spread burst finds its port held when it times out, so that new
    // packets are voted while its resend waits
    for (int p = 0; p < NumPorts; p++) begin
      automatic int peer = p;
      fork
        begin
          while (env.fabric.peers[peer].lose_copy[spread_loss[peer]] != 0) @(posedge clk_i);
          repeat (cfg.ack_timeout - 100) @(posedge clk_i);
          env.fabric.sinks[env.fabric.peers[peer].home_port].stall_burst = 400;
          $display("[%0d] %s: port %0d held for 400 cycles as seq %0d times out", cycle, test_name,
                   env.fabric.peers[peer].home_port, spread_loss[peer]);
        end
      join_none
    end
    begin
      // Spread bursts: hold one port now and then, before a packet or after its first beat, up to past
      // the ACK timeout, so that resends and new packets wait together
      while (env.slices[0].results.size() <= 3 * burst_ops) @(posedge clk_i);
      while (env.slices[0].results.size() <= (Bursts - 1) * burst_ops) begin
        int port = $urandom_range(NumPorts - 1);
        int unsigned length = $urandom_range(cfg.ack_timeout + 400, 100);
        repeat ($urandom_range(1500, 300)) @(posedge clk_i);
        if ($urandom_range(1)) env.fabric.sinks[port].hold_after_first = length;
        else env.fabric.sinks[port].stall_burst = length;
      end
    end
    begin
      // Last burst: from its third op on, hold the bound port's copies until after the failover, then
      // let them arrive
      while (env.slices[0].results.size() <= (Bursts - 1) * burst_ops + 2) @(posedge clk_i);
      foreach (env.fabric.peers[p]) begin
        env.fabric.peers[p].hold_port = env.fabric.peers[p].home_port;
        env.fabric.peers[p].hold_until = cycle + (1 + cfg.same_port_retries) * cfg.ack_timeout + 4000;
      end
      $display("[%0d] %s: copies on the bound ports held until cycle %0d", cycle, test_name,
               env.fabric.peers[0].hold_until);
    end
  join
  env.wait_quiet();

  foreach (env.fabric.peers[p]) begin
    qtm_peer peer = env.fabric.peers[p];
    foreach (peer.lose_copy[seq])
      if (peer.lose_copy[seq] != 0) fail($sformatf("node %02h: seq %0d never lost", peer.node, seq));
    foreach (peer.lose_ack[seq])
      if (peer.lose_ack[seq] != 0) fail($sformatf("node %02h: ACK of seq %0d never lost", peer.node, seq));
    $display("[%0d] %s: node %02h: %0d copies out of window, %0d duplicates, %0d resends overtook an older packet",
             cycle, test_name, peer.node, peer.out_of_window, peer.duplicates, peer.overtakes);
    if (peer.duplicates == 0) fail($sformatf("node %02h saw no duplicate", peer.node));
    peer.check_give_ups();
  end
  expect_event(EVT_FAILOVER, NumPorts);
  expect_event(EVT_DEST_DOWN, 0, 0);
  finish_test();
endtask

// PIO latency on the live port ---------------------------------------------------

// Peer 0 keeps twelve 512-byte reads in flight while port 0 stalls past the link stall limit, so its
// responses hand over to port 1. PIO writes to peer 1 on port 1 must meet the limits throughout.
task automatic test_link_stall_pio_reads(); /*verilator no_inline_task*/
  int unsigned skews[NumSlices] = '{0, 3, 9};
  int ops = 80;
  int stall_op = 12;
  longint stall_at = -1;
  bit loading = 1;
  int measured;
  int busy;
  int worst;
  cfg.link_stall_limit = 1500;
  cfg.ack_timeout = 3000;
  cfg.peer_window = 32;
  cfg.rx_gap_percent = 0;
  set_latency(60, 60, 60);
  foreach (env.fabric.sources[p]) env.fabric.sources[p].gap_percent = 0;
  env.sb.reads.check_port = 0;
  writes_only();
  env.build_program(ops);
  foreach (env.plan[i]) aim_op(i, 1);
  env.deal(skews);
  foreach (env.slices[s]) begin
    env.slices[s].eager = 1;
    foreach (env.slices[s].pause[i]) if (i != 0) env.slices[s].pause[i] = 150 + $urandom_range(100);
  end
  env.sb.latency_from = 0;
  env.fabric.peers[0].check_resend_order = 1;
  bring_up();
  watch_ports();
  fork
    begin
      env.run_slices();
      loading = 0;
    end
    while (loading) begin
      while (env.sb.reads.in_flight(0) + env.fabric.peers[0].pending.size() < 12)
        queue_read(0, 32 * $urandom_range((cfg.in_span - MaxPayloadBytes) / 32, 0), MaxPayloadBytes);
      @(posedge clk_i);
    end
    begin
      // Stall port 0 for good; the requester sends on port 1 from then on, because its ACKs on
      // port 0 are stuck behind the stalled beat
      while (env.slices[0].results.size() <= stall_op) @(posedge clk_i);
      env.fabric.sinks[0].stall_burst = 32'h3fff_ffff;
      env.fabric.peers[0].home_port = 1;
      stall_at = cycle;
      $display("[%0d] %s: port 0 held with %0d reads in flight", cycle, test_name, env.sb.reads.in_flight(0));
    end
  join

  // Let the stalled beat go, then settle
  env.fabric.sinks[0].stall_burst = 0;
  wait_reads();
  env.wait_quiet();

  check_pio_latency(1, stall_at + cfg.link_stall_limit, measured, busy, worst);
  $display("[%0d] %s: %0d PIO packets on port 1 while port 0 was down, %0d on a busy port, worst %0d cycles",
           cycle, test_name, measured, busy, worst);
  check_pio_latency(1, 0, measured, busy, worst);
  $display("[%0d] %s: %0d PIO packets in all, %0d on a busy port, worst %0d cycles (limits %0d idle, %0d busy)",
           cycle, test_name, measured, busy, worst, PioIdleLimit, PioIdleLimit + PioBusyBeats);
  if (busy == 0) fail("no PIO packet met a busy port");
  expect_event(EVT_LINK_STALL, 1, 1);
  expect_event(EVT_DEST_DOWN, 0, 0);
  finish_test();
endtask

// Port 0 is held after the first beat of a READ_RSP to peer 0, past the link stall limit, so the
// response is fetched again and sent on port 1. Once every read has been answered the link is let go
// and the rest of the first copy leaves on port 0. Both copies must carry data of a majority fetch.
task automatic test_link_stall_rsp_resume(); /*verilator no_inline_task*/
  int unsigned skews[NumSlices] = '{0, 3, 9};
  int ops = 40;
  int held_after = 8;
  longint held_at = -1;
  bit loading = 1;
  bit found = 0;
  bit [SeqWidth-1:0] stuck_seq;
  longint stuck_start = -1;
  int copies[NumPorts];
  int duplicates;
  cfg.link_stall_limit = 1500;
  cfg.ack_timeout = 3000;
  cfg.peer_window = 32;
  cfg.rx_gap_percent = 0;
  set_latency(60, 60, 60);
  foreach (env.fabric.sources[p]) env.fabric.sources[p].gap_percent = 0;
  env.sb.reads.check_port = 0;
  writes_only();
  env.build_program(ops);
  foreach (env.plan[i]) aim_op(i, 1);
  env.deal(skews);
  foreach (env.slices[s]) begin
    env.slices[s].eager = 1;
    foreach (env.slices[s].pause[i]) if (i != 0) env.slices[s].pause[i] = 150 + $urandom_range(100);
  end
  env.fabric.peers[0].check_resend_order = 1;
  bring_up();
  fork
    begin
      env.run_slices();
      loading = 0;
    end
    while (loading) begin
      while (env.sb.reads.in_flight(0) + env.fabric.peers[0].pending.size() < 8)
        queue_read(0, 32 * $urandom_range((cfg.in_span - MaxPayloadBytes) / 32, 0), MaxPayloadBytes);
      @(posedge clk_i);
    end
    begin
      // Hold port 0 behind the first beat of its next long packet, a READ_RSP; the requester sends
      // on port 1 from then on, because its ACKs on port 0 would wait behind the held beat
      while (env.sb.reads.closed_count[0] < held_after) @(posedge clk_i);
      env.fabric.sinks[0].hold_after_first = 32'h3fff_ffff;
      env.fabric.peers[0].home_port = 1;
      held_at = cycle;
      $display("[%0d] %s: port 0 to be held after the first beat of its next READ_RSP", cycle, test_name);
    end
  join

  // Let the held beat go once every read has been answered, then settle
  wait_reads();
  duplicates = env.fabric.peers[0].duplicates;
  env.fabric.sinks[0].stall_burst = 0;
  env.fabric.sinks[0].hold_after_first = 0;
  env.wait_quiet();

  // Find the held response, the first READ_RSP started on port 0 after the hold was set
  foreach (env.fabric.peers[0].starts[i]) begin
    qtm_packet hdr = env.fabric.peers[0].starts[i];
    if (!found && hdr.port == 0 && hdr.ptype == PKT_READ_RSP && hdr.first_cycle >= held_at) begin
      found = 1;
      stuck_seq = hdr.seq;
      stuck_start = hdr.first_cycle;
    end
  end
  copies = '{default: 0};
  if (found)
    foreach (env.fabric.peers[0].starts[i]) begin
      qtm_packet hdr = env.fabric.peers[0].starts[i];
      if (hdr.ptype == PKT_READ_RSP && hdr.seq == stuck_seq) copies[hdr.port]++;
    end
  $display("[%0d] %s: seq %0d held on port 0 from %0d, copies started %0d on port 0 and %0d on port 1", cycle,
           test_name, stuck_seq, stuck_start, copies[0], copies[1]);
  $display("[%0d] %s: %0d duplicates at %02h before the release, %0d after", cycle, test_name, duplicates,
           cfg.peer_node[0], env.fabric.peers[0].duplicates);
  if (!found) fail("no READ_RSP was held on port 0");
  else if (copies[1] == 0) fail($sformatf("held seq %0d was never sent on port 1", stuck_seq));
  if (env.fabric.peers[0].duplicates != duplicates + 1)
    fail("the rest of the held copy did not arrive once as a duplicate");
  expect_event(EVT_LINK_STALL, 1, 1);
  expect_event(EVT_DEST_DOWN, 0, 0);
  finish_test();
endtask

// Writes to peer 0 lose their copies until the hub fails over to port 1 (+stall: port 0 stalls past
// the link stall limit instead). PIO writes to peer 1, bound to port 1, must meet the limits while
// port 0's packets move to port 1.
task automatic test_failover_pio_latency(); /*verilator no_inline_task*/
  int unsigned skews[NumSlices] = '{0, 3, 9};
  bit by_stall = $test$plusargs("stall");
  int ops = 150;
  bit loading = 1;
  longint trigger_at = -1;
  int measured;
  int busy;
  int worst;
  cfg.ack_timeout = by_stall ? 2500 : 600;
  cfg.same_port_retries = 1;
  cfg.other_port_retries = 3;
  cfg.link_stall_limit = 1500;
  writes_only();
  env.build_program(ops);
  foreach (env.plan[i]) aim_op(i, i % 3 == 2 ? 1 : 0);
  env.deal(skews);

  // Issue each write to peer 1 right behind one to peer 0. Its last W handshake then follows that of
  // the write to peer 0 by a few cycles, so once peer 0 is on port 1 the older packet is on port 1
  // within 12 cycles of it.
  foreach (env.slices[s]) begin
    env.slices[s].eager = 1;
    foreach (env.slices[s].pause[i])
      if (i != 0) env.slices[s].pause[i] = env.plan[i].peer == 1 ? 0 : 30 + $urandom_range(50);
  end
  env.sb.latency_from = 0;
  env.fabric.peers[0].check_resend_order = 1;
  bring_up();
  watch_ports();
  fork
    begin
      env.run_slices();
      loading = 0;
    end
    begin
      while (env.sb.delivered[0] < 10) @(posedge clk_i);
      trigger_at = cycle;
      if (by_stall) begin
        env.fabric.sinks[0].stall_burst = 5000;
        $display("[%0d] %s: port 0 held for 5000 cycles", cycle, test_name);
        // Keep ACKs going out on port 1, so that writes to peer 1 meet a busy port while the
        // writes to peer 0 wait behind the stall
        while (loading) begin
          env.queue_peer_writes(1, 1, 0);
          repeat (8) @(posedge clk_i);
        end
      end else begin
        env.fabric.peers[0].blackhole = 1;
        repeat (1300) @(posedge clk_i);
        env.fabric.peers[0].blackhole = 0;
        $display("[%0d] %s: copies to %02h lost for 1300 cycles", cycle, test_name, cfg.peer_node[0]);
      end
    end
  join
  env.wait_quiet();

  check_pio_latency(1, trigger_at, measured, busy, worst);
  $display("[%0d] %s: %0d PIO packets to %02h after the %s, %0d on a busy port, worst %0d cycles (limits %0d, %0d)",
           cycle, test_name, measured, cfg.peer_node[1], by_stall ? "stall" : "losses", busy, worst, PioIdleLimit,
           PioIdleLimit + PioBusyBeats);
  check_pio_latency(1, 0, measured, busy, worst);
  if (busy == 0) fail("no PIO packet met a busy port");
  if (by_stall) expect_event(EVT_LINK_STALL, 1, 1);
  else expect_event(EVT_FAILOVER, 1);
  expect_event(EVT_DEST_DOWN, 0, 0);
  finish_test();
endtask

// Peer 1 keeps six 512-byte reads in flight. Each PIO write to the spare node, rebound to port 1,
// is held in the slices until a response starts on port 1, then issued together with three
// one-byte writes from peer 1, so that the PIO packet and three ACKs wait behind that response.
// The writes must meet the limits, and once a PIO packet waits, at most one ACK may go ahead of it.
task automatic test_ack_burst_pio_latency(); /*verilator no_inline_task*/
  localparam int Third = NumPorts;
  int unsigned skews[NumSlices] = '{0, 3, 9};
  int ops = 200;
  int reads = 0;
  bit loading = 1;
  longint taken;
  int ahead[5] = '{default: 0};
  int measured;
  int busy;
  int worst;
  int most_acks = 0;
  int most_any = 0;
  int most_waiting = 0;
  int most_queued = 0;
  int behind_acks = 0;
  cfg.peer_window = 32;
  cfg.peer_len_min = 1;
  cfg.peer_len_max = 1;
  cfg.peer_max_sends = 40;
  cfg.peer_ack_timeout = 400;
  cfg.rx_gap_percent = 0;
  set_latency(40, 40, 40);
  foreach (env.fabric.sources[p]) env.fabric.sources[p].gap_percent = 0;
  env.add_spare_peer();
  writes_only();
  env.build_program(ops);
  foreach (env.plan[i]) aim_op(i, Third);
  env.deal(skews);
  foreach (env.slices[s]) begin
    env.slices[s].eager = 1;
    env.slices[s].hold_before = 1;
    foreach (env.slices[s].pause[i]) if (i != 0) env.slices[s].pause[i] = 0;
  end
  env.sb.latency_from = 0;
  bring_up();
  send_dest_cmd(cfg.peer_node[Third], 1, 0, taken);
  $display("[%0d] %s: %02h bound to port 1", cycle, test_name, cfg.peer_node[Third]);
  watch_ports();
  fork
    begin
      env.run_slices();
      loading = 0;
    end
    while (loading) begin
      if (reads - env.sb.rsp_delivered[1] < 6) begin
        queue_read(1, 32 * $urandom_range((cfg.in_span - MaxPayloadBytes) / 32, 0), MaxPayloadBytes);
        reads++;
      end
      repeat (36) @(posedge clk_i);
    end

    // Release each write as a response starts, once every slice has issued the one before
    for (int op = 1; op < ops; op++) begin
      longint seen;
      foreach (env.slices[s]) while (env.slices[s].results.size() < op || env.slices[s].results[op-1].w_cycle < 0)
        @(posedge clk_i);
      seen = rsp_started[1];
      while (rsp_started[1] == seen) @(posedge clk_i);
      env.queue_peer_writes(1, 3, 0);
      foreach (env.slices[s]) env.slices[s].hold_before = op + 1;
    end
  join
  wait_reads();
  env.wait_quiet();

  // ACKs sent back to back in front of each measured packet
  foreach (env.sb.latency_first[i]) begin
    longint first = env.sb.latency_first[i];
    int acks;
    if (env.sb.latency_port[i] != 1 || !acks_before[1].exists(first)) continue;
    acks = acks_before[1][first];
    if (acks > most_acks) most_acks = acks;
    if (acks != 0) behind_acks++;
    ahead[acks > 4 ? 4 : acks]++;

    // From 12 cycles after its W handshake the packet is waiting, and at most one ACK may go ahead of it
    acks = 0;
    foreach (ack_starts[1][a])
      if (ack_starts[1][a] >= first - env.sb.latency[i] + PioIdleLimit && ack_starts[1][a] < first) acks++;
    if (acks > most_waiting) most_waiting = acks;
    if (acks > 1)
      fail($sformatf("op %0d: %0d ACKs started on port 1 while it waited, from cycle %0d to its first beat at %0d",
                     env.sb.latency_op[i], acks, first - env.sb.latency[i] + PioIdleLimit, first));

    // ACKs sent right behind a PIO packet that waited were queued at the boundary it passed
    acks = 0;
    if (env.sb.latency[i] > PioIdleLimit)
      foreach (ack_starts[1][a]) if (ack_starts[1][a] > first && ack_starts[1][a] <= first + 12) acks++;
    if (acks > most_queued) most_queued = acks;
  end
  $display("[%0d] %s: at most %0d ACKs started ahead of a waiting PIO packet, at most %0d queued behind one", cycle,
           test_name, most_waiting, most_queued);
  $display("[%0d] %s: PIO packets behind 0, 1, 2, 3 and 4 or more ACKs: %0d, %0d, %0d, %0d, %0d", cycle, test_name,
           ahead[0], ahead[1], ahead[2], ahead[3], ahead[4]);
  check_pio_latency(Third, 0, measured, busy, worst);
  $display("[%0d] %s: %0d PIO packets, %0d on a busy port, %0d behind ACKs, at most %0d ACKs ahead, worst %0d cycles",
           cycle, test_name, measured, busy, behind_acks, most_acks, worst);
  for (int p = 0; p < NumPorts; p++)
    foreach (acks_before[p][c]) if (acks_before[p][c] > most_any) most_any = acks_before[p][c];
  $display("[%0d] %s: at most %0d ACKs between two other packets", cycle, test_name, most_any);
  if (busy == 0) fail("no PIO packet met a busy port");
  if (most_queued < 2) fail("no waiting PIO packet passed two or more queued ACKs");
  foreach (env.fabric.peers[p]) env.fabric.peers[p].check_give_ups();
  expect_event(EVT_DEST_DOWN, 0, 0);
  finish_test();
endtask

// Exactly once ----------------------------------------------------------------

// A READ_RSP's first copy is held at the requester until the hub fetches it again, then let through,
// so that its ACK OK arrives during the repeated fetch. No copy may start after the ACK reached the
// hub, and the ACK is no stale ACK.
task automatic test_late_ack_replay(); /*verilator no_inline_task*/
  int unsigned release_after[4] = '{0, 60, 150, 250};
  int extras = 0;
  int hits = 0;
  cfg.weight_write = 0;
  cfg.weight_irq = 0;
  cfg.weight_read = 0;
  cfg.weight_bad = 0;
  cfg.weight_local = 100;
  cfg.ack_timeout = 1500;
  start_program(4);
  set_latency(400, 400, 400);
  bring_up();
  env.run_slices();
  foreach (release_after[r]) begin
    int number = env.sb.reads.reqs[0].size();
    qtm_read_req req;
    bit [IncWidth+SeqWidth-1:0] key;
    bit [MemAddrWidth-1:0] word;
    longint first;
    longint refetch = -1;
    longint acked_at;
    longint start = cycle;
    int early = 0;
    int later = 0;

    // Hold the requester's copies on port 0 and wait for the first one
    env.fabric.peers[0].hold_port = 0;
    env.fabric.peers[0].hold_until = cycle + 1000000;
    queue_read(0, 'h400 * (r + 1) + 8, 160);
    do begin
      @(posedge clk_i);
      req = read_req(0, number);
    end while ((req == null || req.copies == 0) && cycle - start < 20000);
    if (req == null || req.copies == 0) begin
      fail($sformatf("round %0d: no READ_RSP", r));
      break;
    end
    first = req.rsps[0].first_cycle;
    key = {req.rsps[0].inc, req.rsps[0].seq};
    word = {req.slice_addr[MemAddrWidth-1:5], 5'd0};

    // The repeated fetch shows as a new read of the range at the slices' memory
    while (refetch < 0 && cycle - first < 20000) begin
      @(posedge clk_i);
      foreach (env.mems[s]) foreach (env.mems[s].reads[i])
        if (env.mems[s].reads[i].ar_cycle > first && env.mems[s].reads[i].addr == word)
          refetch = env.mems[s].reads[i].ar_cycle;
    end
    if (refetch < 0) begin
      fail($sformatf("round %0d: no repeated fetch of %s", r, req.describe()));
      env.fabric.peers[0].hold_until = cycle;
      env.fabric.peers[0].hold_port = -1;
      continue;
    end
    repeat (release_after[r]) @(posedge clk_i);
    env.fabric.peers[0].hold_until = cycle;
    start = cycle;
    while (!env.fabric.peers[0].ack_reached.exists(key) && cycle - start < 4000) @(posedge clk_i);
    env.fabric.peers[0].hold_port = -1;
    if (!env.fabric.peers[0].ack_reached.exists(key)) begin
      fail($sformatf("round %0d: the ACK of %s never reached the hub", r, req.describe()));
      continue;
    end
    acked_at = env.fabric.peers[0].ack_reached[key];
    repeat (4000) @(posedge clk_i);

    // Copies that started after the ACK reached the hub are seen twice by the requester
    foreach (req.rsps[i]) begin
      if (req.rsps[i].first_cycle <= acked_at) early++;
      else later++;
    end
    $display("[%0d] %s: round %0d: fetched again at %0d, ACK at the hub at %0d, %0d copies before it, %0d after it",
             cycle, test_name, r, refetch, acked_at, early, later);
    if (later != 0) fail($sformatf("round %0d: %0d copies of %s started after its ACK OK reached the hub", r, later,
                                   req.describe()));
    if (early > 1) extras += early - 1;
    else hits++;
  end
  env.wait_quiet();
  if (hits == 0) fail("no ACK arrived while its response was being fetched again");
  // Only the ACK of a copy that was already on its way when the first ACK arrived can be stale
  expect_event(EVT_STALE_ACK, 0, extras);
  foreach (env.sb.reads.reqs[0][i])
    if (env.sb.reads.reqs[0][i].delivered != 1)
      fail($sformatf("%s delivered %0d times", env.sb.reads.reqs[0][i].describe(), env.sb.reads.reqs[0][i].delivered));
  finish_test();
endtask

// Peer 0 asks for three 512-byte reads at a time. When the first response starts, software rebinds
// peer 0 to the other port, so that the other two were already meant for the old port. Without
// +order they must start on the new port once the old port has taken the rebind.
// With +order, a PIO write to peer 0 is voted while they wait, and it must not overtake them.
task automatic test_rsp_rebind(); /*verilator no_inline_task*/
  localparam int Rounds = 8;
  localparam int PerRound = 3;
  localparam int Pause = 2500;
  int unsigned skews[NumSlices] = '{0, 3, 6};
  bit order = $test$plusargs("order");
  int bound = 0;
  localparam int RebindLimit = 12;
  int checked = 0;
  int late = 0;
  int waited_rounds = 0;
  cfg.ack_timeout = 5000;
  cfg.peer_window = 16;
  env.sb.reads.check_port = 0;
  writes_only();
  env.build_program(order ? Rounds + 1 : 1);
  foreach (env.plan[i]) aim_op(i, 0);
  env.deal(skews);
  foreach (env.slices[s]) begin
    env.slices[s].eager = 1;
    foreach (env.slices[s].pause[i]) env.slices[s].pause[i] = (i == 0 ? 0 : Pause) + skews[s];
  end
  set_latency(600, 600, 600);
  bring_up();
  fork
    env.run_slices();
    for (int r = 0; r < Rounds; r++) begin
      int number = env.sb.reads.reqs[0].size();
      int seen = env.fabric.peers[0].starts.size();
      qtm_read_req reqs[PerRound];
      longint queued;
      longint taken;
      longint paused;
      bit started = 0;

      // With +order, the reads go out so that PIO op r + 1 is voted just after the first response starts
      if (order) begin
        while (env.slices[0].results.size() < r + 2) @(posedge clk_i);
        paused = cycle;
        while (cycle < paused + Pause - 700 + 12 * r) @(posedge clk_i);
      end
      queued = cycle;
      for (int i = 0; i < PerRound; i++) queue_read(0, 'h1000 * r + 'h200 * i + 4 * r, MaxPayloadBytes);

      // Rebind as soon as the first response starts
      while (!started && cycle - queued < 10000) begin
        @(posedge clk_i);
        for (int i = seen; i < env.fabric.peers[0].starts.size(); i++)
          if (env.fabric.peers[0].starts[i].ptype == PKT_READ_RSP) started = 1;
      end
      if (!started) begin
        fail($sformatf("round %0d: no response started", r));
        break;
      end
      bound = 1 - bound;
      send_dest_cmd(cfg.peer_node[0], bound, 0, taken);
      $display("[%0d] %s: round %0d: %02h bound to port %0d, taken by cycle %0d, %0d cycles after the reads", cycle,
               test_name, r, cfg.peer_node[0], bound, taken, taken - queued);
      for (int i = 0; i < PerRound; i++) begin
        longint waited = cycle;
        do begin
          reqs[i] = read_req(0, number + i);
          if (reqs[i] != null && reqs[i].copies != 0) break;
          @(posedge clk_i);
        end while (cycle - waited < 10000);
      end
      if (order) continue;

      // With tready high, no copy may start on the old port more than 12 cycles after BUSY cleared,
      // unless the notice waited for a request in the old port's queue register
      begin
        int old_port = 1 - bound;
        int on_old = 0;
        foreach (reqs[i]) begin
          if (reqs[i] == null) continue;
          foreach (reqs[i].rsps[c]) begin
            qtm_packet rsp = reqs[i].rsps[c];
            checked++;
            if (rsp.first_cycle > dest_busy_cleared + RebindLimit) late++;
            if (rsp.first_cycle > dest_busy_cleared + RebindLimit && rsp.port != bound) begin
              on_old++;
              if (!notice_waited[old_port])
                fail($sformatf("round %0d: %s started on port %0d at cycle %0d, %0d cycles after BUSY cleared for the rebind to port %0d",
                               r, reqs[i].describe(), rsp.port, rsp.first_cycle, rsp.first_cycle - dest_busy_cleared,
                               bound));
            end
          end
        end
        $display("[%0d] %s: round %0d: BUSY cleared at %0d, notice taken by port %0d at %0d%s, %0d late on the old port",
                 cycle, test_name, r, dest_busy_cleared, old_port, notice_taken[old_port],
                 notice_waited[old_port] ? " after a request" : "", on_old);
        if (notice_waited[old_port]) waited_rounds++;
      end
    end
  join
  wait_reads(60000);
  env.wait_quiet(600, 60000);
  $display("[%0d] %s: %0d copies out of window at %02h, %0d responses checked for their port, %0d after the rebind, %0d rounds whose notice waited",
           cycle, test_name, env.fabric.peers[0].out_of_window, cfg.peer_node[0], checked, late, waited_rounds);
  if (!order && late == 0) fail("no response started after a rebind");
  if (env.fabric.peers[0].out_of_window != 0)
    fail($sformatf("%02h dropped %0d copies as out of window", cfg.peer_node[0], env.fabric.peers[0].out_of_window));
  expect_event(EVT_RETRY, 0, 0);
  expect_event(EVT_DEST_DOWN, 0, 0);
  finish_test();
endtask

// Peer 0 loses the first two copies of one write, and port 0 then stalls after the first beat of the
// next packet, the resend of the write behind it. The lost write's next timeout fails peer 0 over to
// port 1. With +down, only the first copy is lost, the next packet sticks, and the link stall limit
// takes port 0 down while the retry waits behind the stuck beat. No later packet to peer 0 may start
// on port 1 before the stuck packet has, and every packet must arrive while the link is still held.
task automatic test_stall_partial_order(); /*verilator no_inline_task*/
  int unsigned skews[NumSlices] = '{0, 3, 6};
  bit down = $test$plusargs("down");
  int ops = 40;
  int lost_seq = 8;
  longint held_at;
  longint stuck_start = -1;
  bit [SeqWidth-1:0] stuck_seq;
  bit found = 0;
  longint stuck_on_1 = -1;
  int ahead = 0;
  longint start;
  cfg.link_stall_limit = down ? 1500 : 30000;
  cfg.ack_timeout = 1000;
  cfg.same_port_retries = 1;
  cfg.other_port_retries = 3;
  writes_only();
  env.build_program(ops);
  foreach (env.plan[i]) aim_op(i, 0);
  env.deal(skews);
  foreach (env.slices[s]) begin
    env.slices[s].eager = 1;
    foreach (env.slices[s].pause[i]) if (i != 0) env.slices[s].pause[i] = 60 + $urandom_range(40);
  end
  env.fabric.peers[0].check_resend_order = 1;
  env.fabric.peers[0].lose_copy[lost_seq] = down ? 1 : 2;
  bring_up();
  fork
    env.run_slices();
    begin
      while (env.fabric.peers[0].lose_copy[lost_seq] != 0) @(posedge clk_i);
      env.fabric.sinks[0].hold_after_first = 32'h3fff_ffff;
      held_at = cycle;
      $display("[%0d] %s: port 0 to be held after the first beat of its next packet", cycle, test_name);
    end
  join
  start = cycle;
  while (env.sb.delivered[0] < ops && cycle - start < 60000) @(posedge clk_i);
  if (env.sb.delivered[0] < ops)
    fail($sformatf("%0d of %0d packets arrived while port 0 was held", env.sb.delivered[0], ops));
  env.fabric.sinks[0].stall_burst = 0;
  env.wait_quiet();

  // The stuck packet is the first one started on port 0 after the hold was set
  foreach (env.fabric.peers[0].starts[i]) begin
    qtm_packet hdr = env.fabric.peers[0].starts[i];
    if (hdr.port == 0 && hdr.first_cycle >= held_at && !found) begin
      found = 1;
      stuck_seq = hdr.seq;
      stuck_start = hdr.first_cycle;
    end
  end
  if (!found) begin
    fail("no packet was stuck on port 0");
  end else begin
    foreach (env.fabric.peers[0].starts[i]) begin
      qtm_packet hdr = env.fabric.peers[0].starts[i];
      if (hdr.port != 1 || hdr.first_cycle < stuck_start) continue;
      if (hdr.seq == stuck_seq && stuck_on_1 < 0) stuck_on_1 = hdr.first_cycle;
      if (hdr.seq > stuck_seq && stuck_on_1 < 0) begin
        ahead++;
        if (ahead == 1) fail($sformatf("seq %0d started on port 1 at %0d before the stuck seq %0d", hdr.seq,
                                       hdr.first_cycle, stuck_seq));
      end
    end
    $display("[%0d] %s: seq %0d stuck on port 0 at %0d, first sent on port 1 at %0d, %0d later packets ahead of it",
             cycle, test_name, stuck_seq, stuck_start, stuck_on_1, ahead);
    if (stuck_on_1 < 0) fail($sformatf("stuck seq %0d was never sent on port 1", stuck_seq));
  end
  $display("[%0d] %s: %0d copies out of window at %02h", cycle, test_name, env.fabric.peers[0].out_of_window,
           cfg.peer_node[0]);
  if (down) expect_event(EVT_LINK_STALL, 1, 1);
  else begin
    expect_event(EVT_FAILOVER, 1);
    expect_event(EVT_LINK_STALL, 0, 0);
  end
  expect_event(EVT_DEST_DOWN, 0, 0);
  finish_test();
endtask

// Peer 1 loses four writes. Just before their ACK timeout, port 1 is held with an ACK presented, so
// their retries wait behind it, and the destination is reset while they wait. No packet of the old
// incarnation may start after the reset has been taken.
task automatic test_retry_dest_reset(); /*verilator no_inline_task*/
  int unsigned skews[NumSlices] = '{0, 3, 6};
  int ops = 16;
  int resume_op = 8;
  int lost_from = 4;
  longint expiry = -1;
  longint taken = -1;
  bit [FabDataWidth-1:0] presented;
  bit was_valid;
  int late = 0;
  byte unsigned data[$];
  cfg.ack_timeout = 1000;
  cfg.link_stall_limit = 20000;
  writes_only();
  env.build_program(ops);
  foreach (env.plan[i]) aim_op(i, 1);
  env.deal(skews);
  foreach (env.slices[s]) begin
    env.slices[s].eager = 1;
    foreach (env.slices[s].pause[i]) if (i != 0) env.slices[s].pause[i] = i == resume_op ? 12000 : 40;
  end
  bring_up();
  fork
    env.run_slices();
    begin
      // Lose packets 4 to 7, and find when the first of them times out
      while (env.sb.delivered[1] < lost_from) @(posedge clk_i);
      env.fabric.peers[1].blackhole = 1;
      while (env.sb.seen_pkts[1].num() < resume_op) @(posedge clk_i);
      foreach (env.fabric.peers[1].starts[i])
        if (env.fabric.peers[1].starts[i].seq == lost_from && expiry < 0)
          expiry = env.fabric.peers[1].starts[i].first_cycle + 2 + cfg.ack_timeout;
      for (int n = lost_from; n < resume_op; n++) env.sb.expect_failed(1, n);

      // Hold port 1 with an ACK presented, so that the retries wait behind it
      while (cycle < expiry - 300) @(posedge clk_i);
      env.fabric.sinks[1].stall_burst = 1000;
      data.push_back(8'h5a);
      env.fabric.peers[1].queue_write(cfg.in_window[1], 'h80, data);
      while (cycle < expiry + 300) @(posedge clk_i);
      was_valid = env.fabric.sinks[1].vif.tvalid;
      presented = env.fabric.sinks[1].vif.tdata;
      if (!was_valid || presented[18:16] != PKT_ACK)
        fail($sformatf("port 1 presents %s when the reset is due, not an ACK",
                       was_valid ? $sformatf("type %0d to %02h seq %0d", presented[18:16], presented[7:0],
                                             presented[47:32]) : "nothing"));
      send_dest_cmd(cfg.peer_node[1], 1, 1, taken);
      $display("[%0d] %s: %02h reset with its retries waiting behind the held ACK", cycle, test_name,
               cfg.peer_node[1]);
      env.fabric.peers[1].blackhole = 0;
    end
  join
  env.wait_quiet();
  foreach (env.fabric.peers[1].starts[i]) begin
    qtm_packet hdr = env.fabric.peers[1].starts[i];
    if (hdr.inc == cfg.inc_base && hdr.first_cycle > taken) begin
      late++;
      fail($sformatf("seq %0d of the old incarnation started on port %0d at %0d, after the reset at %0d", hdr.seq,
                     hdr.port, hdr.first_cycle, taken));
    end
  end
  $display("[%0d] %s: %0d packets of the old incarnation started after the reset", cycle, test_name, late);
  finish_test();
endtask

// Run the named test if it belongs here
task automatic run_tx_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "top_resend_order": test_resend_order();
    "top_link_stall_pio_reads": test_link_stall_pio_reads();
    "top_link_stall_rsp_resume": test_link_stall_rsp_resume();
    "top_failover_pio_latency": test_failover_pio_latency();
    "top_ack_burst_pio_latency": test_ack_burst_pio_latency();
    "top_late_ack_replay": test_late_ack_replay();
    "top_rsp_rebind": test_rsp_rebind();
    "top_stall_partial_order": test_stall_partial_order();
    "top_retry_dest_reset": test_retry_dest_reset();
    default: found = 1'b0;
  endcase
endtask
