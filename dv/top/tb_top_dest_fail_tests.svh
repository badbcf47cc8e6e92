// Destination failure tests

// Cycles from the stall of the bound port to the failure, from BUSY clearing to the link's release,
// and from a DENIED taken by the hub to the link's release. The specification gives no time for
// acting on an ACK, so the link is held that long after a DENIED, as in the stale ACK tests.
localparam int unsigned HeldStall = 1500;
localparam int unsigned HeldResume = 20;
localparam int unsigned HeldAllowance = 50;

// Offsets of the reads in the requester's window, each in a 4 KB page of its own
localparam int unsigned HeldSyncRead = 'h100;
localparam int unsigned HeldFirstRead = 'h1000;
localparam int unsigned HeldSecondRead = 'h2000;
localparam int unsigned HeldLaterRead = 'h3000;

// Every packet start on both transmit channels, and the cycle of its last beat (-1 while open)
qtm_packet held_starts[$];
longint held_ends[$];
int held_open[NumPorts] = '{-1, -1};

// Record each packet from its first valid beat, as the link sees it. One process watches both
// ports, because Verilator shares a task's local virtual interface between two forked calls.
task automatic watch_held_ports();
  forever begin
    @(posedge clk_i);
    for (int port = 0; port < NumPorts; port++) begin
      bit [FabDataWidth-1:0] beat;
      if (!rst_n) begin
        held_open[port] = -1;
        continue;
      end
      beat = env.fabric.sinks[port].vif.tdata;
      if (env.fabric.sinks[port].vif.tvalid && held_open[port] < 0) begin
        qtm_packet hdr;
        hdr = new();
        hdr.dst = beat[7:0];
        hdr.src = beat[15:8];
        hdr.ptype = pkt_type_e'(beat[18:16]);
        hdr.sync = beat[19];
        hdr.inc = beat[31:24];
        hdr.seq = beat[47:32];
        hdr.tag = beat[53:48];
        hdr.len = beat[63:54];
        hdr.addr = beat[95:64];
        hdr.port = port;
        hdr.first_cycle = cycle;
        held_open[port] = held_starts.size();
        held_starts.push_back(hdr);
        held_ends.push_back(-1);
      end
      if (env.fabric.sinks[port].vif.tvalid && env.fabric.sinks[port].vif.tready && env.fabric.sinks[port].vif.tlast &&
          held_open[port] >= 0) begin
        held_ends[held_open[port]] = cycle;
        held_open[port] = -1;
      end
    end
  end
endtask

// The packet whose first beat was valid on a port in a cycle and whose last beat had not yet left
function automatic int held_valid_at(int port, longint at);
  foreach (held_starts[i])
    if (held_starts[i].port == port && held_starts[i].first_cycle <= at && (held_ends[i] < 0 || held_ends[i] >= at))
      return i;
  return -1;
endfunction

// The first packet of a type to a node that started on a port after a cycle, or -1
function automatic int held_find(int port, bit [NodeWidth-1:0] node, pkt_type_e ptype, longint after);
  foreach (held_starts[i])
    if (held_starts[i].port == port && held_starts[i].dst == node && held_starts[i].ptype == ptype &&
        held_starts[i].first_cycle > after)
      return i;
  return -1;
endfunction

// Wait for such a packet
task automatic held_wait_start(int port, bit [NodeWidth-1:0] node, pkt_type_e ptype, longint after, int unsigned limit,
                               output int found);
  longint deadline = cycle + limit;
  found = held_find(port, node, ptype, after);
  while (found < 0 && cycle < deadline) begin
    @(posedge clk_i);
    found = held_find(port, node, ptype, after);
  end
endtask

// Wait until a read is acknowledged by the hub
task automatic held_wait_acked(int peer, int number, int unsigned limit, output qtm_read_req req);
  longint deadline = cycle + limit;
  req = read_req(peer, number);
  while ((req == null || !req.acked) && cycle < deadline) begin
    @(posedge clk_i);
    req = read_req(peer, number);
  end
  if (req == null || !req.acked)
    fail($sformatf("peer %0d read %0d was not acknowledged within %0d cycles", peer, number, limit));
