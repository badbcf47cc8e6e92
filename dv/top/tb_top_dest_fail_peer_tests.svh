// Failed responses to a rebound node

// Cycles that the new port's link holds tready low before the destination fails, and after the
// failure has been seen at the registers
localparam int ReboundStall = 1500;
localparam int ReboundRelease = 20;

// Every packet start on the two transmit channels with its first beat, and the packet that each
// channel presents. Kept at module level, because Verilator cannot write a task's queue from a
// process that the task forks.
longint rebound_starts[$];
int rebound_start_ports[$];
bit [FabDataWidth-1:0] rebound_start_beats[$];
bit rebound_presenting[NumPorts];
bit [FabDataWidth-1:0] rebound_head[NumPorts];
longint rebound_head_cycle[NumPorts];

// Read the channel through the sink on every access. In Verilator the two forked calls shared a
// local interface handle, so that both watched port 1.
task automatic watch_rebound_port(int port);
  forever begin
    @(posedge clk_i);
    if (!rst_n) begin
      rebound_presenting[port] = 0;
      continue;
    end
    if (env.fabric.sinks[port].vif.tvalid && !rebound_presenting[port]) begin
      rebound_presenting[port] = 1;
      rebound_head[port] = env.fabric.sinks[port].vif.tdata;
      rebound_head_cycle[port] = cycle;
      rebound_starts.push_back(cycle);
      rebound_start_ports.push_back(port);
      rebound_start_beats.push_back(env.fabric.sinks[port].vif.tdata);
    end
    if (env.fabric.sinks[port].vif.tvalid && env.fabric.sinks[port].vif.tready && env.fabric.sinks[port].vif.tlast)
      rebound_presenting[port] = 0;
  end
endtask

function automatic string rebound_header(bit [FabDataWidth-1:0] beat);
  pkt_type_e ptype = pkt_type_e'(beat[18:16]);
  return $sformatf("%s to %02h inc %02h seq %0d%s", ptype.name(), beat[7:0], beat[31:24], beat[47:32],
                   beat[19] ? " sync" : "");
endfunction

function automatic bit rebound_is_rsp_to(bit [FabDataWidth-1:0] beat, bit [NodeWidth-1:0] node);
  return beat[7:0] == node && pkt_type_e'(beat[18:16]) == PKT_READ_RSP;
endfunction

// Print what each channel presents
function automatic void rebound_show_ports(string when);
  for (int p = 0; p < NumPorts; p++)
    $display("[%0d] %s: %s: port %0d %s", cycle, test_name, when, p,
             rebound_presenting[p] ? $sformatf("presents %s, first beat valid since %0d",
                                               rebound_header(rebound_head[p]), rebound_head_cycle[p]) :
                                     "presents nothing");
endfunction

// Wait until the hub has taken the requester's ACK OK of a read's first response
task automatic rebound_wait_acked(int peer, int number, longint unsigned limit);
  qtm_read_req req = read_req(peer, number);
  longint deadline = cycle + limit;
  bit [IncWidth+SeqWidth-1:0] key;
  if (req == null || req.first_rsp == null) begin
    fail($sformatf("peer %0d read %0d has no response to wait for", peer, number));
    return;
  end
  key = {req.first_rsp.inc, req.first_rsp.seq};
  while (!env.fabric.peers[peer].ack_reached.exists(key) && cycle < deadline) @(posedge clk_i);
  if (!env.fabric.peers[peer].ack_reached.exists(key))
    fail($sformatf("the ACK OK of %s never reached the hub", req.first_rsp.describe()));
endtask

