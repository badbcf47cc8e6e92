// Deep remote reads, inbound faults and joins under load

// Helpers -------------------------------------------------------------------

// Reads that were acknowledged and are not answered yet
function automatic int reads_accepted_open();
  int open = 0;
  for (int p = 0; p < NumPorts; p++)
    foreach (env.sb.reads.reqs[p][i])
      if (env.sb.reads.reqs[p][i].acked && !env.sb.reads.reqs[p][i].closed) open++;
  return open;
endfunction

// A 32-byte aligned read that stays inside one 4 KB page
function automatic int unsigned aligned_page_offset(int unsigned len);
  int unsigned offset;
  do offset = 32 * $urandom_range((cfg.in_span - len) / 32, 0); while ((offset % 'h1000) + len > 'h1000);
  return offset;
endfunction

// Inbound writes of more than 16 bytes, which need a buffer slot
function automatic void queue_long_writes(int peer, int count);
  for (int i = 0; i < count; i++) begin
    byte unsigned data[$];
    int unsigned len = $urandom_range(MaxPayloadBytes, 17);
    for (int b = 0; b < len; b++) data.push_back(8'($urandom()));
    env.fabric.peers[peer].queue_write(cfg.in_window[peer], $urandom_range(cfg.in_span - len, 0), data);
  end
endfunction

// Idle beats inside a READ_RSP are allowed by the stream protocol; count them instead
function automatic void allow_idle_beats();
  foreach (env.fabric.sinks[p]) env.fabric.sinks[p].allow_idle = 1;
endfunction

function automatic void report_idle_beats();
  foreach (env.fabric.sinks[p])
    $display("[%0d] %s: port %0d sent %0d idle beats inside packets", cycle, test_name, p,
             env.fabric.sinks[p].idle_beats);
endfunction

// Print the requests still open, with what the peer saw of them
function automatic void report_open_reads(int limit = 20);
  int shown = 0;
  for (int p = 0; p < NumPorts; p++)
    foreach (env.sb.reads.reqs[p][i]) begin
      qtm_read_req req = env.sb.reads.reqs[p][i];
      if (req.closed || shown >= limit) continue;
      $display("[%0d] %s: open: %s, acknowledged %0d, %0d READ_RSP copies, last at %0d", cycle, test_name,
               req.describe(), req.acked, req.copies, req.last_copy_cycle);
      shown++;
    end
endfunction

task automatic expect_no_give_up();
  foreach (env.fabric.peers[p]) if (env.fabric.peers[p].downs != 0) fail($sformatf("peer %0d gave up on the hub", p));
endtask

// Deep reads under faults ------------------------------------------------------

// 16 reads of 512 bytes in flight per requester with loss, duplication and lost ACKs in both
// directions on both ports. Every read must complete once.
task automatic test_read_deep_lossy(); /*verilator no_inline_task*/
  int unsigned total = 160;
  int unsigned window = 16;
  int issued[NumPorts] = '{0, 0};
  int unsigned retries;
  int unsigned dups;
  loading = 1;
  void'($value$plusargs("reads=%d", total));
  cfg.fault_drop_percent = 3;
  cfg.fault_dup_percent = 3;
  cfg.fault_rx_drop_percent = 3;
  cfg.fault_ack_drop_percent = 3;
  cfg.ack_timeout = 1500;
  cfg.peer_ack_timeout = 3000;
  cfg.peer_window = 32;
  cfg.mem_read_timeout = 100000;
  cfg.rx_gap_percent = 0;
  cfg.weight_read = 0;
  cfg.watchdog_cycles = 1500000;
  set_latency(200, 200, 200);
  foreach (env.mems[s]) env.mems[s].stall_percent = 0;
  foreach (env.fabric.sinks[p]) env.fabric.sinks[p].stall_percent = 0;
  foreach (env.fabric.sources[p]) env.fabric.sources[p].gap_percent = 0;
  env.sb.reads.check_port = 0;
  allow_idle_beats();
  env.build_program(0);
  env.deal('{0, 0, 0});
  bring_up();
  $display("[%0d] %s: %0d reads of 512 bytes per requester, %0d in flight, 3%% of each fault", cycle, test_name,
           total, window);

  // Keep each requester's reads in flight, and now and then lose an ACK of the hub's
  for (int p = 0; p < NumPorts; p++) begin
    automatic int port = p;
    fork
      while (issued[port] < total) begin
        while (env.sb.reads.in_flight(port) + env.fabric.peers[port].pending.size() < window && issued[port] < total)
        begin
          queue_read(port, aligned_page_offset(MaxPayloadBytes), MaxPayloadBytes);
          issued[port]++;
        end
        @(posedge clk_i);
      end
    join_none
  end
  // Skip a peer whose oldest packet is already being resent. A lone packet gets one ACK per
  // resend, so a loss armed this often would take every ACK of it and force a give-up.
  fork
    while (loading) begin
      qtm_peer peer;
      repeat ($urandom_range(900, 300)) @(posedge clk_i);
      peer = env.fabric.peers[$urandom_range(NumPorts - 1)];
      if (peer.outstanding.size() == 0 || peer.outstanding[0].tries < 2) peer.drop_hub_acks = 1;
    end
  join_none
  // Stop issuing if no read closes for 100,000 cycles, so that a hang is reported
  begin
    int closed = 0;
    longint moved = cycle;
    while ((issued[0] < total || issued[1] < total) && cycle - moved < 100000) begin
      @(posedge clk_i);
      if (env.sb.reads.closed_count[0] + env.sb.reads.closed_count[1] != closed) begin
        closed = env.sb.reads.closed_count[0] + env.sb.reads.closed_count[1];
        moved = cycle;
      end
    end
    if (issued[0] < total || issued[1] < total) begin
      fail($sformatf("no read closed for 100000 cycles with %0d and %0d of %0d issued", issued[0], issued[1], total));
      report_open_reads();
      issued[0] = total;
      issued[1] = total;
    end
  end
  wait_reads(300000);
  report_open_reads();
  loading = 0;
  env.wait_quiet();
  read_event(EVT_RETRY, retries);
  read_event(EVT_DUPLICATE, dups);
  $display("[%0d] %s: %0d resends of the hub's, %0d duplicates acknowledged again", cycle, test_name, retries, dups);
  report_idle_beats();
  if (retries == 0) fail("no packet of the hub's was resent, so the faults did not reach the read path");
  expect_no_give_up();
  expect_event(EVT_DEST_DOWN, 0, 0);
  expect_event(EVT_VOTE_OUT, 0, 0);
  expect_event(EVT_HALT, 0, 0);
  finish_test();
endtask

// Every slot held by a read while long inbound writes arrive. The writes are refused without an
// ACK until the reads complete, then the peers' retries deliver them.
task automatic test_read_slots_full(); /*verilator no_inline_task*/
  localparam int unsigned Slots = 32;
  int accepted = 0;
  int acked_before[NumPorts];
  int unsigned refused_before;
  int unsigned refused_after;
  int unsigned count;
  longint start;
  cfg.mem_read_timeout = 200000;
  cfg.peer_window = 32;
  cfg.peer_ack_timeout = 1500;
  cfg.rx_gap_percent = 0;
  cfg.weight_read = 0;
  set_latency(40, 40, 40);
  env.build_program(0);
  env.deal('{0, 0, 0});
  bring_up();

  // Hold every slice's R channel, then fill the slots
  foreach (env.mems[s]) env.mems[s].hold_r = 1;
  for (int p = 0; p < NumPorts; p++)
    for (int i = 0; i < Slots / NumPorts; i++) queue_read(p, aligned_page_offset(MaxPayloadBytes), MaxPayloadBytes);
  start = cycle;
  while (accepted < Slots && cycle - start < 12000) begin
    repeat (10) @(posedge clk_i);
    accepted = reads_accepted_open();
  end
  $display("[%0d] %s: %0d of %0d reads accepted with every slice's R channel held", cycle, test_name, accepted,
           Slots);
  if (accepted < Slots) fail($sformatf("only %0d of %0d reads were accepted into free slots", accepted, Slots));

  // Long writes from both peers while the slots are held
  read_event(EVT_NO_RESOURCE, count);
  refused_before = count;
  read_event(EVT_RX_DROP, count);
  refused_before += count;
  foreach (acked_before[p]) acked_before[p] = env.fabric.peers[p].acked_ok;
  for (int p = 0; p < NumPorts; p++) queue_long_writes(p, 6);
  repeat (4 * cfg.peer_ack_timeout) @(posedge clk_i);
  read_event(EVT_NO_RESOURCE, count);
  refused_after = count;
  read_event(EVT_RX_DROP, count);
  refused_after += count;
  $display("[%0d] %s: %0d write copies refused while the slots were held", cycle, test_name,
           refused_after - refused_before);
  if (accepted == Slots) begin
    foreach (acked_before[p])
      if (env.fabric.peers[p].acked_ok != acked_before[p])
        fail($sformatf("peer %0d had %0d writes acknowledged while every slot was held", p,
                       env.fabric.peers[p].acked_ok - acked_before[p]));
    if (refused_after == refused_before) fail("no write copy was counted as refused");
  end else begin
    $display("%s: the write refusal check is left out, because not every slot was held", test_name);
  end

  // Release the reads: everything completes
  foreach (env.mems[s]) env.mems[s].hold_r = 0;
  $display("[%0d] %s: R channels released", cycle, test_name);
  wait_reads();
  env.wait_quiet();
  expect_no_give_up();
  expect_event(EVT_VOTE_OUT, 0, 0);
  expect_event(EVT_HALT, 0, 0);
  finish_test();
endtask

// Vote-outs under buffer load ----------------------------------------------------

// Reads and long writes from both peers keep the buffer banks busy while one slice is voted out
// in the middle of a burst: +victim=other (a comparing slice) or reference (promotion), and
// +how=error (an R beat answered SLVERR) or software (APB vote-out)
task automatic test_read_voteout_busy(); /*verilator no_inline_task*/
  string role = "other";
  string how = "error";
  int victim;
  int window = 8;
  longint hit = -1;
  bit [MemAddrWidth-1:0] hit_addr;
  longint first[NumSlices];
  loading = 1;
  void'($value$plusargs("victim=%s", role));
  void'($value$plusargs("how=%s", how));
  victim = role == "reference" ? 0 : 1;
  cfg.mem_read_timeout = 100000;
  cfg.peer_window = 32;
  cfg.rx_gap_percent = 0;
  cfg.weight_read = 0;
  cfg.peer_len_min = 17;
  cfg.peer_len_max = MaxPayloadBytes;
  set_latency(30, 36, 42);
  // Slices 1 and 2 leave an idle cycle after every R beat, so slice 0 stays the reference
  env.mems[1].r_gap = 2;
  env.mems[2].r_gap = 2;
  foreach (env.fabric.sources[p]) env.fabric.sources[p].gap_percent = 0;
  foreach (env.fabric.sinks[p]) env.fabric.sinks[p].stall_percent = 10;
  allow_idle_beats();
  env.build_program(0);
  env.deal('{0, 0, 0});
  bring_up();

  // Reads of 33 to 512 bytes and long writes from both peers
  for (int p = 0; p < NumPorts; p++) begin
    automatic int port = p;
    fork
      while (loading) begin
        while (env.sb.reads.in_flight(port) + env.fabric.peers[port].pending.size() < window) begin
          int unsigned len = $urandom_range(MaxPayloadBytes, 33);
          int unsigned offset;
          draw_page_read(offset, len);
          queue_read(port, offset, len);
          if ($urandom_range(1)) env.queue_peer_writes(port, 1, 1);
        end
        @(posedge clk_i);
      end
    join_none
  end
  repeat (4000) @(posedge clk_i);

  // Wait for a beat in the middle of one of the victim's bursts, then vote it out
  while (hit < 0 && cycle < 60000) begin
    qtm_mem_agent mem = env.mems[victim];
    @(posedge clk_i);
    if (mem.vif.rvalid && mem.vif.rready && mem.ar_q.size() != 0 && mem.ar_q[0].record != null &&
        mem.ar_q[0].record.beats >= 4 && mem.ar_q[0].record.beats_done >= 1 &&
        mem.ar_q[0].record.beats_done + 2 < mem.ar_q[0].record.beats) begin
      hit = cycle;
      hit_addr = mem.ar_q[0].record.addr;
    end
  end
  if (hit < 0) fail("the victim never had a burst in progress");
  expect_live(3'b111 & ~(3'b001 << victim));
  if (how == "software") env.regs.slice_ctl(victim, 0, 0, 1);
  else env.mems[victim].error_r = 1;
  $display("[%0d] %s: slice %0d (%s) voted out by %s in burst %010h", cycle, test_name, victim, role, how, hit_addr);

  // The reference is the slice whose first beat of that burst came first
  foreach (first[s]) begin
    first[s] = -1;
    foreach (env.mems[s].reads[i])
      if (env.mems[s].reads[i].addr == hit_addr && env.mems[s].reads[i].first_cycle >= 0 &&
          env.mems[s].reads[i].ar_cycle <= hit)
        first[s] = env.mems[s].reads[i].first_cycle;
  end
  $display("[%0d] %s: first beats of %010h at cycles %0d, %0d and %0d", cycle, test_name, hit_addr, first[0],
           first[1], first[2]);
  if (role == "reference" && ((first[1] >= 0 && first[1] < first[0]) || (first[2] >= 0 && first[2] < first[0])))
    fail("slice 0 was not the reference of the burst, so the case was not reached");

  repeat (4000) @(posedge clk_i);
  loading = 0;
  wait_reads();
  env.wait_quiet();
  report_idle_beats();
  expect_event(EVT_HALT, 0, 0);
  expect_event(EVT_VOTE_OUT, 1, 1);
  if (how != "software") expect_event(EVT_MEM_ERROR, 1, 1);
  finish_test();
endtask

// Inserted ring entries under a full acceptance stream -----------------------------

// Both peers send 8-byte writes back to back, one packet a cycle at acceptance, while a
// software vote-out, an access-table parity error and a rendezvous round raise inserted entries.
// An inserted op may be passed by at most three accepted ops once it is due, so no more than
// three packets that reached the hub well after the event may land ahead of its entry.
task automatic test_ring_stream_events(); /*verilator no_inline_task*/
  localparam int unsigned RingSize = 256;
  // A packet whose last beat came this long after the event was raised reaches acceptance after the
  // event is due: the vote-out takes effect with the APB write, and a voted write is executed within
  // the 12 cycles of the PIO latency
  localparam int unsigned Slack = 12;
  localparam int unsigned SpareWindow = 7;
  localparam bit [MemAddrWidth-1:0] SpareBase = 40'h03_0000_0000;
  localparam int Spare = NumPorts;
  longint arrival[bit [MemAddrWidth-1:0]];
  int copies[bit [MemAddrWidth-1:0]];
  qtm_packet stream[$];
  qtm_packet parity_irq;
  bit [63:0] words[NumSlices][4];
  qtm_pio_op ops[NumSlices][$];
  longint vote_raised;
  longint parity_raised;
  longint round_raised = -1;
  longint stream_from;
  longint stream_to;
  int acked_from;
  int acked_to;
  int sent = 0;
  int unsigned count;
  bit [ApbDataWidth-1:0] value;
  int kinds[5] = '{0, 0, 0, 0, 0};
  bit saw_vote = 0;
  bit saw_parity = 0;
  bit saw_block = 0;
  bit saw_done = 0;
  int late_vote = 0;
  int late_parity = 0;
  int late_block = 0;
  int late_done = 0;
  cfg.skew_limit = 6000;
  cfg.peer_window = 32;
  // A refused packet stops its source until the retry, so retry soon
  cfg.peer_ack_timeout = 300;
  cfg.peer_max_sends = 40;
  cfg.rx_gap_percent = 0;
  set_latency(2, 2, 2);
  foreach (env.mems[s]) env.mems[s].stall_percent = 0;
  foreach (env.fabric.sinks[p]) env.fabric.sinks[p].stall_percent = 0;
  foreach (env.fabric.sources[p]) begin
    env.fabric.sources[p].gap_percent = 0;
    env.fabric.sources[p].back_to_back = 1;
  end
  env.add_spare_peer();
  ring_bring_up(RingSize);

  // The spare node's window is stored with bad parity before the stream starts
  env.apb.write(qtm_reg_pkg::RegAccCmd, 1 << qtm_reg_pkg::AccCmdInjectParityLsb);
  env.regs.window(SpareWindow, cfg.peer_node[Spare], SpareBase, 'h1000, 0, 1);

  // Stream: every packet to its own 16-byte place, so each slice write names its packet
  stream_on = 1;
  fork
    while (stream_on) begin
      for (int p = 0; p < NumPorts; p++) begin
        while (env.fabric.peers[p].pending.size() < 8) begin
          byte unsigned data[$];
          int unsigned offset = 16 * ((sent / NumPorts) % (cfg.in_size / 16));
          for (int b = 0; b < 8; b++) data.push_back(8'($urandom()));
          env.fabric.peers[p].queue_write(cfg.in_window[p], offset, data);
          stream.push_back(env.fabric.peers[p].pending[$]);
          sent++;
        end
      end
      @(posedge clk_i);
    end
  join_none
  repeat (1500) @(posedge clk_i);
  stream_from = cycle;
  acked_from = env.fabric.peers[0].acked_ok + env.fabric.peers[1].acked_ok;

  // Software vote-out of slice 2
  env.regs.slice_ctl(2, 0, 0, 1);
  vote_raised = cycle;
  expect_live(3'b011);
  $display("[%0d] %s: slice 2 voted out by software", cycle, test_name);
  repeat (1500) @(posedge clk_i);

  // An INTERRUPT from the spare node finds the bad entry; repair it once the error is counted
  env.fabric.peers[Spare].queue_other(PKT_INTERRUPT, SpareWindow, 0, 4);
  parity_irq = env.fabric.peers[Spare].pending[$];
  do begin
    repeat (50) @(posedge clk_i);
    read_event(EVT_ACC_PARITY, count);
  end while (count == 0 && cycle - vote_raised < 20000);
  parity_raised = parity_irq.arrived;
  $display("[%0d] %s: INTERRUPT to the bad window arrived at %0d, EVT_ACC_PARITY %0d", cycle, test_name,
           parity_raised, count);
  if (count == 0) fail("no access-table parity error reported");
  env.apb.write(qtm_reg_pkg::RegAccIndex, SpareWindow);
  env.apb.write(qtm_reg_pkg::RegAccCmd, 1 << qtm_reg_pkg::AccCmdReadLsb);
  do env.apb.read(qtm_reg_pkg::RegAccCmd, value); while (value[qtm_reg_pkg::AccCmdBusyLsb]);
  env.apb.write(qtm_reg_pkg::RegAccCmd, 1 << qtm_reg_pkg::AccCmdCommitLsb);
  do env.apb.read(qtm_reg_pkg::RegAccCmd, value); while (value[qtm_reg_pkg::AccCmdBusyLsb]);
  repeat (1500) @(posedge clk_i);

  // A rendezvous round of the two live slices; it is due once the last final word is voted
  foreach (words[s, w]) words[s][w] = {$urandom, $urandom};
  foreach (env.slices[s]) begin
    ops[s].delete();
    if (s == 2) begin
      env.slices[s].ops.delete();
      continue;
    end
    for (int w = 0; w < 4; w++) ops[s].push_back(local_op(1, 12'(qtm_reg_pkg::LocRegRendezvous + 8 * w), words[s][w], w));
    env.slices[s].load(ops[s], 0);
    foreach (env.slices[s].pause[i]) env.slices[s].pause[i] = 5;
    env.slices[s].finished = 0;
  end
  env.run_slices();
  for (int s = 0; s < 2; s++) begin
    qtm_slice_result result = env.slices[s].results[3];
    longint last = result.w_cycle > result.aw_cycle ? result.w_cycle : result.aw_cycle;
    if (last > round_raised) round_raised = last;
    foreach (env.slices[s].results[i])
      if (env.slices[s].results[i].bresp != RSP_OKAY) fail($sformatf("slice %0d rendezvous write %0d not OKAY", s, i));
    env.slices[s].results.delete();
  end
  $display("[%0d] %s: rendezvous round voted after cycle %0d", cycle, test_name, round_raised);
  repeat (1500) @(posedge clk_i);
  stream_to = cycle;
  acked_to = env.fabric.peers[0].acked_ok + env.fabric.peers[1].acked_ok;
  stream_on = 0;
  foreach (env.fabric.sources[p]) env.fabric.sources[p].back_to_back = 0;
  env.wait_quiet(400);
  $display("[%0d] %s: %0d writes sent, %0.2f accepted a cycle from %0d to %0d", cycle, test_name, sent,
           real'(acked_to - acked_from) / real'(stream_to - stream_from), stream_from, stream_to);
  if (real'(acked_to - acked_from) < 0.8 * real'(stream_to - stream_from))
    fail("the stream did not keep acceptance near one op a cycle, so the case was not reached");

  // Walk slice 0's writes in inbound order
  foreach (stream[i]) begin
    bit [MemAddrWidth-1:0] addr = cfg.in_base[stream[i].src == cfg.peer_node[0] ? 0 : 1] +
        MemAddrWidth'(stream[i].addr[OffsetWidth-1:0]);
    arrival[addr] = stream[i].arrived;
    copies[addr] = stream[i].arrivals;
  end
  foreach (env.mems[0].log[w]) begin
    qtm_mem_write write = env.mems[0].log[w];
    bit [MemAddrWidth-1:0] addr;
    if (write.addr.size() == 0) continue;
    addr = write.addr[0];

    // A stream packet that reached the hub late counts against every entry still to come
    if (arrival.exists(addr)) begin
      if (copies[addr] == 1) begin
        if (!saw_vote && arrival[addr] > vote_raised + Slack) late_vote++;
        if (!saw_parity && arrival[addr] > parity_raised + Slack) late_parity++;
        if (!saw_block && round_raised >= 0 && arrival[addr] > round_raised + Slack) late_block++;
        if (!saw_done && round_raised >= 0 && arrival[addr] > round_raised + Slack) late_done++;
      end
      continue;
    end
    if (addr >= BlockBase && addr < BlockBase + 128 && !saw_block) begin
      saw_block = 1;
    end
    if (addr >= RingBase && addr < RingBase + 16 * RingSize && write.data.size() >= 16) begin
      int kind = write.data[8];
      int code = {write.data[11], write.data[10]};
      if (kind >= 1 && kind <= 4) kinds[kind]++;
      if (kind == 2 && code == 15 && !saw_vote) begin
        saw_vote = 1;
        $display("%s: vote-out entry written at %0d, %0d cycles after the vote-out", test_name, write.cycle,
                 write.cycle - vote_raised);
      end
      if (kind == 2 && code == 9 && !saw_parity) begin
        saw_parity = 1;
        $display("%s: parity entry written at %0d, %0d cycles after the INTERRUPT arrived", test_name, write.cycle,
                 write.cycle - parity_raised);
      end
      if (kind == 4 && !saw_done) begin
        saw_done = 1;
        $display("%s: rendezvous-done entry written at %0d, %0d cycles after the round was voted", test_name,
                 write.cycle, write.cycle - round_raised);
      end
    end
  end
  $display("%s: late packets ahead of the vote-out entry %0d, the parity entry %0d, the reflection %0d, the done entry %0d",
           test_name, late_vote, late_parity, late_block, late_done);
  $display("%s: ring entries on slice 0: %0d INTERRUPTs, %0d hub events, %0d overflow, %0d rendezvous done", test_name,
           kinds[1], kinds[2], kinds[3], kinds[4]);
  if (!saw_vote) fail("no vote-out entry in the ring");
  else if (late_vote > 3) fail($sformatf("%0d later packets passed the vote-out entry, bound 3", late_vote));
  if (!saw_parity) fail("no parity entry in the ring");
  else if (late_parity > 3) fail($sformatf("%0d later packets passed the parity entry, bound 3", late_parity));
  if (!saw_block) fail("no reflection block written");
  else if (late_block > 3) fail($sformatf("%0d later packets passed the first reflection op, bound 3", late_block));
  // The done entry follows the eight reflection ops, each of which may be passed three times
  if (!saw_done) fail("no rendezvous-done entry in the ring");
  else if (late_done > 27) fail($sformatf("%0d later packets passed the rendezvous-done entry, bound 27", late_done));
  if (kinds[3] != 0) fail("an overflow entry was written while the ring had room");
  if (kinds[1] != 1) fail($sformatf("%0d INTERRUPT entries, expected the spare node's one", kinds[1]));
  check_block(0, words, 3'b011, 1, "round under the stream");
  expect_event(EVT_RING_OVERFLOW, 0, 0);
  foreach (env.mems[s]) env.mems[s].stall_percent = cfg.mem_stall_percent;
  finish_test();
endtask

// Joins during replays and stalls -------------------------------------------------

// Drop a joining slice 2 by software and reset it, so that it may join again
task automatic join_drop_and_reset();
  bit [ApbDataWidth-1:0] value;
  int polls = 0;
  env.regs.slice_ctl(JoinSlice, 0, 0, 1);
  wait_members(3'b011, 3'b000, "joining slice dropped by software");
  env.regs.slice_ctl(JoinSlice, 1, 0, 0);
  do begin
    env.apb.read(qtm_reg_pkg::RegSliceCtl, value);
    polls++;
  end while (value[JoinSlice*8+qtm_reg_pkg::SliceCtlSoftResetLsb] && polls < 2000);
  if (value[JoinSlice*8+qtm_reg_pkg::SliceCtlSoftResetLsb]) fail("soft reset did not complete");
endtask

// The joining bit is set around the moment a READ_RSP is fetched again after its ACK was lost,
// one round per offset from the ACK timeout. The repeated fetch must be answered with the live
// slices' data and the joining slice must get no read.
task automatic test_join_replay(); /*verilator no_inline_task*/
  int rounds = 16;
  int unsigned len = 96;
  int number = 0;
  int joins_started = 0;
  void'($value$plusargs("rounds=%d", rounds));
  cfg.ack_timeout = 1200;
  cfg.mem_write_timeout = 2000;
  cfg.weight_read = 0;
  set_latency(20, 30, 40);
  ring_bring_up(64);
  join_prepare(0);
  env.wait_quiet(300);
  $display("[%0d] %s: %0d rounds of a read whose first READ_RSP loses its ACK", cycle, test_name, rounds);

  for (int r = 0; r < rounds; r++) begin
    int offset_cycles = r - 4;
    int unsigned offset;
    longint last_beat;
    longint target;
    longint join_cycle;
    longint refetch_ar;
    longint tick_left;
    longint tick_cycles;
    longint runout;
    int reads_before;
    bit [ApbDataWidth-1:0] value;
    int polls = 0;
    draw_page_read(offset, len);
    env.fabric.peers[0].drop_rsp_acks = 1;
    queue_read(0, offset, len);
    env.queue_peer_writes(1, 2, 0);
    wait_rsp(0, number, 1);
    last_beat = cycle;

    // Aim at the ninth ACK timeout tick after the last beat. Both transmitters tick together.
    // The APB write takes effect two cycles after it starts.
    tick_left = longint'(dut.u_fabric_tx0.u_table.u_order.u_timer.tick_left_q);
    tick_cycles = longint'(cfg.ack_timeout >> qtm_tx_pkg::TickShift) + 1;
    runout = (tick_left == 0 ? tick_cycles : tick_left) + (qtm_tx_pkg::TimerTicks - 1) * tick_cycles;
    target = last_beat + runout + longint'(offset_cycles) - 2;
    while (cycle < target) @(posedge clk_i);
    reads_before = env.mems[JoinSlice].reads.size();
    env.apb.write(qtm_reg_pkg::RegJoining, 1 << JoinSlice);
    join_cycle = cycle;
    wait_rsp(0, number, 2, 20000);

    // Where the join fell against the repeated fetch of the slot
    refetch_ar = -1;
    foreach (env.mems[0].reads[i])
      if (env.mems[0].reads[i].ar_cycle > last_beat && refetch_ar < 0) refetch_ar = env.mems[0].reads[i].ar_cycle;
    $display("[%0d] %s: round %0d, joining bit set %0d cycles after the ACK timeout of read %0d, %0d cycles before the repeated fetch's AR",
             cycle, test_name, r, int'(join_cycle - last_beat - runout), number,
             int'(refetch_ar - join_cycle));
    do begin
      read_joining(value);
      polls++;
    end while (!value[JoiningStartedBit] && polls < 2000);
    if (!value[qtm_reg_pkg::JoiningMaskLsb+JoinSlice]) fail($sformatf("round %0d: joining bit not set", r));
    else if (!value[JoiningStartedBit]) fail($sformatf("round %0d: join did not start", r));
    else joins_started++;
    env.wait_quiet(300);
    if (env.mems[JoinSlice].reads.size() != reads_before)
      fail($sformatf("round %0d: the joining slice got %0d read bursts", r,
                     env.mems[JoinSlice].reads.size() - reads_before));
    join_drop_and_reset();
    number++;
  end
  wait_reads();
  env.wait_quiet();
  $display("[%0d] %s: %0d of %0d joins started around a repeated fetch", cycle, test_name, joins_started, rounds);
  cfg.live_mask[JoinSlice] = 0;
  env.ref_model.final_live = 3'b011;
  expect_event(EVT_HALT, 0, 0);
  expect_event(EVT_VOTE_OUT, 1 + rounds, 1 + rounds);
  finish_test();
endtask

// Bytes written into the peers' windows on one slice between two cycles
function automatic longint window_bytes(int slice, longint from, longint to);
  longint total = 0;
  foreach (env.mems[slice].log[w]) begin
    qtm_mem_write write = env.mems[slice].log[w];
    if (write.cycle < from || write.cycle >= to || write.addr.size() == 0) continue;
    if (env.sb.window_of(write.addr[0]) >= 0) total += write.addr.size();
  end
  return total;
endfunction

// A joining slice stops answering B under a steady inbound load. It must be dropped within the
// memory write timeout, the live slices must never go without a write for longer than that
// timeout and the peers' retry time, their rate must recover after the drop, and nothing is lost.
task automatic test_join_stall_rate(); /*verilator no_inline_task*/
  localparam int unsigned Span = 3000;
  int log_start;
  longint stalled;
  longint dropped = -1;
  longint gap_max = 0;
  longint previous = -1;
  real rate_before;
  real rate_during;
  real rate_after;
  bit [ApbDataWidth-1:0] status;
  loading = 1;
  cfg.mem_write_timeout = 3000;
  cfg.peer_ack_timeout = 600;
  cfg.peer_window = 16;
  cfg.rx_gap_percent = 0;
  set_latency(30, 30, 30);
  ring_bring_up(64);
  join_prepare(0);
  join_start(log_start);
  env.wait_quiet(300);

  // Steady writes of 64 to 512 bytes from both peers
  cfg.peer_len_min = 64;
  cfg.peer_len_max = MaxPayloadBytes;
  for (int p = 0; p < NumPorts; p++) begin
    automatic int port = p;
    fork
      while (loading) begin
        if (env.fabric.peers[port].pending.size() < 4) env.queue_peer_writes(port, 1, 1);
        @(posedge clk_i);
      end
    join_none
  end
  repeat (Span + 500) @(posedge clk_i);

  // The joining slice holds its B responses until it is dropped
  env.mems[JoinSlice].hold_b = 1;
  stalled = cycle;
  $display("[%0d] %s: joining slice 2 holds its B responses", cycle, test_name);
  while (dropped < 0 && cycle < stalled + 4 * cfg.mem_write_timeout) begin
    repeat (20) @(posedge clk_i);
    env.regs.read_status(status);
    if (!status[qtm_reg_pkg::StatusJoiningLsb+JoinSlice]) dropped = cycle;
  end
  if (dropped < 0) fail("the stalled joining slice was not dropped");
  else
    $display("[%0d] %s: slice 2 dropped %0d cycles after it stalled (write timeout %0d)", cycle, test_name,
             dropped - stalled, cfg.mem_write_timeout);
  if (dropped > stalled + cfg.mem_write_timeout + cfg.mem_latency + 200)
    fail($sformatf("slice 2 was dropped %0d cycles after it stalled, more than the write timeout of %0d",
                   dropped - stalled, cfg.mem_write_timeout));
  env.mems[JoinSlice].hold_b = 0;
  repeat (Span + 500) @(posedge clk_i);
  loading = 0;
  env.wait_quiet();

  // Rates of slice 0 before, during and after the stall, and its longest pause
  if (dropped < 0) dropped = cycle;
  rate_before = real'(window_bytes(0, stalled - Span, stalled)) / Span;
  rate_during = real'(window_bytes(0, stalled, dropped)) / real'(dropped - stalled + 1);
  rate_after = real'(window_bytes(0, dropped + 500, dropped + 500 + Span)) / Span;
  foreach (env.mems[0].log[w]) begin
    qtm_mem_write write = env.mems[0].log[w];
    if (write.cycle < stalled - Span || write.cycle > dropped + 500 + Span) continue;
    if (previous >= 0 && write.cycle - previous > gap_max) gap_max = write.cycle - previous;
    previous = write.cycle;
  end
  $display("[%0d] %s: slice 0 wrote %0.2f bytes a cycle before the stall, %0.2f during it, %0.2f after the drop",
           cycle, test_name, rate_before, rate_during, rate_after);
  $display("[%0d] %s: slice 0 went at most %0d cycles without a write (bound %0d)", cycle, test_name, gap_max,
           cfg.mem_write_timeout + cfg.peer_ack_timeout + 500);
  if (gap_max > cfg.mem_write_timeout + cfg.peer_ack_timeout + 500)
    fail($sformatf("the live slices went %0d cycles without a write", gap_max));
  if (rate_after < 0.8 * rate_before)
    fail($sformatf("the live rate %0.2f after the drop is below 80%% of %0.2f", rate_after, rate_before));
  check_same_memory(0, 1, "live slices");
  expect_no_give_up();
  cfg.live_mask[JoinSlice] = 0;
  env.ref_model.final_live = 3'b011;
  expect_event(EVT_MEM_TIMEOUT, 1, 1);
  expect_event(EVT_VOTE_OUT, 2, 2);
  expect_event(EVT_HALT, 0, 0);
  finish_test();
endtask

// Inbound writes among open reads ----------------------------------------------------

// Each peer keeps +window reads of +len bytes in flight (16 of 512 by default, so that reads
// alone could fill the 32 slots) and sends an inbound write of +wlen_min to +wlen_max bytes every +write_gap
// cycles (200 by default) on the same stream, below the range that the reads cover. Slice memory
// answers in 200 cycles. +slow_b=N gives slice 2 a B latency of N cycles. The test checks that
// every read and write completes once, and prints the read and write rates and the refused
// copies.
task automatic test_read_open_writes(); /*verilator no_inline_task*/
  localparam int unsigned Warmup = 2000;
  localparam int unsigned Span = 8000;
  int unsigned window = 16;
  int unsigned len = MaxPayloadBytes;
  int unsigned wlen_min = 17;
  int unsigned wlen_max = MaxPayloadBytes;
  int unsigned slow_b = 0;
  int unsigned write_gap = 200;
  longint next_write[NumPorts] = '{0, 0};
  int unsigned refused_before;
  int unsigned refused_after;
  int unsigned drops_before;
  int unsigned drops_after;
  int open_max = 0;
  int open_min = 1000;
  longint start;
  real read_rate[NumPorts];
  real write_rate;
  void'($value$plusargs("window=%d", window));
  void'($value$plusargs("len=%d", len));
  void'($value$plusargs("wlen_min=%d", wlen_min));
  void'($value$plusargs("wlen_max=%d", wlen_max));
  void'($value$plusargs("slow_b=%d", slow_b));
  void'($value$plusargs("write_gap=%d", write_gap));
  loading = 1;
  cfg.weight_read = 0;
  cfg.rx_gap_percent = 0;
  cfg.peer_window = 32;
  cfg.mem_read_timeout = 100000;
  set_latency(200, 200, 200);
  if (slow_b != 0) env.mems[2].latency = slow_b;
  foreach (env.mems[s]) env.mems[s].stall_percent = 0;
  foreach (env.fabric.sinks[p]) env.fabric.sinks[p].stall_percent = 0;
  foreach (env.fabric.sources[p]) env.fabric.sources[p].gap_percent = 0;
  env.build_program(0);
  env.deal('{0, 0, 0});
  bring_up();
  $display("[%0d] %s: %0d reads of %0d bytes in flight per peer, a write of %0d to %0d bytes every %0d cycles, %s",
           cycle, test_name, window, len, wlen_min, wlen_max, write_gap,
           $sformatf("slice 2 B latency %0d", slow_b == 0 ? 200 : slow_b));

  // Refill reads to the window and queue the writes
  for (int p = 0; p < NumPorts; p++) begin
    automatic int port = p;
    fork
      while (loading) begin
        int writes_pending = 0;
        int reads_pending = 0;
        foreach (env.fabric.peers[port].pending[i])
          if (env.fabric.peers[port].pending[i].ptype == PKT_WRITE) writes_pending++;
          else reads_pending++;
        while (env.sb.reads.in_flight(port) + reads_pending < window) begin
          queue_read(port, cfg.in_span + 32 * $urandom_range((cfg.in_size - cfg.in_span - len) / 32, 0), len);
          reads_pending++;
        end
        if (writes_pending == 0 && cycle >= next_write[port]) begin
          byte unsigned data[$];
          int unsigned wlen = $urandom_range(wlen_max, wlen_min);
          next_write[port] = cycle + write_gap;
          for (int b = 0; b < wlen; b++) data.push_back(8'($urandom()));
          env.fabric.peers[port].queue_write(cfg.in_window[port], $urandom_range(cfg.in_span - wlen, 0), data);
        end
        @(posedge clk_i);
      end
    join_none
  end

  // Measure after the warm-up: READ_RSP payload per port, inbound write bytes and refusals
  repeat (Warmup) @(posedge clk_i);
  start = cycle;
  $display("[%0d] %s: measuring for %0d cycles", cycle, test_name, Span);
  foreach (read_rate[p]) env.sb.reads.meter_start(p);
  read_event(EVT_NO_RESOURCE, refused_before);
  read_event(EVT_RX_DROP, drops_before);
  fork
    while (cycle < start + Span) begin
      int open;
      repeat (10) @(posedge clk_i);
      open = reads_accepted_open();
      if (open > open_max) open_max = open;
      if (open < open_min) open_min = open;
    end
  join
  foreach (read_rate[p]) read_rate[p] = env.sb.reads.meter_stop(p);
  read_event(EVT_NO_RESOURCE, refused_after);
  read_event(EVT_RX_DROP, drops_after);
  write_rate = real'(window_bytes(0, start, cycle)) / real'(cycle - start);
  loading = 0;
  foreach (read_rate[p])
    $display("[%0d] %s: port %0d READ_RSP payload %0.2f bytes per cycle", cycle, test_name, p, read_rate[p]);
  $display("[%0d] %s: inbound writes reached slice 0 at %0.2f bytes per cycle", cycle, test_name, write_rate);
  $display("[%0d] %s: %0d to %0d reads accepted and open, %0d copies refused at acceptance, %0d at staging", cycle,
           test_name, open_min, open_max, refused_after - refused_before, drops_after - drops_before);

  // Everything completes once
  wait_reads();
  env.wait_quiet();
  check_same_memory(0, 1, "slices 0 and 1");
  check_same_memory(0, 2, "slices 0 and 2");
  expect_no_give_up();
  expect_event(EVT_VOTE_OUT, 0, 0);
  expect_event(EVT_HALT, 0, 0);
  finish_test();
endtask

// Run the named test if it belongs here
task automatic run_read2_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "top_read_deep_lossy": test_read_deep_lossy();
    "top_read_slots_full": test_read_slots_full();
    "top_read_voteout_busy": test_read_voteout_busy();
    "top_ring_stream_events": test_ring_stream_events();
    "top_join_replay": test_join_replay();
    "top_join_stall_rate": test_join_stall_rate();
    "top_read_open_writes": test_read_open_writes();
    default: found = 1'b0;
  endcase
endtask