endtask

// Wait until an ACK OK of one of the hub's packets to a peer reached the hub
task automatic held_wait_ack_ok(qtm_peer peer, bit [IncWidth-1:0] inc, bit [SeqWidth-1:0] seq, int unsigned limit);
  longint deadline = cycle + limit;
  while (!peer.ack_reached.exists({inc, seq}) && cycle < deadline) @(posedge clk_i);
  if (!peer.ack_reached.exists({inc, seq}))
    fail($sformatf("no ACK OK of inc %0d seq %0d from %02h reached the hub within %0d cycles", inc, seq, peer.node,
                   limit));
endtask

// Slices that have returned the whole range of a read since it was sent, and slices that have begun it
function automatic void held_fetched(qtm_read_req req, longint cutoff, output int complete, output int begun);
  bit [MemAddrWidth-1:0] word = {req.slice_addr[MemAddrWidth-1:5], 5'd0};
  complete = 0;
  begun = 0;
  for (int s = 0; s < NumSlices; s++) begin
    qtm_read_copy found[$];
    bit seen = 0;
    env.sb.reads.fetches(s, req, req.sent_cycle, cutoff, found);
    if (found.size() != 0) complete++;
    foreach (env.mems[s].reads[i])
      if (env.mems[s].reads[i].addr == word && env.mems[s].reads[i].ar_cycle >= req.sent_cycle &&
          env.mems[s].reads[i].ar_cycle < cutoff)
        seen = 1;
    if (seen) begun++;
  end
endfunction

// The requester R and the writer W are both bound to one port. R's reads go out on the other port,
// and their responses come back on the bound port. The bound port is held with a PIO write to W
// presented, while R's 512-byte response waits behind it, and R is then reset by software (+second:
// with a second read still being fetched), or taken down by a DENIED for an earlier PIO write to R
// (+denied). No packet to R of the old incarnation may start after the failure, W's write must
// leave, and a new read from R must be answered in the new incarnation.
task automatic test_dest_rsp_held(); /*verilator no_inline_task*/
  int unsigned skews[NumSlices] = '{0, 2, 4};
  bit second = $test$plusargs("second");
  bit denied = $test$plusargs("denied");
  int requester_index = 0;
  int writer_index = NumPorts;
  int ops = denied ? 3 : 2;
  int port;
  int other;
  qtm_peer requester;
  qtm_peer writer;
  bit [NodeWidth-1:0] node;
  bit [IncWidth-1:0] old_inc;
  qtm_read_req first_read;
  qtm_read_req second_read;
  qtm_read_req later_read;
  qtm_packet r_write;
  int held_write = -1;
  int held_at_failure = -1;
  longint stall_at = -1;
  longint command_at = -1;
  longint failed_at = -1;
  longint released_at = -1;
  int complete;
  int begun;
  int outstanding_reads;
  int answered_new = 0;
  int late = 0;
  int found;
  int unsigned down_before;
  int unsigned down_after;
  int unsigned expected_down;

  // Reset values, but for a link stall limit far beyond the scenario
  cfg.skew_limit = qtm_reg_pkg::SkewLimitReset;
  cfg.mem_read_timeout = qtm_reg_pkg::MemReadTimeoutReset;
  cfg.mem_write_timeout = qtm_reg_pkg::MemWriteTimeoutReset;
  cfg.pio_read_timeout = qtm_reg_pkg::PioReadTimeoutReset;
  cfg.ack_timeout = qtm_reg_pkg::AckTimeoutReset;
  cfg.same_port_retries = qtm_reg_pkg::RetryLimitsReset[3:0];
  cfg.other_port_retries = qtm_reg_pkg::RetryLimitsReset[7:4];
  cfg.link_stall_limit = 'h20000;

  // Memories answer 300 to 310 cycles after the AR handshake
  cfg.mem_latency_jitter = 10;
  foreach (env.mems[s]) begin
    env.mems[s].latency = 300;
    env.mems[s].read_latency = -1;
  end
  cfg.rx_gap_percent = 0;
  foreach (env.fabric.sources[p]) env.fabric.sources[p].gap_percent = 0;

  // R is peer 0, W the spare node, both bound to port 0
  env.add_spare_peer();
  requester = env.fabric.peers[requester_index];
  writer = env.fabric.peers[writer_index];
  node = requester.node;
  port = node[0];
  other = 1 - port;
  if (writer.node[0] != port) fail($sformatf("writer %02h is not bound to port %0d", writer.node, port));
  old_inc = cfg.inc_base;

  // Program: a write to W, with +denied a write to R, then the write that is held on the link
  writes_only();
  env.build_program(ops);
  aim_op(0, writer_index);
  if (denied) aim_op(1, requester_index);
  aim_op(ops - 1, writer_index);
  env.deal(skews);
  foreach (env.slices[s]) begin
    env.slices[s].eager = 1;
    env.slices[s].hold_before = 0;
    foreach (env.slices[s].pause[i]) env.slices[s].pause[i] = skews[s];
  end
  env.fabric.log_acks = 1;
  bring_up();
  fork
    watch_held_ports();
  join_none
  read_event(EVT_DEST_DOWN, down_before);

  fork
    env.run_slices();
    begin
      qtm_read_req sync_read;

      // A 16-byte read from R, whose response is the sync packet of R's stream
      queue_read(requester_index, HeldSyncRead, 16);
      held_wait_acked(requester_index, 0, 4000, sync_read);
      wait_rsp(requester_index, 0, 1, 4000);
      held_wait_ack_ok(requester, old_inc, 0, 4000);
      $display("[%0d] %s: 16-byte read from %02h answered with inc %0d seq 0", cycle, test_name, node, old_inc);

      // A write to W, acknowledged
      foreach (env.slices[s]) env.slices[s].hold_before = 1;
      held_wait_ack_ok(writer, old_inc, 0, 4000);
      $display("[%0d] %s: write to %02h acknowledged", cycle, test_name, writer.node);

      // With +denied, a write to R that R takes but does not acknowledge yet
      if (denied) begin
        longint deadline = cycle + 4000;
        requester.hold_acks = 1;
        foreach (env.slices[s]) env.slices[s].hold_before = 2;
        while (requester.held_acks.size() == 0 && cycle < deadline) @(posedge clk_i);
        if (requester.held_acks.size() == 0) begin
          fail($sformatf("the write to %02h did not arrive", node));
        end else begin
          r_write = requester.held_acks[0];
          $display("[%0d] %s: %02h holds its ACK of %s", cycle, test_name, node, r_write.describe());
        end
      end

      // A 512-byte read from R on the other port, acknowledged OK
      requester.home_port = other;
      queue_read(requester_index, HeldFirstRead, MaxPayloadBytes);
      held_wait_acked(requester_index, 1, 4000, first_read);
      outstanding_reads = 1;

      // From the next cycle on, hold the bound port, and let the slices issue the held write to W
      @(posedge clk_i);
      env.fabric.sinks[port].stall_burst = 32'h3fff_ffff;
      stall_at = cycle;
      foreach (env.slices[s]) env.slices[s].hold_before = ops;
      held_wait_start(port, writer.node, PKT_WRITE, stall_at, 400, held_write);
      if (held_write < 0) fail($sformatf("no write to %02h became valid on port %0d", writer.node, port));
      else $display("[%0d] %s: port %0d held from %0d with %s valid from %0d", cycle, test_name, port, stall_at,
                    held_starts[held_write].describe(), held_starts[held_write].first_cycle);

      // With +second, a second read from R, to be in its fetch at the failure
      if (second) begin
        while (cycle < stall_at + HeldStall - 200) @(posedge clk_i);
        queue_read(requester_index, HeldSecondRead, MaxPayloadBytes);
        held_wait_acked(requester_index, 2, 150, second_read);
        outstanding_reads = 2;
      end
      while (cycle < stall_at + HeldStall) @(posedge clk_i);

      // The response must be fetched from every slice and not started, so that it waits in the
      // transmitter behind the held write
      if (first_read != null) begin
        held_fetched(first_read, cycle, complete, begun);
        $display("[%0d] %s: %s fetched from %0d slices", cycle, test_name, first_read.describe(), complete);
        if (complete != NumSlices)
          fail($sformatf("%s fetched from %0d slices before the failure, so it is not waiting to be sent",
                         first_read.describe(), complete));
      end
      found = held_find(port, node, PKT_READ_RSP, first_read == null ? 0 : first_read.sent_cycle);
      if (found >= 0) fail($sformatf("a response to %02h started at %0d, before the failure", node,
                                     held_starts[found].first_cycle));

      // Fail the destination
      command_at = cycle;
      if (denied) begin
        qtm_beats ack;
        if (r_write != null) begin
          ack = requester.send_ack_as(r_write, port, ACK_DENIED);
          while (failed_at < 0 && cycle < command_at + 2000) begin
            @(posedge clk_i);
            foreach (env.fabric.acks_taken[i])
              if (env.fabric.acks_taken[i] == ack) failed_at = env.fabric.acks_taken_cycle[i];
          end
        end
        requester.hold_acks = 0;
        requester.held_acks.delete();
        requester.held_ack_status.delete();
        if (failed_at < 0) begin
          fail("the DENIED never reached the hub");
          failed_at = cycle;
        end
        $display("[%0d] %s: DENIED of %02h seq %0d taken by the hub at %0d", cycle, test_name, node,
                 r_write == null ? 0 : r_write.seq, failed_at);
        while (cycle < failed_at + HeldAllowance) @(posedge clk_i);
      end else begin
        send_dest_cmd(node, port, 1, failed_at);
        $display("[%0d] %s: DEST_CMD reset of %02h written at %0d, BUSY read clear at %0d", cycle, test_name, node,
                 command_at, failed_at);
        repeat (HeldResume) @(posedge clk_i);
      end

      // The responses R still expects are failed with it, and a read in its fetch may be either
      if (first_read != null) begin
        first_read.failed = 1;
        first_read.optional = 1;
        env.sb.reads.close(first_read);
      end
      if (second_read != null) begin
        held_fetched(second_read, failed_at, complete, begun);
        $display("[%0d] %s: %s begun on %0d slices and complete on %0d at the failure", cycle, test_name,
                 second_read.describe(), begun, complete);
        if (begun == 0 || complete != 0)
          fail($sformatf("%s was not in its fetch at the failure (begun on %0d slices, complete on %0d)",
                         second_read.describe(), begun, complete));
        second_read.optional = 1;
      end
      held_at_failure = held_valid_at(port, failed_at);
      if (held_at_failure < 0 || held_at_failure != held_write)
        fail($sformatf("port %0d did not present the held write to %02h at the failure", port, writer.node));

      // Let the link go
      env.fabric.sinks[port].stall_burst = 0;
      released_at = cycle;
      $display("[%0d] %s: port %0d released", cycle, test_name, port);
      while (env.sb.delivered[writer_index] < 2 && cycle < released_at + 2000) @(posedge clk_i);
      if (env.sb.delivered[writer_index] < 2) fail($sformatf("the held write to %02h never arrived", writer.node));

      // Give any resend round of the old incarnation time to show
      repeat (9 * (cfg.ack_timeout / 8 + 1) + 500) @(posedge clk_i);

      // After a DENIED, software resets the destination
      if (denied) begin
        longint taken;
        send_dest_cmd(node, port, 1, taken);
        $display("[%0d] %s: %02h reset after its DENIED", cycle, test_name, node);
      end

      // A new read from R
      queue_read(requester_index, HeldLaterRead, 64);
      held_wait_acked(requester_index, outstanding_reads + 1, 4000, later_read);
      wait_rsp(requester_index, outstanding_reads + 1, 1, 20000);
      if (second_read != null && !second_read.closed) env.sb.reads.close(second_read);
    end
  join
  env.wait_quiet();

  // Packets to R of the old incarnation after the failure
  foreach (held_starts[i]) begin
    qtm_packet hdr = held_starts[i];
    if (hdr.dst != node || hdr.ptype == PKT_ACK || hdr.inc != old_inc || hdr.first_cycle <= failed_at) continue;
    late++;
    fail($sformatf("%s to %02h, inc %0d seq %0d tag %0d, first beat valid on port %0d at %0d, %0d cycles after the %s at %0d",
                   hdr.ptype.name(), hdr.dst, hdr.inc, hdr.seq, hdr.tag, hdr.port, hdr.first_cycle,
                   hdr.first_cycle - failed_at, denied ? "DENIED" : "reset", failed_at));
  end
  $display("[%0d] %s: %0d packets to %02h of inc %0d started after the failure", cycle, test_name, late, node, old_inc);

  // The held write left once the link moved
  if (held_write >= 0)
    $display("[%0d] %s: held %s left at %0d", cycle, test_name, held_starts[held_write].describe(),
             held_ends[held_write]);
  if (held_write >= 0 && held_ends[held_write] < 0)
    fail($sformatf("the held write to %02h never completed on the link", writer.node));

  // Reads answered in the new incarnation, and the sync packet that starts it
  if (second_read != null && second_read.delivered != 0) begin
    if (second_read.delivered_rsp.inc == old_inc + 8'd1) answered_new++;
    $display("[%0d] %s: %s answered in inc %0d", cycle, test_name, second_read.describe(),
             second_read.delivered_rsp.inc);
  end else if (second_read != null) begin
    $display("[%0d] %s: %s failed with the destination", cycle, test_name, second_read.describe());
  end
  if (later_read == null || later_read.delivered != 1 || later_read.delivered_rsp.inc != old_inc + 8'd1)
    fail($sformatf("the read from %02h after the failure was not answered once in inc %0d", node, old_inc + 8'd1));
  found = -1;
  foreach (held_starts[i])
    if (found < 0 && held_starts[i].dst == node && held_starts[i].ptype != PKT_ACK && held_starts[i].inc != old_inc)
      found = i;
  if (found < 0) begin
    fail($sformatf("no packet to %02h started in a new incarnation", node));
  end else begin
    qtm_packet hdr = held_starts[found];
    $display("[%0d] %s: first packet of the new incarnation: %s on port %0d at %0d", cycle, test_name, hdr.describe(),
             hdr.port, hdr.first_cycle);
    if (hdr.inc != old_inc + 8'd1 || !hdr.sync || hdr.seq != 0 || hdr.port != port)
      fail($sformatf("first packet to %02h after the failure is %s on port %0d, expected sync seq 0 of inc %0d on port %0d",
                     node, hdr.describe(), hdr.port, old_inc + 8'd1, port));
  end

  // Every response R never got in the new incarnation is failed and counted, with the write to R
  // after a DENIED
  read_event(EVT_DEST_DOWN, down_after);
  expected_down = outstanding_reads - answered_new + (denied ? 1 : 0);
  $display("[%0d] %s: EVT_DEST_DOWN rose by %0d, expected %0d", cycle, test_name, down_after - down_before,
           expected_down);
  if (down_after - down_before != expected_down)
    fail($sformatf("EVT_DEST_DOWN rose by %0d, expected %0d", down_after - down_before, expected_down));
  expect_event(EVT_STALE_ACK, 0, 0);
  expect_event(EVT_LINK_STALL, 0, 0);
  finish_test();
endtask

// Run the named test if it belongs here
task automatic run_dest_fail_test(string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "top_dest_reset_rsp_held": test_dest_rsp_held();
    default: found = 1'b0;
  endcase
endtask