// Peer 0 (R) sends one or two 512-byte reads 60 cycles after one from peer 1 (M), and software
// rebinds R from port 0 to port 1 right after their ACKs. Port 1's link then holds tready low, so
// M's response waits there with its first beat valid and R's responses wait behind it. 1,500 cycles
// into the stall software resets R, and the link moves again 20 cycles after BUSY of DEST_CMD clears.
// +two_reads sends two reads from R. +down takes R down instead: a PIO write to R is sent ahead of the
// reads, R's peer holds its ACK and answers it DENIED (+resync: RESYNC) at the same point, the failure
// is taken once EVT_DEST_DOWN rises, and software resets R after the link has moved.
// No packet to R of the old incarnation may start after the failure, M's response must arrive, and a
// new read from R must be answered by the sync packet of the next incarnation.
task automatic test_dest_reset_rsp_rebound(); /*verilator no_inline_task*/
  bit two_reads = $test$plusargs("two_reads");
  bit down = $test$plusargs("down");
  ack_status_e status = $test$plusargs("resync") ? ACK_RESYNC : ACK_DENIED;
  int requester = 0;
  int other = 1;
  int old_port = cfg.peer_node[requester][0];
  int new_port = 1 - old_port;
  bit [NodeWidth-1:0] node = cfg.peer_node[requester];
  bit [NodeWidth-1:0] other_node = cfg.peer_node[other];
  int reads = two_reads ? 2 : 1;
  int unsigned skews[NumSlices] = '{0, 3, 6};
  int unsigned latencies[NumSlices];
  string failure = down ? "EVT_DEST_DOWN rose" : "BUSY of DEST_CMD cleared";
  qtm_packet held_write = null;
  qtm_read_req req;
  int first_read;
  int other_read;
  int follow_read;
  int warm_starts;
  longint other_accepted = -1;
  longint accepted[2] = '{-1, -1};
  longint deadline;
  longint rebind_taken = -1;
  longint stall_from = -1;
  longint failed_at = -1;
  longint released = -1;
  longint taken;
  int late = 0;
  int early = 0;
  bit reached = 1;

  // Keep the reset values but for the link stall limit
  cfg.skew_limit = 450000;
  cfg.mem_read_timeout = 'h2000;
  cfg.mem_write_timeout = 'h2000;
  cfg.pio_read_timeout = 'h80000;
  cfg.ack_timeout = 'h1000;
  cfg.same_port_retries = 3;
  cfg.other_port_retries = 3;
  cfg.link_stall_limit = 'h20000;
  cfg.rx_gap_percent = 0;
  foreach (env.fabric.sources[p]) env.fabric.sources[p].gap_percent = 0;
  env.sb.reads.check_port = 0;
  foreach (latencies[s]) latencies[s] = $urandom_range(310, 300);
  set_latency(latencies[0], latencies[1], latencies[2]);

  // Hold one PIO write to R with +down until the streams are up
  writes_only();
  env.build_program(down ? 1 : 0);
  if (down) aim_op(0, requester);
  env.deal(skews);
  foreach (env.slices[s]) begin
    env.slices[s].eager = 1;
    if (down) begin
      env.slices[s].hold_before = 0;
      env.slices[s].pause[0] = skews[s];
    end
  end
  $display("%s: R is %02h on port %0d, rebound to port %0d, M is %02h; %0d read%s from R, memory latencies %0d, %0d, %0d; %s",
           test_name, node, old_port, new_port, other_node, reads, reads > 1 ? "s" : "", latencies[0], latencies[1],
           latencies[2], down ? $sformatf("R goes down by ACK %s", status.name()) : "R reset by software");
  bring_up();
  for (int p = 0; p < NumPorts; p++) begin
    automatic int port = p;
    fork
      watch_rebound_port(port);
    join_none
  end

  fork
    env.run_slices();
    begin
      // Start both streams and let their sync packets be acknowledged
      queue_read(requester, aligned_page_offset(MaxPayloadBytes), MaxPayloadBytes);
      queue_read(other, aligned_page_offset(MaxPayloadBytes), MaxPayloadBytes);
      wait_reads(20000);
      rebound_wait_acked(requester, 0, 4000);
      rebound_wait_acked(other, 0, 4000);
      $display("[%0d] %s: both streams synchronized", cycle, test_name);

      // Send the write to R and keep back its ACK
      if (down) begin
        env.fabric.peers[requester].hold_acks = 1;
        foreach (env.slices[s]) env.slices[s].hold_before = -1;
        deadline = cycle + 4000;
        while (env.fabric.peers[requester].held_acks.size() == 0 && cycle < deadline) @(posedge clk_i);
        if (env.fabric.peers[requester].held_acks.size() == 0) begin
          fail("the PIO write to R never arrived");
        end else begin
          held_write = env.fabric.peers[requester].held_acks[0];
          $display("[%0d] %s: %s arrived on port %0d, its ACK held", cycle, test_name, held_write.describe(),
                   held_write.port);
        end
      end
      warm_starts = rebound_starts.size();

      // Send M's read, then R's 60 cycles later
      first_read = env.sb.reads.reqs[requester].size();
      other_read = env.sb.reads.reqs[other].size();
      queue_read(other, aligned_page_offset(MaxPayloadBytes), MaxPayloadBytes);
      repeat (60) @(posedge clk_i);
      for (int i = 0; i < reads; i++) queue_read(requester, aligned_page_offset(MaxPayloadBytes), MaxPayloadBytes);
      deadline = cycle + 3000;
      while (cycle < deadline) begin
        req = read_req(other, other_read);
        if (other_accepted < 0 && req != null && req.acked) other_accepted = cycle;
        for (int i = 0; i < reads; i++) begin
          req = read_req(requester, first_read + i);
          if (accepted[i] < 0 && req != null && req.acked) accepted[i] = cycle;
        end
        if (other_accepted >= 0 && accepted[0] >= 0 && accepted[reads-1] >= 0) break;
        @(posedge clk_i);
      end
      if (other_accepted < 0 || accepted[0] < 0 || accepted[reads-1] < 0)
        fail("the reads were not all acknowledged");
      req = read_req(other, other_read);
      $display("[%0d] %s: M's read reached the hub at %0d, its ACK at %0d", cycle, test_name,
               req == null ? -1 : req.pkt.arrived, other_accepted);
      for (int i = 0; i < reads; i++) begin
        req = read_req(requester, first_read + i);
        $display("[%0d] %s: R's read %0d reached the hub at %0d, its ACK at %0d", cycle, test_name, i,
                 req == null ? -1 : req.pkt.arrived, accepted[i]);
      end

      // Rebind R, then hold the new port's link
      send_dest_cmd(node, new_port, 0, rebind_taken);
      env.fabric.sinks[new_port].stall_burst = 32'h3fff_ffff;
      stall_from = cycle;
      $display("[%0d] %s: R rebound to port %0d (BUSY clear at %0d), port %0d held from %0d", cycle, test_name,
               new_port, rebind_taken, new_port, stall_from);
      rebound_show_ports("stall");

      // Wait for M's response at the held port
      deadline = stall_from + ReboundStall;
      while (!(rebound_presenting[new_port] && rebound_is_rsp_to(rebound_head[new_port], other_node)) &&
             cycle < deadline)
        @(posedge clk_i);
      while (cycle < stall_from + ReboundStall) @(posedge clk_i);

      // Check the case: M's response at the port, R's first read fetched and no response to R started
      rebound_show_ports("before the failure");
      if (!(rebound_presenting[new_port] && rebound_is_rsp_to(rebound_head[new_port], other_node))) begin
        fail($sformatf("case not reached: port %0d does not present M's READ_RSP", new_port));
        reached = 0;
      end
      for (int i = -1; i < reads; i++) begin
        req = i < 0 ? read_req(other, other_read) : read_req(requester, first_read + i);
        for (int s = 0; s < NumSlices && req != null; s++) begin
          qtm_read_copy found[$];
          env.sb.reads.fetches(s, req, req.sent_cycle, cycle, found);
          if (found.size() != 0)
            $display("[%0d] %s: slice %0d fetched %s from AR at %0d to its last beat at %0d", cycle, test_name, s,
                     i < 0 ? "M's read" : $sformatf("R's read %0d", i), found[0].ar_cycle, found[0].last_cycle);
          else if (i == 0) begin
            fail($sformatf("case not reached: slice %0d has not returned %s", s, req.describe()));
            reached = 0;
          end
        end
      end
      for (int i = warm_starts; i < rebound_starts.size(); i++)
        if (rebound_is_rsp_to(rebound_start_beats[i], node)) begin
          fail($sformatf("case not reached: %s started on port %0d at %0d, before the failure",
                         rebound_header(rebound_start_beats[i]), rebound_start_ports[i], rebound_starts[i]));
          reached = 0;
        end

      // Fail R, whose reads must never be answered
      env.sb.reads.expect_failed(requester);
      if (!down) begin
        send_dest_cmd(node, new_port, 1, failed_at);
        $display("[%0d] %s: R reset, BUSY clear at %0d", cycle, test_name, failed_at);
      end else if (held_write != null) begin
        int unsigned downs = 0;
        longint sent = cycle;
        void'(env.fabric.peers[requester].send_ack_as(held_write, held_write.port, status));
        env.fabric.peers[requester].hold_acks = 0;
        env.fabric.peers[requester].held_acks.delete();
        env.fabric.peers[requester].held_ack_status.delete();
        do read_event(EVT_DEST_DOWN, downs); while (downs == 0 && cycle < sent + 2000);
        failed_at = cycle;
        if (downs == 0) fail($sformatf("ACK %s sent at %0d did not take R down", status.name(), sent));
        $display("[%0d] %s: ACK %s of %s sent at %0d, EVT_DEST_DOWN %0d read at %0d", cycle, test_name, status.name(),
                 held_write.describe(), sent, downs, failed_at);
      end
      rebound_show_ports("at the failure");

      // Let the link move and keep it moving
      repeat (ReboundRelease) @(posedge clk_i);
      env.fabric.sinks[new_port].stall_burst = 0;
      released = cycle;
      $display("[%0d] %s: port %0d let go", cycle, test_name, new_port);
      deadline = cycle + 4000;
      do begin
        @(posedge clk_i);
        req = read_req(other, other_read);
      end while ((req == null || req.delivered == 0) && cycle < deadline);
      repeat (1000) @(posedge clk_i);

      // Reset a destination that went down before using it again
      if (down) begin
        send_dest_cmd(node, new_port, 1, taken);
        $display("[%0d] %s: R reset after going down, BUSY clear at %0d", cycle, test_name, taken);
      end

      // Expect a new read from R to be answered by the next incarnation's sync packet on the new port
      follow_read = env.sb.reads.reqs[requester].size();
      queue_read(requester, aligned_page_offset(MaxPayloadBytes), MaxPayloadBytes);
      wait_rsp(requester, follow_read, 1, 20000);
      req = read_req(requester, follow_read);
      if (req != null && req.first_rsp != null) begin
        qtm_packet rsp = req.first_rsp;
        $display("[%0d] %s: new read from R answered by %s on port %0d", cycle, test_name, rsp.describe(), rsp.port);
        if (rsp.inc != cfg.inc_base + 8'd1 || !rsp.sync || rsp.seq != 0 || rsp.port != new_port ||
            rsp.addr[RspErrBit])
          fail($sformatf("new read from R answered by %s on port %0d, expected a sync packet of inc %02h seq 0 on port %0d",
                         rsp.describe(), rsp.port, cfg.inc_base + 8'd1, new_port));
      end
    end
  join
  wait_reads(20000);
  env.wait_quiet();

  // Look for copies of failed packets that started after the failure
  foreach (rebound_starts[i]) begin
    bit [FabDataWidth-1:0] beat = rebound_start_beats[i];
    if (beat[7:0] != node || pkt_type_e'(beat[18:16]) == PKT_ACK || beat[31:24] != cfg.inc_base) continue;
    if (rebound_starts[i] <= failed_at) begin
      if (rebound_starts[i] > stall_from) early++;
      continue;
    end
    late++;
    fail($sformatf("%s started on port %0d at cycle %0d, %0d cycles after %s at %0d", rebound_header(beat),
                   rebound_start_ports[i], rebound_starts[i], rebound_starts[i] - failed_at, failure, failed_at));
  end
  $display("[%0d] %s: %0d packets to R of inc %02h started after %s at %0d, %0d between the stall and then",
           cycle, test_name, late, cfg.inc_base, failure, failed_at, early);

  // Check that M's response was at the port and arrived once
  req = read_req(other, other_read);
  if (req == null || req.first_rsp == null) begin
    fail("M's read was never answered");
  end else begin
    $display("[%0d] %s: M's response %s started on port %0d at %0d, delivered %0d times", cycle, test_name,
             req.first_rsp.describe(), req.first_rsp.port, req.first_rsp.first_cycle, req.delivered);
    if (req.delivered != 1 || req.copies != 1 || req.first_rsp.port != new_port ||
        req.first_rsp.first_cycle > failed_at || req.first_rsp.addr[RspErrBit])
      fail($sformatf("M's response: %0d copies, delivered %0d times, first on port %0d at %0d; expected one copy on port %0d started by %0d",
                     req.copies, req.delivered, req.first_rsp.port, req.first_rsp.first_cycle, new_port, failed_at));
  end
  for (int i = 0; i < reads; i++) begin
    req = read_req(requester, first_read + i);
    if (req != null && req.delivered != 0) fail($sformatf("failed %s was delivered", req.describe()));
  end

  // Count every failed packet once: R's responses, and the write with +down
  expect_event(EVT_DEST_DOWN, reads + down, reads + down);
  expect_event(EVT_STALE_ACK, 0, 0);
  expect_event(EVT_RETRY, 0, 0);
  expect_event(EVT_FAILOVER, 0, 0);
  expect_event(EVT_LINK_STALL, 0, 0);
  if (!reached) $display("[%0d] %s: the case was not reached", cycle, test_name);
  finish_test();
endtask

// Run the named test if it belongs here
task automatic run_dest_fail_peer_test(string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "top_dest_reset_rsp_rebound": test_dest_reset_rsp_rebound();
    default: found = 1'b0;
  endcase
endtask
